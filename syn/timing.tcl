# Post-synthesis timing and area of one unit, run through the flow's "run" target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Buffer high-fanout nets and fix slew and capacitance before the reports.
# Without placement repair_design only resizes, so it runs in its
# pre-placement mode, which builds the buffer trees from gain alone.
set_dont_use $::env(DONT_USE_CELLS)
repair_design -pre_placement

set out $::env(MW_REPORT_DIR)

# Worst endpoints, one path each
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -format end > $out/endpoints.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -format summary > $out/summary.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $out/paths.txt

set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]
set area [sta::format_area [rsz::design_area] 0]
set fd [open $out/figures.txt w]
puts $fd "wns $wns"
puts $fd "tns $tns"
puts $fd "area $area"
close $fd
report_design_area
