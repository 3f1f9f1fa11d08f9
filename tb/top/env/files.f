tb/common/vc_top_cfg_pkg.sv
tb/common/vc_ref_tap_pkg.sv
tb/common/vc_ref_engine_pkg.sv
tb/common/vc_ref_model_pkg.sv
tb/common/vc_jtag_bfm.sv
tb/common/vc_board_model.sv
tb/common/vc_top_harness.sv
tb/top/env/vc_top_scoreboard.sv
tb/top/env/tb_top_env_bench.sv
tb/top/env/tb_top_env.sv
tb/top/env/tb_top_env_p2.sv
