# SDF of the routed layout, one file per corner, and the routed netlist they annotate, for the
# gate-level glitch test: cell and wire delays from the extracted parasitics with the clock tree
# propagated. Three things Icarus' SDF reader does not take are changed: an escaped instance
# name is split at its dots, so instances whose names hold other than letters, digits and
# underscores are renamed first (in memory only; the database is not written) and the netlist
# is written from the same renamed design; COND entries do not parse, so they are dropped and
# each arc keeps its unconditional IOPATH, which the file also holds; the header's operating
# conditions have no typical value and the timing checks are not simulated, so both are left
# out. Run by OpenROAD through the flow's "run" target; prints SDF- lines and exits non-zero on
# a missing file or corner, a failed rename or a COND left in the file.
source $::env(SCRIPTS_DIR)/load.tcl

proc need_file { path } {
  if { ![file exists $path] } {
    puts "SDF-FAIL missing $path"
    exit 1
  }
  return $path
}

need_file $::env(RESULTS_DIR)/6_final.odb
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef [need_file $::env(RESULTS_DIR)/6_final.spef]

# Plain names: every character outside [A-Za-z0-9_] becomes an underscore, with a suffix where
# that name is taken.
set block [ord::get_db_block]
set taken [dict create]
foreach inst [$block getInsts] { dict set taken [$inst getName] 1 }
set renamed 0
foreach inst [$block getInsts] {
  set name [$inst getName]
  if { [regexp {^[A-Za-z_][A-Za-z0-9_]*$} $name] } { continue }
  regsub -all {[^A-Za-z0-9_]} $name _ plain
  set candidate $plain
  set suffix 0
  while { [dict exists $taken $candidate] } {
    incr suffix
    set candidate ${plain}_$suffix
  }
  if { ![$inst rename $candidate] } {
    puts "SDF-FAIL could not rename instance $name"
    exit 1
  }
  dict set taken $candidate 1
  incr renamed
}
puts "SDF-RENAMED $renamed instances"

set netlist $::env(RESULTS_DIR)/6_final_sdf.v
file delete -force $netlist
write_verilog -remove_cells [find_physical_only_masters] $netlist
need_file $netlist
puts "SDF-WRITTEN netlist $netlist"

foreach corner {slow fast} {
  if { $corner ni $::env(CORNERS) } {
    puts "SDF-FAIL corner $corner is not analysed (CORNERS = $::env(CORNERS))"
    exit 1
  }
  set sdf_file $::env(RESULTS_DIR)/6_final_$corner.sdf
  file delete -force $sdf_file
  write_sdf -scene $corner -divider / -include_typ -no_timestamp -no_version $sdf_file
  set sdf [open [need_file $sdf_file]]
  set text [read $sdf]
  close $sdf
  set conds [regsub -all {\n *\(COND [^\n]*\n *\(IOPATH [^\n]*\)\)} $text {} text]
  regsub -all {\n *\((VOLTAGE|PROCESS|TEMPERATURE) [^\n]*\)} $text {} text
  set checks [regsub -all {\n *\(TIMINGCHECK(\n *\([A-Z]+ [^\n]*\))*\n *\)} $text {} text]
  if { [string first "(COND" $text] >= 0 || [string first "TIMINGCHECK" $text] >= 0 } {
    puts "SDF-FAIL $corner: a COND or TIMINGCHECK entry is left in $sdf_file"
    exit 1
  }
  set sdf [open $sdf_file w]
  puts -nonewline $sdf $text
  close $sdf
  puts "SDF-WRITTEN $corner $sdf_file ($conds COND arcs and $checks timing-check blocks left out)"
}
