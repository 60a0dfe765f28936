# Time the reset release from clock tree synthesis on

# The placement steps have buffered the reset net by now, so the exception
# that kept it out of synthesis and floorplanning is dropped.
unset_path_exceptions -from [get_ports rst_n]
puts "Reset release timed from here on: exception from rst_n removed"
