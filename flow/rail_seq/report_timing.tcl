# Timing report of vc_rail_seq at one flow stage, run by OpenROAD through the flow's "run"
# target with TIMING_STAGE = 1_synth (synthesized netlist, no wires), 3_place (placed, estimated
# parasitics, ideal clock), 4_cts (clock tree built, propagated clock) or 6_final (routed,
# extracted parasitics). Prints the worst setup and hold slack per corner and the worst paths
# from the APB inputs and into the outputs; exits non-zero on a negative slack, a slew,
# capacitance or fanout violation after placement, or a missing file.
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(TIMING_STAGE)
if { ![file exists $::env(RESULTS_DIR)/$stage.odb] } {
  puts "TIMING-FAIL missing $stage.odb"
  exit 1
}
load_design $stage.odb $stage.sdc
if { $stage == "6_final" } {
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    puts "TIMING-FAIL missing 6_final.spef"
    exit 1
  }
  read_spef $spef
} elseif { $stage != "1_synth" } {
  source $::env(PLATFORM_DIR)/setRC.tcl
  estimate_parasitics -placement
}
if { $stage in {4_cts 6_final} } {
  set_propagated_clock [all_clocks]
}

set failures 0
foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1000] {
      if { $worst == "" || [$path_end slack] < [$worst slack] } { set worst $path_end }
    }
    if { $worst == "" } {
      puts "TIMING-FAIL ${stage} $corner $check: no constrained path"
      incr failures
      continue
    }
    set slack [sta::format_time [$worst slack] 3]
    puts "TARGET timing_${stage}_${corner}_${check} worst_slack_ns=$slack\
      endpoint=[get_full_name [$worst pin]] limit=0"
    if { [$worst slack] < 0 } { incr failures }
  }
  # The port paths, named so the report shows them: APB decode into the read-data and
  # register flops, and the output flops to their pins.
  puts "== $stage $corner: worst path from the APB inputs"
  report_checks -path_delay max -corner $corner -from [get_ports {psel penable pwrite paddr* pwdata*}] \
    -format full_clock -digits 3
  puts "== $stage $corner: worst path to an output"
  report_checks -path_delay max -corner $corner -to [all_outputs] -format full_clock -digits 3
  puts "== $stage $corner: worst setup path"
  report_checks -path_delay max -corner $corner -format full_clock -digits 3
  puts "== $stage $corner: worst hold path"
  report_checks -path_delay min -corner $corner -format full_clock -digits 3
}
report_check_types -max_slew -max_capacitance -max_fanout -violators
set electrical [expr {[sta::max_slew_violation_count] + [sta::max_capacitance_violation_count] \
  + [sta::max_fanout_violation_count]}]
# The synthesized netlist is not yet buffered (the flow repairs fanout and slew from the
# floorplan on), so its electrical figures are shown but judged only from placement on.
if { $stage == "1_synth" } {
  puts "INFO timing_${stage}_electrical violations=$electrical (before buffering, not judged)"
} else {
  puts "TARGET timing_${stage}_electrical violations=$electrical limit=0"
  if { $electrical > 0 } { incr failures }
}
puts [expr {$failures == 0 ? "TIMING-PASS $stage" : "TIMING-FAIL $stage $failures checks"}]
exit [expr {$failures == 0 ? 0 : 1}]
