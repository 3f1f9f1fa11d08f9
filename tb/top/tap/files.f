tb/common/vc_top_cfg_pkg.sv
tb/common/vc_ref_tap_pkg.sv
tb/common/vc_jtag_bfm.sv
tb/common/vc_board_model.sv
tb/common/vc_top_harness.sv
tb/top/tap/tb_top_tap.sv
