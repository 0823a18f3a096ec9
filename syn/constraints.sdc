# Spreadwing-BDM timing constraints, in picoseconds as in the ASAP7 cell libraries

# The flow reads the period for ABC from the clk_period variable
set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Every port is registered on the far side at the same clock
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -clock core_clock -max [expr {0.30 * $clk_period}] $inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clk_period}] $outputs
set_output_delay -clock core_clock -min [expr {0.05 * $clk_period}] $outputs

# pps_i is asynchronous and enters through the two-flop synchronizer, so its timing to the first
# flop is not checked. Units synthesized alone have no such port.
set pps [get_ports -quiet pps_i]
if {[llength $pps] > 0} {
  set_false_path -from $pps
}
