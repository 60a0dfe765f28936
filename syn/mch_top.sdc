# Machala-MC timing constraints for the top and for each unit laid out alone
# Times are in picoseconds, the unit of the ASAP7 libraries.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are given against a virtual copy of the clock. A unit laid out
# alone has neighbours on the same clock tree, so once the tree is built the
# layout gives this clock the tree's own insertion delay (syn/align_port_clock.tcl).
# With an ideal clock at the ports, every input would need some 120 ps of hold
# padding that the whole chip does not have to pay.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty 100 [get_clocks {clk clk_io}]

# Port delays
# The link, APB and PHY logic register close to the boundary, so 40 % of the
# cycle is given to the outside for setup and 50 ps for hold.
set port_delay_max [expr {0.4 * $clock_period}]
set port_delay_min 50
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk_io -max $port_delay_max $data_inputs
set_input_delay -clock clk_io -min $port_delay_min $data_inputs
set_output_delay -clock clk_io -max $port_delay_max [all_outputs]
set_output_delay -clock clk_io -min $port_delay_min [all_outputs]

# Reset
# The reset is asserted asynchronously and released synchronously by the
# system, so its release is timed like a data input.
set_input_delay -clock clk_io -max $port_delay_max [get_ports rst_n]
set_input_delay -clock clk_io -min $port_delay_min [get_ports rst_n]

# The reset drives every control flop on one net, which has no buffer tree
# until placement repairs it, so its recovery and removal checks would fail by
# nanoseconds in synthesis and floorplanning. We cut them here, and the layout
# removes this exception before clock tree synthesis (syn/time_reset.tcl),
# from which point the reset is timed like the data pins.
set_false_path -from [get_ports rst_n]
