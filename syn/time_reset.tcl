# Time the reset's recovery and removal from the clock tree stage on
# The flow reads the SDC once, before placement, and has no variable that lifts its cut of rst_n.
unset_path_exceptions -from [get_ports rst_n]
puts "Reset timed from clock tree synthesis on"
