#!/usr/bin/env bash
# ============================================================================
# synth_report.sh : check the synthesis and timing reports, print a summary
# ============================================================================
# usage: synth_report.sh WORK TOP PART...
set -euo pipefail
work=$1
top=$2
shift 2
parts="$*"
reports=$work/reports/ihp-sg13g2

stats=()
for part in $parts; do
  stats+=("$reports/$part/base/synth_stat.txt")
done
sta=$reports/$top/base/sta_summary.txt
for report in "${stats[@]}" "$sta"; do
  [ -s "$report" ] || { echo "FAIL: missing report $report"; exit 1; }
done

# Cells and area
# Every line of the statistics must have a known form. A unit is a module
# named without the instance path that slang appends, and the units run
# apart stand in the top as black boxes of unknown area. Buffers are counted
# apart, because the flow removes the buffers ABC inserts and buffers again
# after placement.
awk -v parts="$parts" '
  function fail(text) { print "FAIL: " text; failed = 1; exit 1 }
  BEGIN { split(parts, list, " "); for (i in list) split_unit[list[i]] = 1 }
  /^=== design hierarchy ===$/ { section = "total"; next }
  /^=== .* ===$/ {
    section = "module"
    unit = $2
    sub(/\$.*/, "", unit)
    if (!(unit in instances)) order[++units] = unit
    instances[unit]++
    next
  }
  /^ *$/ || /^[0-9]+\. Printing statistics\.$/ || /^ *[+|]/ { next }
  /^ +[0-9]+ +([0-9.E+]+|-) +cells$/ {
    if (section == "module") cells[unit] += $1
    next
  }
  /^ +[0-9]+ +- +[^ ]+$/ && ($3 in split_unit) {
    if (section == "module") cells[unit] -= $1
    next
  }
  /^ +Area for cell type \\[^ ]+ is unknown!$/ {
    name = $5
    sub(/^\\/, "", name)
    if (!(name in split_unit)) fail("no area for cell " name " in " FILENAME)
    next
  }
  /^ +[0-9-]+ +- +[^ ]/ { next }
  /^ +[0-9]+ +[0-9.E+]+ +[^ ]+$/ {
    if (section == "module" && $3 ~ /^RM_IHPSG13/) { macros += $1; macro_area += $2 }
    if (section == "module" && $3 ~ /^sg13g2_buf_/) buffers[unit] += $1
    next
  }
  /^ +Chip area for (top )?module / {
    if (section == "module") area[unit] += $NF
    next
  }
  /^ +of which used for sequential elements: / { next }
  { fail("unparsed line " FNR " of " FILENAME ": " $0) }
  END {
    if (failed) exit 1
    for (i = 1; i <= units; i++) {
      unit = order[i]
      total += cells[unit]
      total_buffers += buffers[unit]
      total_area += area[unit]
    }
    if (total == 0) fail("no cells in the statistics")
    printf "cells %d (buffers %d), area %.0f um2, macros %d of %.0f um2\n\n", \
      total, total_buffers, total_area, macros, macro_area
    printf "%-14s %9s %9s %9s %12s\n", "unit", "instances", "cells", "buffers", "area_um2"
    for (i = 1; i <= units; i++) {
      unit = order[i]
      printf "%-14s %9d %9d %9d %12.0f\n", unit, instances[unit], cells[unit], buffers[unit], area[unit]
    }
  }
' "${stats[@]}"

