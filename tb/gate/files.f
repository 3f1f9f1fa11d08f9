tb/gate/tb_gate.sv
