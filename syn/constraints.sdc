# Spreadwing-BDM timing constraints, times in picoseconds as in the ASAP7 cell libraries

current_design sw_bdm_top

set clock_period 1739
create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Ports are registered on the far side at the same clock
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock core_clock -min [expr {0.05 * $clock_period}] [all_outputs]

# pps_i enters through the two-stage synchronizer, so its arrival is unrelated to the clock
set_false_path -from [get_ports pps_i]
