#!/usr/bin/env bash
# ============================================================================
# synth_report.sh : check the synthesis and timing reports, print a summary
# ============================================================================
# usage: synth_report.sh REPORTS_DIR
set -euo pipefail
reports=$1
stat=$reports/synth_stat.txt
sta=$reports/sta_summary.txt

for report in "$stat" "$sta"; do
  [ -s "$report" ] || { echo "FAIL: missing report $report"; exit 1; }
done

# Cells and area
# Every line of the statistics must have a known form. A unit is a module
# below the top, named without the instance path that slang appends.
awk '
  function fail(text) { print "FAIL: " text; failed = 1; exit 1 }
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
  /^ +[0-9]+ +[0-9.E+]+ +cells$/ {
    if (section == "module") cells[unit] += $1
    if (section == "total") total = $1
    next
  }
  /^ +[0-9-]+ +- +[^ ]/ { next }
  /^ +[0-9]+ +[0-9.E+]+ +[^ ]+$/ {
    if ($3 ~ /^RM_IHPSG13/) { macros[section] += $1; macro_area[section] += $2 }
    next
  }
  /^ +Chip area for module / { area[unit] += $NF; next }
  /^ +Chip area for top module / { top_area = $NF; next }
  /^ +of which used for sequential elements: / { next }
  { fail("unparsed line " FNR " of synth_stat.txt: " $0) }
  END {
    if (failed) exit 1
    if (units == 1 && total == "") {
      total = cells[order[1]]
      top_area = area[order[1]]
      macros["total"] = macros["module"]
      macro_area["total"] = macro_area["module"]
    }
    if (total == "" || top_area == "") fail("no design total in synth_stat.txt")
    printf "cells %d, area %.0f um2, macros %d of %.0f um2\n\n", total, top_area, \
      macros["total"], macro_area["total"]
    printf "%-14s %9s %9s %12s\n", "unit", "instances", "cells", "area_um2"
    for (i = 1; i <= units; i++) {
      unit = order[i]
      printf "%-14s %9d %9d %12.0f\n", unit, instances[unit], cells[unit], area[unit]
    }
  }
' "$stat"

# Slack
# The corner figures and every unit and path line must parse, and a negative
# slack fails the check.
awk '
  function fail(text) { print "FAIL: " text; failed = 1; exit 1 }
  function slack(value) { if (value + 0 < 0) negative++ }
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
  /^path [^ ]+ -?[0-9]+\.[0-9]+ [0-9]+ [^ ]+ [^ ]+$/ { slack($3); next }
  { fail("unparsed line " FNR " of sta_summary.txt: " $0) }
  END {
    if (failed) exit 1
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
