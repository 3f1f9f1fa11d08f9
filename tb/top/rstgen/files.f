tb/common/vc_top_cfg_pkg.sv
tb/common/vc_jtag_bfm.sv
tb/common/vc_board_model.sv
tb/common/vc_top_harness.sv
tb/top/rstgen/tb_top_rstgen_bench.sv
tb/top/rstgen/tb_top_rstgen.sv
tb/top/rstgen/tb_top_rstgen_p2.sv
