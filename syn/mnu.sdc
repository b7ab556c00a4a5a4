# Minuet-IFU top-level constraints (ASAP7, times in ps)

source [file join [file dirname [info script]] clock.sdc]

# Budget every port against the back end, the L2 and the L2 TLB
set io_max_delay 1250
set io_min_delay 50
set_input_delay -clock clk -max $io_max_delay [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min_delay [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]
