# Machala-MC timing constraints: one 400 MHz clock, every port timed
# Times are in picoseconds, the unit of the ASAP7 libraries.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Ports: the link, APB and PHY logic register close to the boundary
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {0.4 * $clock_period}] $inputs
set_input_delay -clock clk -min 50 $inputs
set_output_delay -clock clk -max [expr {0.4 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# Reset is asynchronous in assertion and released synchronously by the system
set_input_delay -clock clk -max [expr {0.4 * $clock_period}] [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]