# Slack
# Every line of the summary must parse, and both netlist states must be
# there in full. The netlist as synthesized is shown for comparison, and
# the target is judged on the buffered one. A negative slack there fails,
# and so does a pin left over a slew, capacitance or fanout limit, because
# its delay would then come from outside the library's tables.
awk '
  function fail(text) { print "FAIL: " text; failed = 1; exit 1 }
  function known(state) { if (state != "synth" && state != "buffered") fail("unknown netlist state " state " in line " FNR) }
  function slack(state, value) { if (state == "buffered" && value + 0 < 0) negative++ }
  /^reset_sources( [^ ]+)*$/ {
    for (i = 2; i <= NF; i++)
      if ($i != "rst_n" && $i !~ /u_rst_sync\//) fail("reset from " $i ", not from rst_n or its synchronizer")
    resets = NF - 1
    next
  }
  /^buffering repair_design( -[a-z_]+( [0-9.]+)?)+$/ {
    method = substr($0, 11)
    next
  }
  /^buffering_time [0-9]+$/ {
    buffer_time = $2
    next
  }
  /^[a-z]+ cells [0-9]+ buffers [0-9]+ area [0-9]+$/ {
    known($1)
    cells[$1] = $3
    buffers[$1] = $5
    area[$1] = $7
    next
  }
  /^[a-z]+ violations slew [0-9]+ capacitance [0-9]+ fanout [0-9]+$/ {
    known($1)
    limits[$1] = $4 " " $6 " " $8
    over[$1] = $4 + $6 + $8
    next
  }
  /^[a-z]+ (slow|fast) (setup_wns|hold_wns|setup_tns) -?[0-9]+\.[0-9]+$/ {
    known($1)
    corner[$1 " " $2 " " $3] = $4
    slack($1, $4)
    next
  }
  /^[a-z]+ (slow|fast) macro_hold ([0-9]+ none|[1-9][0-9]* -?[0-9]+\.[0-9]+ [^ ]+)$/ {
    known($1)
    macro_hold[$1 " " $2] = ($5 == "none") ? "none" : $5 " ns at " $6 " (" $4 " pins)"
    next
  }
  /^[a-z]+ unit [^ ]+ setup -?[0-9]+\.[0-9]+ hold -?[0-9]+\.[0-9]+$/ {
    known($1)
    if (!(($3) in unit_seen)) order[++count] = $3
    unit_seen[$3] = 1
    setup[$1 " " $3] = $5
    hold[$1 " " $3] = $7
    units[$1]++
    slack($1, $5)
    slack($1, $7)
    next
  }
  /^[a-z]+ unit [^ ]+ unconstrained$/ {
    known($1)
    if (!(($3) in unit_seen)) order[++count] = $3
    unit_seen[$3] = 1
    setup[$1 " " $3] = "-"
    hold[$1 " " $3] = "-"
    units[$1]++
    next
  }
  /^[a-z]+ path [^ ]+ -?[0-9]+\.[0-9]+ [0-9]+ [0-9]+ [^ ]+ [^ ]+$/ {
    known($1)
    slack($1, $4)
    next
  }
  { fail("unparsed line " FNR " of sta_summary.txt: " $0) }
  END {
    if (failed) exit 1
    if (resets == 0) fail("no reset source in sta_summary.txt")
    if (method == "") fail("no buffering method in sta_summary.txt")
    if (buffer_time == "") fail("no buffering time in sta_summary.txt")
    split("synth buffered", states, " ")
    split("slow setup_wns,slow hold_wns,slow setup_tns,fast setup_wns,fast hold_wns,fast setup_tns", keys, ",")
    for (s = 1; s <= 2; s++) {
      state = states[s]
      if (!(state in cells)) fail("no " state " cell count in sta_summary.txt")
      if (!(state in limits)) fail("no " state " limit violations in sta_summary.txt")
      if (units[state] == 0) fail("no " state " unit in sta_summary.txt")
      for (i = 1; i <= 6; i++) if (!((state " " keys[i]) in corner)) fail("no " state " " keys[i] " in sta_summary.txt")
      for (i = 1; i <= 2; i++) if (!((state " " (i == 1 ? "slow" : "fast")) in macro_hold)) fail("no " state " macro_hold in sta_summary.txt")
      for (i = 1; i <= count; i++) if (!((state " " order[i]) in setup)) fail("no " state " figure for " order[i] " in sta_summary.txt")
    }

    printf "\nbuffered by %s in %d s\n", method, buffer_time
    printf "\n%-9s %9s %9s %10s %24s\n", "netlist", "cells", "buffers", "area_um2", "over slew/cap/fanout"
    for (s = 1; s <= 2; s++) {
      state = states[s]
      printf "%-9s %9d %9d %10d %24s\n", state, cells[state], buffers[state], area[state], limits[state]
    }

    printf "\n%-6s %21s %21s %21s\n", "", "setup_wns", "hold_wns", "setup_tns"
    printf "%-6s %10s %10s %10s %10s %10s %10s\n", "corner", "synth", "buffered", "synth", "buffered", "synth", "buffered"
    split("slow fast", corners, " ")
    for (c = 1; c <= 2; c++) {
      line = sprintf("%-6s", corners[c])
      for (i = 1; i <= 3; i++) {
        key = corners[c] " " (i == 1 ? "setup_wns" : i == 2 ? "hold_wns" : "setup_tns")
        line = line sprintf(" %10s %10s", corner["synth " key], corner["buffered " key])
      }
      print line
    }

    # Hold at the SRAM inputs is left to the hold repair after clock-tree
    # synthesis and checked by make pnr, so it is listed and does not fail
    printf "\nhold at SRAM inputs, left to hold repair after clock-tree synthesis:\n"
    for (s = 1; s <= 2; s++)
      for (c = 1; c <= 2; c++)
        printf "  %-9s %-5s %s\n", states[s], corners[c], macro_hold[states[s] " " corners[c]]

    printf "\n%-24s %21s %21s\n", "", "setup_slow", "hold_fast"
    printf "%-24s %10s %10s %10s %10s\n", "unit instance", "synth", "buffered", "synth", "buffered"
    for (i = 1; i <= count; i++) {
      unit = order[i]
      printf "%-24s %10s %10s %10s %10s\n", unit, setup["synth " unit], setup["buffered " unit], \
        hold["synth " unit], hold["buffered " unit]
    }

    if (over["buffered"]) fail(over["buffered"] " pins over a library limit after buffering, see sta_buffered_limits.txt")
    if (negative) fail(negative " negative slack figures after buffering, see sta_summary.txt")
  }
' "$sta"
