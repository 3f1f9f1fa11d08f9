rtl/vc_pkg.sv
rtl/vc_tap_if.sv
rtl/vc_pin_ctrl_if.sv
rtl/vc_drive_if.sv
rtl/vc_prog_if.sv
rtl/vc_rst_req_if.sv
rtl/common/vc_sync_2ff.sv
rtl/common/vc_sync_2ff_arst.sv
rtl/common/vc_reset_sync.sv
rtl/common/vc_bus_sync.sv
rtl/common/vc_cell_mux2.sv
rtl/common/vc_cell_and2b.sv
rtl/vc_decode.sv
rtl/vc_tap_fsm.sv
rtl/vc_ir.sv
rtl/vc_tap.sv
rtl/vc_tpc.sv
rtl/vc_bc1_in.sv
rtl/vc_bc1_out.sv
rtl/vc_bc_ctrlr.sv
rtl/vc_bsr.sv
rtl/vc_prog_store.sv
rtl/vc_init_data.sv
rtl/vc_engine.sv
rtl/vc_rstgen.sv
rtl/vc_sys_sync.sv
rtl/vestige_clamp.sv
