# Release check of the routed layout, run by OpenROAD through the flow's "run" target: every net
# routed, no router DRC violation, setup and hold (recovery and removal included) slack >= 0 per
# corner and clock on the extracted parasitics, a delay on every port, clock-domain crossings
# within one sys_clk period. Prints TARGET lines and exits non-zero on any failure, a missing
# file or a missing figure.
source $::env(SCRIPTS_DIR)/load.tcl

set failures 0
proc result { item figures passed } {
  puts "TARGET pnr_$item $figures [expr {$passed ? {PASS} : {FAIL}}]"
  if { !$passed } { incr ::failures }
}
proc need_file { path } {
  if { ![file exists $path] } {
    puts "PNR-CHECK-FAIL missing $path"
    exit 1
  }
  return $path
}

need_file $::env(RESULTS_DIR)/6_final.odb
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef [need_file $::env(RESULTS_DIR)/6_final.spef]
set block [ord::get_db_block]

# Routing: a signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } { continue }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
  if { [$net getWire] == "NULL" } { incr unrouted }
}
set routed [design_is_routed]
result routed "unrouted_nets=$unrouted design_is_routed=$routed limit=0" \
  [expr { $unrouted == 0 && $routed }]

# Router DRC: the detailed router's violation report and its final metric must agree on zero.
set drc_file [open [need_file $::env(REPORTS_DIR)/5_route_drc.rpt]]
set drc_listed [regexp -all -line {violation type} [read $drc_file]]
close $drc_file
set metric_file [open [need_file $::env(LOG_DIR)/5_2_route.json]]
set drc_metric [regexp -all -inline {"detailedroute__route__drc_errors":\s*(-?[0-9]+)} \
  [read $metric_file]]
close $metric_file
if { [llength $drc_metric] == 0 } {
  puts "PNR-CHECK-FAIL no detailedroute__route__drc_errors figure in 5_2_route.json"
  exit 1
}
set drc_errors [lindex $drc_metric end]
result drc "violations=$drc_errors listed=$drc_listed limit=0" \
  [expr { $drc_errors == 0 && $drc_listed == 0 }]

# Timing per corner and capturing clock; the worst path end over all path groups.
foreach corner {slow fast} {
  if { $corner ni $::env(CORNERS) } {
    puts "PNR-CHECK-FAIL corner $corner is not analysed (CORNERS = $::env(CORNERS))"
    exit 1
  }
  foreach clock {tck sys_clk} {
    foreach {check delay} {setup max hold min} {
      set worst ""
      foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                          -to [get_clocks $clock]] {
        if { $worst == "" || [$path_end slack] < [$worst slack] } { set worst $path_end }
      }
      if { $worst == "" } {
        result ${check}_${corner}_${clock} "no constrained path" 0
        continue
      }
      set slack [sta::format_time [$worst slack] 3]
      set endpoint "[get_full_name [$worst pin]] ([$worst check_role])"
      result ${check}_${corner}_${clock} "worst_slack_ns=$slack endpoint=$endpoint limit=0" \
        [expr { [$worst slack] >= 0 }]
      if { [$worst slack] < 0 } {
        report_checks -path_delay $delay -corner $corner -to [$worst pin] -format full_clock
      }
    }
  }
}

# Port delays: check_setup names inputs without one; outputs are checked one by one.
sta::redirect_string_begin
set inputs_clean [check_setup -verbose -no_input_delay -unconstrained_endpoints -no_clock -loops]
set setup_text [sta::redirect_string_end]
set outputs_missing {}
foreach port [all_outputs] {
  set constrained 0
  foreach path_end [find_timing_paths -path_delay max -to $port] {
    if { [$path_end is_output_delay] } { set constrained 1 }
  }
  if { !$constrained } { lappend outputs_missing [get_full_name $port] }
}
if { !$inputs_clean } { puts $setup_text }
set port_figures "inputs_clean=$inputs_clean outputs_missing=[llength $outputs_missing]"
result port_delays [string trim "$port_figures $outputs_missing"] \
  [expr { $inputs_clean && [llength $outputs_missing] == 0 }]

# Clock-domain crossings, which the asynchronous clock groups leave untimed: every register path
# between the clocks must settle within one sys_clk period, clock latency excluded, so that the
# bus synchronizer's held data is stable before its request is seen two edges later.
set crossing_bound [format %.1f [get_property [get_clocks sys_clk] period]]
if { [catch { unset_clock_groups -asynchronous -name tck_sys_async } message] } {
  puts "PNR-CHECK-FAIL clock group tck_sys_async not found: $message"
  exit 1
}
foreach {from to} {tck sys_clk sys_clk tck} {
  set_max_delay $crossing_bound -ignore_clock_latency \
    -from [all_registers -clock $from] -to [all_registers -clock $to]
}
# Path ends live only until the next search: keep their figures, not the objects.
foreach corner {slow fast} {
  set worst_slack ""
  foreach {from to} {tck sys_clk sys_clk tck} {
    foreach path_end [find_timing_paths -path_delay max -corner $corner \
                        -from [all_registers -clock $from] -to [all_registers -clock $to]] {
      if { $worst_slack == "" || [$path_end slack] < $worst_slack } {
        set worst_slack [$path_end slack]
        set worst_pin [get_full_name [$path_end pin]]
      }
    }
  }
  if { $worst_slack == "" } {
    result crossing_${corner} "no crossing path found (clock group tck_sys_async not cut?)" 0
    continue
  }
  result crossing_${corner} "worst_slack_ns=[sta::format_time $worst_slack 3]\
 endpoint=$worst_pin bound_ns=$crossing_bound limit=0" [expr { $worst_slack >= 0 }]
}

# Figures without a limit: area and cell count.
sta::redirect_string_begin
report_design_area
set area_text [string trim [sta::redirect_string_end]]
set logic_cells 0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] == "CORE" } { incr logic_cells }
}
puts "TARGET pnr_area $area_text"
puts "TARGET pnr_cells logic_cells=$logic_cells instances=[llength [$block getInsts]]"

if { $failures != 0 } {
  puts "PNR-CHECK-FAIL $failures item(s) failed"
  exit 1
}
puts "PNR-CHECK-PASS"
