# Corner slack and routing state of a finished layout, run through the flow's "run" target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set fd [open $::env(REPORTS_DIR)/6_layout.rpt w]

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  puts $fd "corner $corner setup [sta::worst_slack -max -scene $corner]"
  puts $fd "corner $corner hold [sta::worst_slack -min -scene $corner]"
}

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $fd "unrouted $unrouted"
puts $fd "area [sta::format_area [rsz::design_area] 0]"
close $fd
