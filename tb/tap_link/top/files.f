-f rtl/files.f
rtl/tap_link/vc_tap_link_pkg.sv
rtl/tap_link/vc_tap_link_state_if.sv
rtl/tap_link/vc_tap_link_req_if.sv
rtl/tap_link/vc_tap_link_path_if.sv
rtl/tap_link/vc_tap_link_tracker.sv
rtl/tap_link/vc_tap_link_reg.sv
rtl/tap_link/vc_tap_link_ctrl.sv
rtl/tap_link/vc_tap_link_chain.sv
rtl/tap_link/vc_tap_link.sv
tb/checkers/vc_top_checker.sv
tb/common/vc_ref_tap_pkg.sv
tb/common/vc_jtag_bfm.sv
tb/common/vc_board_model.sv
tb/tap_link/common/vc_tl_ref_tap_pkg.sv
tb/tap_link/common/vc_tl_ref_chain_pkg.sv
tb/tap_link/common/vc_tl_bench_cfg_pkg.sv
tb/tap_link/common/vc_tl_scan_pkg.sv
tb/tap_link/common/vc_tl_tap_model.sv
tb/tap_link/checkers/vc_tap_link_checker.sv
tb/tap_link/checkers/vc_tl_tap_state_checker.sv
tb/tap_link/checkers/vc_tl_clamp_state_checker.sv
tb/tap_link/top/tb_tl_top.sv
