# Timing and timing model of one kept module of a unit, run through the flow's "run" target
source $::env(SCRIPTS_DIR)/load.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
# Netlist names keep their brackets, which STA reads escaped
link_design [string map {[ \\[ ] \\]} $::env(MW_BLOCK)]
source $::env(PLATFORM_DIR)/setRC.tcl

# Clock only. The ports are timed in the unit, through the model written below.
create_clock -name core_clock -period 2500 [get_ports clk]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
if { [llength [get_ports -quiet rst_n]] } {
  set_false_path -from [get_ports rst_n]
}

# A buffer on every port, so the model shows the unit one buffer's load on each input and
# the module's own buffer trees inside
set_dont_use $::env(DONT_USE_CELLS)
buffer_ports -inputs -outputs -buffer_cell BUFx2_ASAP7_75t_R
repair_design -pre_placement

set out $::env(MW_REPORT_DIR)
set cell $::env(MW_BLOCK_CELL)

report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -format end > $out/$cell.endpoints.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $out/$cell.paths.txt

set fd [open $out/$cell.figures.txt w]
puts $fd "wns [sta::worst_slack -max]"
puts $fd "tns [sta::total_negative_slack -max]"
puts $fd "area [sta::format_area [rsz::design_area] 0]"
close $fd

# The model carries the port arcs of the buffered netlist into the unit's run
set_clock_latency -source 0 [all_clocks]
write_timing_model -scene WC -library_name $cell -cell_name $cell $out/$cell.lib
