# ============================================================================
# pnr_signoff.tcl : slack by corner and unrouted nets of a layout
# ============================================================================

# Runs after the flow's final report, on the routed design with its
# extracted parasitics and propagated clocks, and writes one line a figure
# for scripts/pnr_report.sh.
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack by corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws %.3f setup_tns %.3f hold_ws %.3f hold_tns %.3f" $corner \
    [worst_slack -corner $corner -max] [total_negative_slack -corner $corner -max] \
    [worst_slack -corner $corner -min] [total_negative_slack -corner $corner -min]]
}

# Unrouted nets
# A signal net with two or more pins and no wire has not been routed.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $report "nets signal $signal_nets unrouted $unrouted"

# Size
set block [ord::get_db_block]
set die [$block getDieArea]
set core [$block getCoreArea]
set cell_area [expr {[rsz::design_area] * 1e12}]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts $report [format "area die_um2 %.0f cell_um2 %.0f utilization %.1f instances %d" \
  [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}] $cell_area \
  [expr {100.0 * $cell_area / $core_area}] [llength [$block getInsts]]]
close $report
