# TAP state machine: one clock (rising TCK), k-induction.
[options]
mode prove
timeout 120
depth 8

[engines]
smtbmc yices

[script]
read_slang vc_pkg.sv vc_tap_fsm.sv vc_tap_fsm_props.sv --top vc_tap_fsm_props
prep -top vc_tap_fsm_props
check -assert

[files]
../rtl/vc_pkg.sv
../rtl/vc_tap_fsm.sv
vc_tap_fsm_props.sv
