tb/common/vc_top_cfg_pkg.sv
tb/common/vc_ref_tap_pkg.sv
tb/unit/pins/tb_pins_model_pkg.sv
tb/common/vc_jtag_bfm.sv
tb/common/vc_board_model.sv
tb/common/vc_top_harness.sv
tb/top/pins/tb_top_pins_bench.sv
tb/top/pins/tb_top_pins.sv
tb/top/pins/tb_top_pins_p2.sv
