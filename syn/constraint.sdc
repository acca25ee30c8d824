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

# The registers that drive and take the ports sit on the same clock tree as
# this build's own. Port budgets are therefore given from the clock pin of
# one of its registers, so that once the tree is built they start at the
# tree's insertion delay at each corner, min and max apart. Before clock tree
# synthesis that pin sees the ideal clock, as the registers do.
set clock_sinks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_sinks [get_full_name $pin]
}
set port_reference [lindex [lsort $clock_sinks] 0]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk_i -reference_pin $port_reference $data_inputs
set_input_delay  -min $input_delay_min  -clock clk_i -reference_pin $port_reference $data_inputs
set_output_delay -max $output_delay_max -clock clk_i -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i -reference_pin $port_reference [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# In a unit build rst_ni stands for the synchronized reset and keeps its port
# budget. The top's rst_ni reaches only its reset synchronizer.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  # false path: the synchronizer samples rst_ni asynchronously by design
  set_false_path -from [get_ports rst_ni]
}
