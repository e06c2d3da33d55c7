# One 400 MHz clock for synthesis and layout; units are picoseconds
current_design $::env(DESIGN_NAME)

set clock_period 2500

# Inputs arrive 50 to 500 ps after the edge, and outputs must be valid 500 ps
# before the next edge and held 50 ps after it
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min -50

create_clock -name core_clock -period $clock_period [get_ports clk]

set reset_input [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] $reset_input]

# In layout the delays count from the clock at one of the unit's own registers.
# The units on either side sit on the same clock tree and see the edge about as
# late as we do. Counted from the clock port, the 50 ps minimum would fail hold
# by the whole insertion delay of the tree (300 to 430 ps at the slow corner).
set io_reference {}
if {[info exists ::env(MW_LAYOUT)]} {
  set io_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

set_input_delay -max $input_delay_max -clock core_clock {*}$io_reference $data_inputs
set_input_delay -min $input_delay_min -clock core_clock {*}$io_reference $data_inputs
set_output_delay -max $output_delay_max -clock core_clock {*}$io_reference [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock {*}$io_reference [all_outputs]

# The reset tree is buffered only in placement, so synthesis times data pins
# alone. Layout times the reset's release like any other input.
if {[info exists ::env(MW_LAYOUT)]} {
  set_input_delay -max $input_delay_max -clock core_clock {*}$io_reference $reset_input
  set_input_delay -min $input_delay_min -clock core_clock {*}$io_reference $reset_input
} else {
  set_false_path -from $reset_input
}
