# Machala-MC timing constraints, for the top and for each unit laid out alone
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# Setup keeps 100 ps for jitter between consecutive edges and for the skew
# between two units' leaves at the top, which neither unit's layout sees.
# Hold compares one edge with itself, so jitter drops out and 30 ps remain
# for that skew between units.
set setup_uncertainty 100
set hold_uncertainty 30
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Top-level wire
# Neighbouring units must be placed so that every wire between two of their
# pins is at most 100 um long. A longer one needs a repeater or a register at
# the top, which these budgets do not cover. At the flow's signal RC for
# ASAP7 (0.0323 kohm and 0.173 fF per um) such a wire has 17.3 fF and an
# Elmore delay of 30 ps into the next pin.
set top_wire_length 100
set top_wire_delay 30
set top_wire_load [expr {$top_wire_length * 0.173}]

# Port budgets
# A path from a register of one unit into a register of its neighbour is cut
# in two at the port, and each unit checks its own part. The top-level wire
# belongs to neither unit, so its delay is taken out of the split. The output
# maximum delay of one unit and the input maximum delay of the next add up to
# the cycle less the setup uncertainty plus the wire. For example, the
# 1,000 ps before a neighbour's input pin hold our 970 ps and the wire's 30 ps.
# Inputs get the larger share because they reach deeper logic (the pool
# check, the arbiter's deficits), while nearly every output leaves a
# register. A path from an input straight to an output has no time left in
# this split, so such a path must be registered in the RTL.
#
# For hold a unit keeps each output for 45 ps after the edge, and its
# neighbour counts on those 45 ps at its inputs. The output and input minimum
# delays then add up to the hold uncertainty, so the pair covers the whole
# path here as well. The wire can only lengthen a hold path, so it is left out.
set path_budget [expr {$clock_period - $setup_uncertainty}]
set input_delay_max 1000
set output_delay_max [expr {$path_budget - $input_delay_max + $top_wire_delay}]
set port_hold 45
set input_delay_min $port_hold
set output_delay_min [expr {$hold_uncertainty - $port_hold}]

# Reset budget
# The system releases rst_n from a register on clk, and a buffer tree at the
# top carries it to the rst_n pin of each of the 13 units. Every unit builds
# its own tree inside, so the top's tree reaches only those pins, but they
# are spread over the whole die. We give that tree 1,000 ps, twelve stages of
# a BUFx12 and 100 um of wire at about 80 ps each at the slow corner, on top
# of the release register's 150 ps from clock to output. The unit keeps
# 1,250 ps for its own tree and the recovery time. The minimum stays at the
# data inputs' 45 ps, far below any real tree, so removal is checked with
# margin to spare.
set reset_delay_max 1150
set reset_delay_min $port_hold

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
proc mch_port_delays {args} {
  set rst_n [get_ports rst_n]
  set_input_delay -clock clk -max $::input_delay_max {*}$args $::data_inputs
  set_input_delay -clock clk -min $::input_delay_min {*}$args $::data_inputs
  set_input_delay -clock clk -max $::reset_delay_max {*}$args $rst_n
  set_input_delay -clock clk -min $::reset_delay_min {*}$args $rst_n
  set_output_delay -clock clk -max $::output_delay_max {*}$args [all_outputs]
  set_output_delay -clock clk -min $::output_delay_min {*}$args [all_outputs]
}
mch_port_delays

# Port loads and transitions
# The flow buffers every port with a BUFx2, so each output drives a
# neighbour's BUFx2 (0.51 fF) through the top-level wire, and each data input
# sees the edge that a neighbour's BUFx2 gives at the far end of that wire.
# The driver's delay is already in the neighbour's part of the path, so the
# inputs get a transition and no driving cell. A BUFx2 into this load gives
# 131 ps at the slow corner and 47 ps at the fast one, and the wire's own
# 0.9 RC adds about 50 ps. The maximum adds the two as a root sum of squares
# (140 ps), and the minimum leaves the wire out and rounds down (45 ps),
# since a sharper edge is the worse case for hold. rst_n comes from a BUFx12
# through the same wire (33 ps and 15 ps at the two corners), which gives
# 60 ps and 15 ps.
set port_load [expr {$top_wire_load + 0.51}]
set_load $port_load [all_outputs]
set_input_transition -max 140 $data_inputs
set_input_transition -min 45 $data_inputs
set_input_transition -max 60 [get_ports rst_n]
set_input_transition -min 15 [get_ports rst_n]

# Reset cut before the tree
# Before placement only data pins are timed, because rst_n is still one
# unbuffered net to every register. The reset is cut here, and the layout
# lifts the cut as the clock tree stage starts, once the reset tree has been
# built. The flow reads this file only once, before placement, and carries
# its own written copy on, so the cut cannot depend on a test in this file.
# Synthesis never times the reset.
set_false_path -from [get_ports rst_n]

# Port clock
# A neighbour's register sits on the same clock tree as this unit's own, so
# the port delays count from the clock's arrival at one of our registers,
# taken at each corner from the built tree. Before the tree exists that
# arrival is the ideal edge. The register-file macros are left out, because
# their clock pins arrive earlier than any register's and would make every
# port pay that spread. The delays above stay in place where no register can
# be named (synthesis reads this file before it has built any).
set reference_names {}
foreach cell [all_registers -edge_triggered -cells] {
  if {![get_property $cell is_memory]} {
    lappend reference_names [get_full_name $cell]
  }
}
if {[llength $reference_names] > 0} {
  set reference_cell [lindex [lsort $reference_names] [expr {[llength $reference_names] / 2}]]
  set reference_pin [get_pins -of_objects [get_cells $reference_cell] -filter "is_clock"]
  mch_port_delays -reference_pin $reference_pin
}
