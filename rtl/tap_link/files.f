rtl/tap_link/vc_tap_link_pkg.sv
rtl/tap_link/vc_tap_link_state_if.sv
rtl/tap_link/vc_tap_link_req_if.sv
rtl/tap_link/vc_tap_link_path_if.sv
rtl/common/vc_sync_2ff_arst.sv
rtl/tap_link/vc_tap_link_tracker.sv
rtl/tap_link/vc_tap_link_reg.sv
rtl/tap_link/vc_tap_link_ctrl.sv
rtl/tap_link/vc_tap_link_chain.sv
rtl/tap_link/vc_tap_link.sv
