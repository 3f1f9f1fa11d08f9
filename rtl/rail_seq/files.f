rtl/rail_seq/vc_rs_pkg.sv
rtl/rail_seq/vc_rs_cfg_if.sv
rtl/rail_seq/vc_rs_stat_if.sv
rtl/common/vc_reset_sync.sv
rtl/common/vc_sync_2ff.sv
rtl/rail_seq/vc_rs_filter.sv
rtl/rail_seq/vc_rs_seq.sv
rtl/rail_seq/vc_rs_apb.sv
rtl/rail_seq/vc_rail_seq.sv
