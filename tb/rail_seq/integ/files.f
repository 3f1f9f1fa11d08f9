-f rtl/files.f
rtl/rail_seq/vc_rs_pkg.sv
rtl/rail_seq/vc_rs_cfg_if.sv
rtl/rail_seq/vc_rs_stat_if.sv
rtl/rail_seq/vc_rs_filter.sv
rtl/rail_seq/vc_rs_seq.sv
rtl/rail_seq/vc_rs_apb.sv
rtl/rail_seq/vc_rail_seq.sv
tb/checkers/vc_bsr_checker.sv
tb/checkers/vc_bus_sync_checker.sv
tb/checkers/vc_engine_checker.sv
tb/checkers/vc_pad_fn_checker.sv
tb/checkers/vc_prog_store_checker.sv
tb/checkers/vc_rstgen_checker.sv
tb/checkers/vc_field_order_pkg.sv
tb/checkers/vc_sys_fields_checker.sv
tb/checkers/vc_tap_checker.sv
tb/checkers/vc_top_checker.sv
tb/checkers/vc_tpc_checker.sv
tb/common/vc_jtag_bfm.sv
tb/rail_seq/common/vc_rs_ref_pkg.sv
tb/rail_seq/common/vc_rs_apb_bfm.sv
tb/rail_seq/common/vc_rs_board.sv
tb/rail_seq/checkers/vc_rs_apb_checker.sv
tb/rail_seq/checkers/vc_rs_seq_checker.sv
tb/rail_seq/integ/tb_rs_integ.sv
