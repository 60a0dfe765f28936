# Give the port clock the insertion delay of the built clock tree

# The early and late latencies of the tree's leaves become the source latency
# of clk_io, so that a port path starts and ends where a neighbour's register
# on the same tree would.
set latency_file [file join $::env(REPORTS_DIR) clock_latency.rpt]
report_clock_latency -clock clk > $latency_file
set latency_lines [regexp -all -inline -line {^\s*([0-9.]+)\s+([0-9.]+)\s+latency$} \
  [read [set channel [open $latency_file]]]]
close $channel
if {[llength $latency_lines] < 3} {
  error "align_port_clock: no latency line in $latency_file"
}
set early [lindex $latency_lines 1]
set late [lindex $latency_lines 2]
set_clock_latency -source -min $early [get_clocks clk_io]
set_clock_latency -source -max $late [get_clocks clk_io]
puts "Port clock latency: $early ps early, $late ps late"
