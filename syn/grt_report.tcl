# Corner slack after global routing, from parasitics estimated on the global routes
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -global_routing

foreach corner $::env(CORNERS) {
  puts "RESULT grt_${corner}_setup [format %.0f [sta::worst_slack -max -scene $corner]] ps"
  puts "RESULT grt_${corner}_hold [format %.0f [sta::worst_slack -min -scene $corner]] ps"
}
puts "RESULT grt_instances [llength [[ord::get_db_block] getInsts]] cells"
puts "RESULT grt_area [sta::format_area [rsz::design_area] 0] um2"
