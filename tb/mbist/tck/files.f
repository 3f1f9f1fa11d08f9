+define+VC_SRAM_MODEL
-f rtl/mbist/files.f
rtl/vc_pkg.sv
tb/checkers/vc_bus_sync_checker.sv
tb/mbist/checkers/vc_mbist_checker.sv
tb/mbist/checkers/vc_mbist_runbist_checker.sv
tb/mbist/checkers/vc_mbist_done_checker.sv
tb/common/vc_jtag_bfm.sv
tb/mbist/models/vc_sram_model.sv
tb/mbist/models/vc_mbist_ref_pkg.sv
tb/mbist/models/vc_mbist_ref_exec.sv
tb/mbist/env/vc_mbist_harness.sv
tb/mbist/tck/tb_mbist_tck_bench.sv
tb/mbist/tck/tb_mbist_tck.sv
tb/mbist/tck/tb_mbist_tck_slow.sv
