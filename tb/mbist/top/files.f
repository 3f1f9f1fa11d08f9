+define+VC_SRAM_MODEL
-f rtl/files.f
rtl/common/vc_sram_1p.sv
rtl/common/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
rtl/mbist/vc_mbist_pkg.sv
rtl/mbist/vc_mbist_req_if.sv
rtl/mbist/vc_mbist_run_if.sv
rtl/mbist/vc_mbist_mem_if.sv
rtl/mbist/vc_mbist_tag_if.sv
rtl/mbist/vc_mbist_fail_if.sv
rtl/mbist/vc_mbist_data_gen.sv
rtl/mbist/vc_mbist_addr_gen.sv
rtl/mbist/vc_mbist_runbist.sv
rtl/mbist/vc_mbist_setup_reg.sv
rtl/mbist/vc_mbist_ctrl.sv
rtl/mbist/vc_mbist_seq.sv
rtl/mbist/vc_mbist_cmp.sv
rtl/mbist/vc_mbist_diag.sv
rtl/mbist/vc_mbist.sv
tb/checkers/vc_top_checker.sv
tb/checkers/vc_tap_checker.sv
tb/checkers/vc_bus_sync_checker.sv
tb/mbist/checkers/vc_mbist_checker.sv
tb/mbist/checkers/vc_mbist_runbist_checker.sv
tb/common/vc_jtag_bfm.sv
tb/common/vc_board_model.sv
tb/mbist/models/vc_sram_model.sv
tb/mbist/models/vc_mbist_ref_pkg.sv
tb/mbist/models/vc_mbist_ref_exec.sv
tb/mbist/top/vc_mbist_top_harness.sv
tb/mbist/top/tb_mbist_top_bench.sv
tb/mbist/top/tb_mbist_top.sv
tb/mbist/top/tb_mbist_top_clamp.sv
