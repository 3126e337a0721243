#!/usr/bin/env bash
# ============================================================================
# pnr_report.sh : check the layout reports of one unit
# ============================================================================
# usage: pnr_report.sh WORK UNIT
set -euo pipefail
work=$1
unit=$2
reports=$work/reports/ihp-sg13g2/$unit/base
logs=$work/logs/ihp-sg13g2/$unit/base

signoff=$reports/6_signoff.rpt
route_log=$logs/5_2_route.log
for report in "$reports/6_finish.rpt" "$signoff" "$route_log"; do
  [ -s "$report" ] || { echo "FAIL $unit: missing report $report"; exit 1; }
done

# Router DRC
# The detailed router prints its count of violations after every pass, and
# the last count is the one left in the layout.
drc=$(sed -n 's/^.*Number of violations = \([0-9][0-9]*\)\.$/\1/p' "$route_log" | tail -n 1)
[ -n "$drc" ] || { echo "FAIL $unit: no violation count in $route_log"; exit 1; }

# Slack, routing and size
# Every line must have a known form, and both corners, the net count and
# the size must be there.
awk -v unit="$unit" -v drc="$drc" '
  function fail(text) { print "FAIL " unit ": " text; failed = 1; exit 1 }
  /^corner (slow|fast) setup_ws -?[0-9]+\.[0-9]+ setup_tns -?[0-9]+\.[0-9]+ hold_ws -?[0-9]+\.[0-9]+ hold_tns -?[0-9]+\.[0-9]+$/ {
    corner[$2] = $0
    setup[$2] = $4
    hold[$2] = $8
    next
  }
  /^nets signal [0-9]+ unrouted [0-9]+$/ { nets = $3; unrouted = $5; next }
  /^area die_um2 [0-9]+ cell_um2 [0-9]+ utilization [0-9.]+ instances [0-9]+$/ {
    die = $3; cell = $5; utilization = $7; instances = $9
    next
  }
  { fail("unparsed line " FNR " of " FILENAME ": " $0) }
  END {
    if (failed) exit 1
    if (!("slow" in corner) || !("fast" in corner)) fail("a corner is missing from " FILENAME)
    if (nets == "") fail("no net count in " FILENAME)
    if (die == "") fail("no size in " FILENAME)

    printf "%s: die %d um2, cells %d um2 (%.1f %%), %d instances\n", unit, die, cell, utilization, instances
    printf "%s: %d signal nets, %d unrouted, %d router DRC violations\n", unit, nets, unrouted, drc
    printf "%s: %-6s %10s %10s\n", unit, "corner", "setup_ws", "hold_ws"
    split("slow fast", corners, " ")
    for (c = 1; c <= 2; c++) printf "%s: %-6s %10s %10s\n", unit, corners[c], setup[corners[c]], hold[corners[c]]

    if (unrouted > 0) fail(unrouted " unrouted nets")
    if (drc > 0) fail(drc " router DRC violations")
    for (c = 1; c <= 2; c++) {
      if (setup[corners[c]] + 0 < 0) fail("negative setup slack at the " corners[c] " corner")
      if (hold[corners[c]] + 0 < 0) fail("negative hold slack at the " corners[c] " corner")
    }
    print unit ": layout passed"
  }
' "$signoff"
