# Timing report of a flow stage's database (placement parasitics estimated; clocks ideal before
# clock-tree synthesis, propagated after it): worst setup and hold slack per corner and clock,
# the worst paths, the unconstrained checks and the cell count. Run through the flow's "run"
# target with TIMING_STAGE set to the stage (for instance 4_cts). A negative slack or a clock with
# no constrained path is TIMING-FAIL (before the clock tree, hold at the macro's pins is still to
# be repaired, so the judged stage is 4_cts).
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(TIMING_STAGE)
set failures 0
load_design $stage.odb $stage.sdc
# From clock-tree synthesis on the clock network is real: propagate it.
if { [string index $stage 0] >= 4 } {
  set_propagated_clock [all_clocks]
}
estimate_parasitics -placement

foreach corner {slow fast} {
  foreach clock {tck sys_clk} {
    foreach {check delay} {setup max hold min} {
      set worst ""
      foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                          -to [get_clocks $clock]] {
        if { $worst == "" || [$path_end slack] < [$worst slack] } { set worst $path_end }
      }
      if { $worst == "" } {
        puts "TIMING $stage $corner $clock $check no-constrained-path"
        incr failures
        continue
      }
      if { [$worst slack] < 0 } { incr failures }
      puts "TIMING $stage $corner $clock $check worst_slack_ns=[sta::format_time [$worst slack] 3]\
 endpoint=[get_full_name [$worst pin]]"
    }
  }
  report_checks -path_delay max -corner $corner -group_path_count 3 -format full_clock
  report_checks -path_delay min -corner $corner -group_path_count 1 -format full_clock
}

check_setup -verbose -no_input_delay -unconstrained_endpoints -no_clock -loops
report_design_area
set logic_cells 0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] == "CORE" } { incr logic_cells }
}
puts "CELLS $stage logic_cells=$logic_cells instances=[llength [$block getInsts]]"
if { $failures > 0 } {
  puts "TIMING-FAIL $stage: $failures negative or unconstrained checks"
  exit 1
} else {
  puts "TIMING-PASS $stage"
}
