# One 400 MHz clock, slow corner; units are picoseconds
current_design $::env(DESIGN_NAME)

set clock_period 2500
set io_delay 500

create_clock -name core_clock -period $clock_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay $io_delay -clock core_clock $data_inputs
set_output_delay $io_delay -clock core_clock [all_outputs]

# The reset tree is not buffered before placement, so only data pins are
# timed until then.
set_false_path -from [get_ports rst_n]
