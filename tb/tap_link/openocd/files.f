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
tb/tap_link/common/vc_tl_ref_tap_pkg.sv
tb/tap_link/common/vc_tl_bench_cfg_pkg.sv
tb/tap_link/common/vc_tl_tap_model.sv
tb/tap_link/checkers/vc_tap_link_checker.sv
tb/tap_link/openocd/tb_tl_openocd.sv
tb/openocd/vc_rbb_server.cpp
