# Machala-MC timing constraints, for the top and for each unit laid out alone
# Times are in picoseconds, the unit of the ASAP7 libraries.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Port clock
# Port delays are given against a virtual copy of the clock. Once the tree
# is built, the layout gives this clock the tree's earliest and latest
# insertion delay, since a unit's neighbours sit on the same tree. With an
# ideal clock at the ports every input would be padded for the whole tree.
create_clock -name clk_io -period $clock_period

# Clock uncertainty
# Setup keeps 100 ps for jitter between consecutive edges and for the skew
# between two units' leaves at the top, which neither unit's layout sees.
# Hold compares one edge with itself, so jitter drops out and 30 ps remain
# for that skew between units.
set setup_uncertainty 100
set hold_uncertainty 30
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_io}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_io}]

# Port budgets
# The link, APB and PHY logic register close to the boundary, so 40% of the
# cycle is given to the outside for setup. For hold a unit keeps each output
# for 45 ps after the edge, and its neighbour counts on those 45 ps at its
# inputs. The output and input minimum delays then add up to the hold
# uncertainty, so a path from a register of one unit into a register of the
# next is covered by the two units together. Registers drive nearly every
# output, and their clock-to-output delay alone keeps an output that long.
set port_delay_max [expr {0.4 * $clock_period}]
set port_hold 45
set input_delay_min $port_hold
set output_delay_min [expr {$hold_uncertainty - $port_hold}]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk_io -max $port_delay_max $data_inputs
set_input_delay -clock clk_io -min $input_delay_min $data_inputs
set_output_delay -clock clk_io -max $port_delay_max [all_outputs]
set_output_delay -clock clk_io -min $output_delay_min [all_outputs]

# Reset
# The system releases rst_n from a register on clk, so the release has the
# budget of a data input. Before placement rst_n reaches its registers on one
# unbuffered net, but synthesis estimates it with the buffer tree that
# placement builds, and the floorplan's timing repair found no miss on it in
# the units laid out, so the reset is timed from the start.
set_input_delay -clock clk_io -max $port_delay_max [get_ports rst_n]
set_input_delay -clock clk_io -min $input_delay_min [get_ports rst_n]
