-f rtl/rail_seq/files.f
tb/rail_seq/common/vc_rs_ref_pkg.sv
tb/rail_seq/common/vc_rs_apb_bfm.sv
tb/rail_seq/common/vc_rs_board.sv
tb/rail_seq/checkers/vc_rs_apb_checker.sv
tb/rail_seq/checkers/vc_rs_seq_checker.sv
tb/rail_seq/unit/tb_rs_env.sv
tb/rail_seq/unit/tb_rs_unit.sv
tb/rail_seq/unit/tb_rs_auto.sv
tb/rail_seq/unit/tb_rs_defaults.sv
tb/rail_seq/unit/tb_rs_p8.sv
tb/rail_seq/unit/tb_rs_p1.sv
