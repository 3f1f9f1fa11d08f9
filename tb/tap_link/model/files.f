rtl/vc_pkg.sv
tb/common/vc_ref_tap_pkg.sv
tb/common/vc_jtag_bfm.sv
tb/tap_link/common/vc_tl_ref_tap_pkg.sv
tb/tap_link/common/vc_tl_tap_model.sv
tb/tap_link/model/tb_tl_model.sv
