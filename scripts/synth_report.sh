#!/usr/bin/env bash
# ============================================================================
# synth_report.sh : check synthesis and timing reports, print the summary
# ============================================================================
# usage: synth_report.sh WORK
set -euo pipefail
work=$1
stat=$(ls "$work"/reports/ihp-sg13g2/grm_top/base/synth_stat.txt 2> /dev/null) || { echo "missing synth_stat.txt"; exit 1; }
cells=$(awk '/Number of cells/ {n = $NF} END {print n}' "$stat")
area=$(awk '/Chip area/ {a = $NF} END {print a}' "$stat")
macros=$(grep -cE '^\s+[0-9]+\s+.*RM_IHPSG13' "$stat" || true)
[ -n "$cells" ] && [ -n "$area" ] || { echo "unparsed synth_stat.txt"; exit 1; }
echo "cells $cells, chip area $area um2, macro lines $macros"
fail=0
for corner in slow fast; do
  report=$work/sta_$corner.txt
  [ -f "$report" ] || { echo "missing $report"; exit 1; }
  setup=$(awk '$1 == "setup_wns" {print $2}' "$report")
  hold=$(awk '$1 == "hold_wns" {print $2}' "$report")
  [[ $setup =~ ^-?[0-9.]+$ && $hold =~ ^-?[0-9.]+$ ]] || { echo "unparsed $report"; exit 1; }
  echo "$corner: worst setup slack $setup ns, worst hold slack $hold ns"
  awk -v s="$setup" -v h="$hold" 'BEGIN {exit !(s < 0 || h < 0)}' && fail=1
done
exit $fail
