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
# The reset sources, corner figures and every unit and path line must parse,
# and a negative slack fails the check.
awk '
  function fail(text) { print "FAIL: " text; failed = 1; exit 1 }
  function slack(value) { if (value + 0 < 0) negative++ }
  /^reset_sources( [^ ]+)*$/ {
    for (i = 2; i <= NF; i++)
      if ($i != "rst_n" && $i !~ /u_rst_sync\//) fail("reset from " $i ", not from rst_n or its synchronizer")
    resets = NF - 1
    next
  }
  /^(slow|fast) (setup_wns|hold_wns|setup_tns) -?[0-9]+\.[0-9]+$/ {
    corner[$1 " " $2] = $3
    slack($3)
    next
  }
  /^unit [^ ]+ setup -?[0-9]+\.[0-9]+ hold -?[0-9]+\.[0-9]+$/ {
    units[++count] = sprintf("%-24s %10s %10s", $2, $4, $6)
    slack($4)
    slack($6)
    next
  }
  /^unit [^ ]+ unconstrained$/ { units[++count] = sprintf("%-24s %21s", $2, "unconstrained"); next }
  /^path [^ ]+ -?[0-9]+\.[0-9]+ [0-9]+ [0-9]+ [^ ]+ [^ ]+$/ { slack($3); next }
  { fail("unparsed line " FNR " of sta_summary.txt: " $0) }
  END {
    if (failed) exit 1
    if (resets == 0) fail("no reset source in sta_summary.txt")
    split("slow setup_wns,slow hold_wns,slow setup_tns,fast setup_wns,fast hold_wns,fast setup_tns", keys, ",")
    for (i = 1; i <= 6; i++) if (!(keys[i] in corner)) fail("no " keys[i] " in sta_summary.txt")
    printf "\n%-6s %10s %10s %10s\n", "corner", "setup_wns", "hold_wns", "setup_tns"
    printf "%-6s %10s %10s %10s\n", "slow", corner["slow setup_wns"], corner["slow hold_wns"], corner["slow setup_tns"]
    printf "%-6s %10s %10s %10s\n", "fast", corner["fast setup_wns"], corner["fast hold_wns"], corner["fast setup_tns"]
    printf "\n%-24s %10s %10s\n", "unit instance", "setup_slow", "hold_fast"
    for (i = 1; i <= count; i++) print units[i]
    if (negative) fail(negative " negative slack figures, see sta_summary.txt")
  }
' "$sta"
