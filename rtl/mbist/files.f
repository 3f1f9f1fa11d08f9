// vc_mbist file list: common primitives, the RAM wrapper and the macro's blackbox declaration
// (lint and elaboration only; benches add the SRAM model and VC_SRAM_MODEL, the layout flow
// leaves the declaration out and takes the PDK's views of the macro), then the block.
rtl/common/vc_sync_2ff.sv
rtl/common/vc_sync_2ff_arst.sv
rtl/common/vc_reset_sync.sv
rtl/common/vc_bus_sync.sv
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
