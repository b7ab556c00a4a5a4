# Minuet-IFU clock (ASAP7, times in ps)

set clock_period 3125
set setup_uncertainty 60
set hold_uncertainty 20

# Clock the unit, or give it a virtual clock
set clock_ports [get_ports -quiet clk_i]
if {[llength $clock_ports]} {
  create_clock -name clk -period $clock_period $clock_ports
} else {
  create_clock -name clk -period $clock_period
}

# Hold compares a launch and a capture on the same clock edge, so the period
# jitter in the setup uncertainty does not apply to it, and hold is repaired
# only once the clock tree is built and its skew is timed. The hold uncertainty
# keeps 20 ps for variation between the launching and capturing branches of the
# tree, which the two corners do not derate.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Leave the reset untimed until placement has buffered it. In layout the hook
# before clock tree synthesis removes this exception, so recovery and removal
# are checked and repaired from there on.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}
