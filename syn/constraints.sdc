# Spreadwing-BDM timing constraints, in picoseconds as in the ASAP7 cell libraries

# The flow reads the period for ABC from the clk_period variable
set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Far side of the ports
# The register on the far side of every port hangs on the same clock tree as ours. After clock
# tree synthesis our registers see the propagated clock, while a port delay against the clock
# alone stays on the ideal edge, so a unit laid out alone would need hold buffers for the whole
# insertion delay on every input (-410 ps into the ingest context macros). We therefore give the
# port delays against the clock's arrival at one of our own flops, which tracks the tree at every
# corner. A virtual clock with a source latency cannot do that, because the tree is some 150 ps
# slower at WC than at BC. Before clock tree synthesis the arrival is the ideal edge, as before.
set far_side [lindex [get_pins -hierarchical */CLK] 0]

# Every port is registered on the far side at the same clock
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -clock core_clock -reference_pin $far_side -max [expr {0.30 * $clk_period}] $inputs
set_input_delay -clock core_clock -reference_pin $far_side -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock core_clock -reference_pin $far_side -max [expr {0.30 * $clk_period}] $outputs
set_output_delay -clock core_clock -reference_pin $far_side -min [expr {0.05 * $clk_period}] $outputs

# Those far-side registers also drive our inputs and load our outputs (DFFHQNx1, whose D pin is
# 0.52 fF at the slow corner)
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -pin QN $inputs
set_load 0.52 $outputs

# pps_i is asynchronous and enters through the two-flop synchronizer, so its timing to the first
# flop is not checked. Units synthesized alone have no such port.
set pps [get_ports -quiet pps_i]
if {[llength $pps] > 0} {
  set_false_path -from $pps
}
