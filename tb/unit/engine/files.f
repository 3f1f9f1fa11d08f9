tb/common/vc_ref_engine_pkg.sv
tb/unit/engine/vc_tb_tap_drv.sv
tb/unit/engine/tb_engine_bench.sv
tb/unit/engine/tb_engine.sv
tb/unit/engine/tb_engine_p2.sv
