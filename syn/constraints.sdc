# Spreadwing-BDM timing constraints, in picoseconds as in the ASAP7 cell libraries

# The flow reads the period for ABC from the clk_period variable
set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port clock
# The far side of every port is a register on the same clock tree as ours. After clock tree
# synthesis our registers see the propagated clock, while a port delay against core_clock stays
# on the ideal edge, so a unit laid out alone would need hold buffers for the whole insertion delay
# on every input (-410 ps into the ingest context macros). We therefore time the ports against a
# virtual clock that arrives with the tree's insertion delay. The latency must be a source latency,
# because a virtual clock cannot be propagated and its network latency is dropped with the
# propagated clocks. Before the tree exists core_clock gets the same latency as an ideal network
# latency, which the propagated clock replaces, so synthesis and placement see the ports as before.
set tree_latency 250
create_clock -name port_clock -period $clk_period
set_clock_uncertainty 50 [get_clocks port_clock]
set_clock_latency -source $tree_latency [get_clocks port_clock]
set_clock_latency $tree_latency [get_clocks core_clock]

# Every port is registered on the far side at the same clock
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -clock port_clock -max [expr {0.30 * $clk_period}] $inputs
set_input_delay -clock port_clock -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock port_clock -max [expr {0.30 * $clk_period}] $outputs
set_output_delay -clock port_clock -min [expr {0.05 * $clk_period}] $outputs

# pps_i is asynchronous and enters through the two-flop synchronizer, so its timing to the first
# flop is not checked. Units synthesized alone have no such port.
set pps [get_ports -quiet pps_i]
if {[llength $pps] > 0} {
  set_false_path -from $pps
}
