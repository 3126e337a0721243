#!/usr/bin/env bash
# ============================================================================
# mutant_run.sh : apply each table fault to a copy and run its test
# ============================================================================
# usage: mutant_run.sh [-t TABLE] [-r ID,...] BUILD UNIT... (rows whose file
# belongs to a listed unit, and with -r only the rows named). A row may name
# several tests, separated by commas, each as NAME or NAME:SEED, and each runs
# against the one build of its fault.
# MUTANT_JOBS rows run at a time, half the cores unless set
set -uo pipefail
table=dv/mutants/mutants.tsv
rows=""
while [ "${1:-}" = "-t" ] || [ "${1:-}" = "-r" ]; do
  [ "$1" = "-t" ] && table=$2 || rows=$2
  shift 2
done
build=$1
shift
units=" $* "
waivers=dv/mutants/waivers.tsv
out=$build/$(basename "$table" .tsv)
mkdir -p "$out"

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv scripts doc Makefile "$dir"/
  python3 - "$dir/$file" "$line" "$old" "$new" << 'PY' || { echo "$id gone"; return; }
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
# A line that moved is found by its text; text found twice or not at all is gone
if line > len(lines) or lines[line - 1].strip() != old:
    hits = [k + 1 for k, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        sys.exit(1)
    line = hits[0]
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  local target
  if [[ $tests == unit_* ]]; then
    target=build/unit/${tests#unit_}/Vtb
  else
    target=build/top/Vtb
  fi
  # The copies build outside the calling make's job slots, so that the
  # tests of the same make are not held back behind them
  if ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$dir" BUILD=build JOBS=2 "$target" \
      > "$dir/build.log" 2>&1; then
    echo "$id build-error"
    return
  fi
  local test name seed args log rc
  for test in ${tests//,/ }; do
    name=${test%%:*}
    seed=1
    [[ $test == *:* ]] && seed=${test#*:}
    if [[ $name == unit_* ]]; then
      args="+seed=$seed"
    else
      args="+test=$name +seed=$seed"
    fi
    args+=" +verilator+rand+reset+2 +verilator+seed+$seed"
    log=$dir/run_${name}_$seed.log
    timeout 1200 "$dir/$target" $args > "$log" 2>&1
    rc=$?
    if [ $rc -eq 124 ]; then
      echo "$id timeout $test"
    elif [ $rc -gt 128 ]; then
      echo "$id crashed on signal $((rc - 128)) in $test"
    elif [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$log"; then
      echo "$id killed by $test, $(kill_cause "$log")"
    else
      echo "$id survived $test"
    fi
  done
  rm -rf "$dir/build"
}

# The first report of the run names what caught the fault
kill_cause() {
  local first
  first=$(grep -m1 -E '%(Error|Fatal)|^ERROR|^tb_[a-z]+: cycle' "$1")
  if [[ $first == *"'assert' failed"* ]]; then
    echo "assertion $(sed -E 's/.*Assertion failed in ([^:]*):.*/\1/' <<< "$first")"
  elif grep -qi watchdog <<< "$first"; then
    echo "cycle watchdog"
  elif [ -n "$first" ]; then
    echo "check: $(cut -c1-100 <<< "$first")"
  else
    echo "no TEST PASSED"
  fi
}
export -f run_row kill_cause
export out

tail -n +2 "$table" | while IFS=$'\t' read -r id file line class old new test; do
  [ -z "$rows" ] || [[ ",$rows," == *",$id,"* ]] || continue
  unit=$(basename "$file" .sv | sed -E 's/^grm_([a-z0-9]+).*/\1/')
  [[ $units == *" $unit "* ]] && printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}" bash -c 'run_row "$@"' _ | sort > "$out/results.txt"

cat "$out/results.txt"
bad=0
while read -r id verdict _; do
  case $verdict in
    killed) ;;
    survived) grep -q "^$id	" "$waivers" 2>/dev/null || bad=$((bad + 1)) ;;
    *) bad=$((bad + 1)) ;;
  esac
done < "$out/results.txt"
total=$(wc -l < "$out/results.txt")
[ "$total" -gt 0 ] || { echo "no mutant ran"; exit 1; }
echo "mutants: $((total - bad)) of $total killed or waived in $SECONDS s"
[ "$bad" -eq 0 ]
