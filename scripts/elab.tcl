# Elaboration check: read the whole design with read_slang and fail on any latch,
# combinational loop, undriven or multiply driven net. The Makefile sets
# ELAB_TOP, ELAB_FILELIST, ELAB_PARAMS (slang -G options) and ELAB_NETLIST (RTLIL copy to scan).
# Findings and the closing marker go through "yosys log": Tcl puts writes to
# stdout, not to the -l log that the Makefile reads.
yosys read_slang -f $::env(ELAB_FILELIST) --top $::env(ELAB_TOP) {*}$::env(ELAB_PARAMS) \
    -Wundriven-port -Wunassigned-variable -Werror
yosys hierarchy -check -top $::env(ELAB_TOP)
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -noinit -nolatches
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} {t:$_DLATCH_*} {t:$_SR_*}
yosys scc -expect 0
# The slang frontend ties a variable bit that nothing drives to x, which check
# does not report; a module-level connection to an x constant is such a bit.
yosys write_rtlil $::env(ELAB_NETLIST)
set netlist [open $::env(ELAB_NETLIST) r]
set undriven 0
while {[gets $netlist line] >= 0} {
  if {[regexp {^  connect (.*'[01xz]*x.*)$} $line -> what]} {
    yosys log "ERROR: undriven net bits: $what"
    incr undriven
  }
}
close $netlist
if {$undriven > 0} {
  error "$undriven undriven net connections"
}
yosys log "ELAB-CLEAN $::env(ELAB_TOP) $::env(ELAB_PARAMS)"
