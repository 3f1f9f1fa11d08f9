# INIT_RUN engine: one clock (rising TCK), k-induction.
[options]
mode prove
timeout 120
depth 6

[engines]
smtbmc yices

[script]
read_slang vc_pkg.sv vc_tap_if.sv vc_free_tap.sv vc_prog_if.sv vc_drive_if.sv vc_rst_req_if.sv vc_sync_2ff.sv vc_engine.sv vc_engine_props.sv --top vc_engine_props
prep -top vc_engine_props
check -assert

[files]
../rtl/vc_pkg.sv
../rtl/vc_tap_if.sv
vc_free_tap.sv
../rtl/vc_prog_if.sv
../rtl/vc_drive_if.sv
../rtl/vc_rst_req_if.sv
../rtl/common/vc_sync_2ff.sv
../rtl/vc_engine.sv
vc_engine_props.sv
