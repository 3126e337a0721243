# ============================================================================
# sta.tcl : corner timing of the synthesized netlist
# ============================================================================
# env: NETLIST, SDC, CORNER, LIBS (space separated), REPORT
foreach lib $::env(LIBS) { read_liberty $lib }
read_verilog $::env(NETLIST)
link_design grm_top
read_sdc $::env(SDC)

# Resets are unbuffered before placement, so recovery and removal wait for layout
set_false_path -to [get_pins -hierarchical */RESET_B]

set report [open $::env(REPORT) w]
puts $report "corner $::env(CORNER)"
puts $report "setup_wns [format %.3f [worst_slack -max]]"
puts $report "hold_wns [format %.3f [worst_slack -min]]"
puts $report "setup_tns [format %.3f [total_negative_slack -max]]"
close $report
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded > $::env(REPORT).paths
report_checks -path_delay min -group_path_count 2 >> $::env(REPORT).paths
