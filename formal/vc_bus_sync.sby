# Handshake bus synchronizer at the block's field width: src_clk and dst_clk, multiclock,
# k-induction. Boolector: at 64 bits yices did not finish the base case within the timeout.
[options]
mode prove
timeout 120
multiclock on
depth 8

[engines]
smtbmc boolector

[script]
read_slang vc_pkg.sv vc_sync_2ff.sv vc_sync_2ff_arst.sv vc_reset_sync.sv vc_bus_sync.sv vc_bus_sync_props.sv --top vc_bus_sync_props
prep -top vc_bus_sync_props
check -assert

[files]
../rtl/vc_pkg.sv
../rtl/common/vc_sync_2ff.sv
../rtl/common/vc_sync_2ff_arst.sv
../rtl/common/vc_reset_sync.sv
../rtl/common/vc_bus_sync.sv
vc_bus_sync_props.sv
