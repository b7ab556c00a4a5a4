# Minuet-IFU timing constraints (ASAP7, times in ps)

set clock_period 3125
set io_max_delay 1250
set io_min_delay 50

# Give a unit without a clock input a virtual clock of the same period
set clock_ports [get_ports -quiet clk_i]
if {[llength $clock_ports]} {
  create_clock -name clk -period $clock_period $clock_ports
} else {
  create_clock -name clk -period $clock_period
}
set_clock_uncertainty 60 [get_clocks clk]

# Inputs and outputs share the clock with the back end, the L2 and the L2 TLB
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_ports]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# The asynchronous reset is not timed as a data path before placement
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}
