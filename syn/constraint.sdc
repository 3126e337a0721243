# ============================================================================
# constraint.sdc : 96 MHz clock and port timing of the switch
# ============================================================================

# Clock
# The flow takes the period for ABC from the first "set clk_period" line, so
# that line keeps single spaces. The setup uncertainty covers jitter and skew
# and the hold uncertainty skew alone, because a hold check launches and
# captures on the same edge.
set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold  0.10 [get_clocks clk]

# Port budgets, as shares of the period
# The codec and APB logic outside the block take 30 % of the period on either
# side. An input changes no earlier than 5 % of the period after the edge,
# and an output may change at the edge itself.
set in_ports  [all_inputs -no_clocks]
set out_ports [all_outputs]

set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk $in_ports
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $in_ports
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $out_ports
set_output_delay -min [expr {0.00 * $clk_period}] -clock clk $out_ports

# Drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $in_ports
set_load         0.02                          $out_ports

# Reset
# At the top level rst_n reaches only the asynchronous inputs of the reset
# synchronizer. Its assertion is asynchronous and its release is taken again
# by the synchronizer flops, so it has no timing relation to clk. A unit's
# rst_n comes from the synchronizer and is timed.
if {[current_design] eq "grm_top"} {
  set_false_path -from [get_ports rst_n]
}
