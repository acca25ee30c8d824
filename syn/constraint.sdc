# ============================================================================
# constraint.sdc : 533 MHz core clock and port budgets
# ============================================================================

# ASAP7 libraries are in picoseconds.
set clock_period     1876
set input_delay_max  [expr {0.20 * $clock_period}]
set input_delay_min  [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min [expr {0.02 * $clock_period}]

# ============================================================================
# Clock
# ============================================================================

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# ============================================================================
# Ports
# ============================================================================

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk_i $data_inputs
set_input_delay  -min $input_delay_min  -clock clk_i $data_inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# The top's rst_ni reaches only its reset synchronizer, which samples it
# asynchronously by design, so those paths are false. In a unit build rst_ni
# stands for the synchronized reset and keeps its port budget.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
