# Equivalence of the engine lines that the mutant draw passed over: each task checks the engine
# against a copy with one reset value changed (made by make mutants from mutants/passed_over.tsv)
# in the miter equiv_engine_miter.sv; PDR finds the inductive invariant itself. Task ctl is a
# fault that changes the status and must fail. make mutants writes each copy and a copy of this
# file with @EQUIV_DIR@ replaced by its run folder.
[tasks]
p01
p03
p04
p06
ctl

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang vc_pkg.sv vc_tap_if.sv vc_free_tap.sv vc_prog_if.sv vc_drive_if.sv vc_rst_req_if.sv vc_sync_2ff.sv vc_engine.sv vc_engine_gate.sv equiv_engine_miter.sv --top equiv_engine_miter
prep -top equiv_engine_miter
check -assert

[files]
../rtl/vc_pkg.sv
../rtl/vc_tap_if.sv
../formal/vc_free_tap.sv
../rtl/vc_prog_if.sv
../rtl/vc_drive_if.sv
../rtl/vc_rst_req_if.sv
../rtl/common/vc_sync_2ff.sv
../rtl/vc_engine.sv
equiv_engine_miter.sv
p01: vc_engine_gate.sv @EQUIV_DIR@/p01/vc_engine_gate.sv
p03: vc_engine_gate.sv @EQUIV_DIR@/p03/vc_engine_gate.sv
p04: vc_engine_gate.sv @EQUIV_DIR@/p04/vc_engine_gate.sv
p06: vc_engine_gate.sv @EQUIV_DIR@/p06/vc_engine_gate.sv
ctl: vc_engine_gate.sv @EQUIV_DIR@/ctl/vc_engine_gate.sv
