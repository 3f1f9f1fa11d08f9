# IC_RESET pulse generator: TCK (both edges) and sys_clk, multiclock. PDR (unbounded): with free
# clocks a k-induction would need an invariant for every stretch of stopped clocks.
[options]
mode prove
timeout 120
multiclock on

[engines]
abc pdr

[script]
read_slang vc_pkg.sv vc_tap_if.sv vc_free_tap.sv vc_rst_req_if.sv vc_sync_2ff.sv vc_sync_2ff_arst.sv vc_reset_sync.sv vc_rstgen.sv vc_rstgen_props.sv --top vc_rstgen_props
prep -top vc_rstgen_props
check -assert

[files]
../rtl/vc_pkg.sv
../rtl/vc_tap_if.sv
vc_free_tap.sv
../rtl/vc_rst_req_if.sv
../rtl/common/vc_sync_2ff.sv
../rtl/common/vc_sync_2ff_arst.sv
../rtl/common/vc_reset_sync.sv
../rtl/vc_rstgen.sv
vc_rstgen_props.sv
