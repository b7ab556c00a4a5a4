# Port clock of a unit

# Give the virtual clock of the ports the arrival of the clock at the unit's
# registers, and keep it so at every later step
align_virtual_clocks -follow
puts "pnr: the port clock follows the clock tree"
