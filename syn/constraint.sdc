# ============================================================================
# constraint.sdc : 96 MHz clock and port delays for grm_top
# ============================================================================

set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Port delays, as a share of the period taken outside the block
set in_ports  [all_inputs -no_clocks]
set out_ports [all_outputs]
set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk $in_ports
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk $in_ports
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $out_ports
set_output_delay -min [expr {0.00 * $clk_period}] -clock clk $out_ports

# rst_n enters a two-flop synchronizer, so only its release is timed inside
set_false_path -from [get_ports rst_n]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $in_ports
set_load 0.02 $out_ports
