tb/common/vc_ref_tap_pkg.sv
tb/unit/pins/tb_pins_model_pkg.sv
tb/unit/pins/tb_pins_tap_drv.sv
tb/unit/pins/tb_pins_bench.sv
tb/unit/pins/tb_pins.sv
tb/unit/pins/tb_pins_p2.sv
tb/unit/pins/tb_pins_probe.sv
