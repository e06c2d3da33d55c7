# Timing of a unit whose kept modules are replaced by their timing models, run through the
# flow's "run" target like timing.tcl
source $::env(SCRIPTS_DIR)/load.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
foreach lib $::env(MW_MODEL_LIBS) {
  foreach corner $::env(CORNERS) {
    read_liberty -corner $corner $lib
  }
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [concat $::env(ADDITIONAL_LEFS) $::env(MW_MODEL_LEFS)] {
  read_lef $lef
}
read_verilog $::env(MW_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc
source $::env(PLATFORM_DIR)/setRC.tcl

set_dont_use $::env(DONT_USE_CELLS)
repair_design -pre_placement

set out $::env(MW_REPORT_DIR)

report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -format end > $out/top.endpoints.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $out/top.paths.txt

# Cell area, each model at the area of its buffered module
array set model_area $::env(MW_MODEL_AREAS)
set area 0.0
foreach inst [get_cells *] {
  set master [get_property $inst liberty_cell]
  if { $master == "" || $master == "NULL" } {
    continue
  }
  set name [get_name $master]
  if { [info exists model_area($name)] } {
    set area [expr { $area + $model_area($name) }]
  } else {
    set area [expr { $area + [get_property $master area] }]
  }
}

set fd [open $out/top.figures.txt w]
puts $fd "wns [sta::worst_slack -max]"
puts $fd "tns [sta::total_negative_slack -max]"
puts $fd "area $area"
close $fd
