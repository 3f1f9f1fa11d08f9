# Persistence controller: one clock (a TCK period per step), TAP state from the state machine,
# k-induction.
[options]
mode prove
timeout 120
depth 10

[engines]
smtbmc yices

[script]
read_slang vc_pkg.sv vc_tap_if.sv vc_tap_fsm.sv vc_free_tap.sv vc_pin_ctrl_if.sv vc_tpc.sv vc_tpc_props.sv --top vc_tpc_props
prep -top vc_tpc_props
check -assert

[files]
../rtl/vc_pkg.sv
../rtl/vc_tap_if.sv
../rtl/vc_tap_fsm.sv
vc_free_tap.sv
../rtl/vc_pin_ctrl_if.sv
../rtl/vc_tpc.sv
vc_tpc_props.sv
