rtl/vc_pkg.sv
-f rtl/tap_link/files.f
tb/common/vc_ref_tap_pkg.sv
tb/common/vc_jtag_bfm.sv
tb/tap_link/common/vc_tl_ref_tap_pkg.sv
tb/tap_link/common/vc_tl_ref_chain_pkg.sv
tb/tap_link/common/vc_tl_bench_cfg_pkg.sv
tb/tap_link/common/vc_tl_scan_pkg.sv
tb/tap_link/common/vc_tl_tap_model.sv
tb/tap_link/checkers/vc_tap_link_checker.sv
tb/tap_link/checkers/vc_tl_tap_state_checker.sv
tb/tap_link/unit/tb_tl_unit_env.sv
tb/tap_link/unit8/tb_tl_unit8.sv
