#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run unit and top-level tests, print the tally
# ============================================================================
set -u
build=$1 seed=$2 units=$3 tops=$4
logs=$build/logs
data=$build/coverage/data
mkdir -p "$logs" "$data"
rm -f "$logs"/*.log "$logs"/*.why "$data"/*.dat

# Known failures, one NAME<tab>TEXT line per row of the known-issues list
known=$(awk '
  match($0, /``known-fail:[a-z0-9_:]+``/) {
    names[++rows] = substr($0, RSTART + 13, RLENGTH - 15)
  }
  match($0, /``fail-reason:[^`]+``/) {
    if (rows == 0 || rows in reasons) { bad = 1; exit }
    reasons[rows] = substr($0, RSTART + 14, RLENGTH - 16)
  }
  END {
    for (row = 1; row <= rows; row++) {
      if (!(row in reasons)) bad = 1
      print names[row] "\t" reasons[row]
    }
    exit bad
  }' doc/known_issues.rst) \
  || { echo "known-issues list: every known-fail row needs exactly one fail-reason"; exit 1; }

# Each test is one simulator run, stopped after TEST_TIMEOUT seconds (1200
# unless set); a run passes only on exit 0 with TEST PASSED.
# A top-level entry NAME:N runs on seed N, a bare NAME on the make seed.
# Every run starts from random flop and RAM contents drawn from its own seed,
# and writes its own coverage data file, which make coverage merges.
jobs=()
for t in $tops; do
  name=${t%%:*} run_seed=$seed
  [ "$name" != "$t" ] && run_seed=${t#*:}
  jobs+=("$t|$run_seed|$build/top/Vtb +test=$name +seed=$run_seed")
done
for u in $units; do
  jobs+=("unit_$u|$seed|$build/unit/$u/Vtb +seed=$seed")
done
for job in "${jobs[@]}"; do
  IFS='|' read -r name run_seed _ <<< "$job"
  [[ $run_seed =~ ^[1-9][0-9]*$ ]] || { echo "$name: seed '$run_seed' is not a whole number of 1 or more"; exit 1; }
done

# Lines that report a failure, and the lines that only end a failed run
ERROR_LINES="^ERROR|%Error|%Fatal|Assertion failed|'assert' failed|[Ww]atchdog"
STOP_LINES='%Error: [^ ]+: Verilog \$stop$|%Fatal: [^ ]*grm_(scoreboard|tb_top)\.sv:[0-9]+: .*: (stopping after )?[0-9]+ error\(s\)$'

# A listed failure is accepted only when the run ended in a check (exit 1)
# and every line that reports a failure contains the text of its row
check_known() {
  local log=$1 rc=$2 text=$3 errors other
  case $rc in
    1) ;;
    124) echo "timed out"; return 1 ;;
    0) echo "exit 0 without TEST PASSED"; return 1 ;;
    *) [ "$rc" -gt 128 ] && echo "crashed on signal $((rc - 128))" || echo "exit status $rc"
       return 1 ;;
  esac
  if grep -q '[Ww]atchdog' "$log"; then
    echo "hit the watchdog"; return 1
  fi
  errors=$(grep -E "$ERROR_LINES" "$log" | grep -vE "$STOP_LINES")
  if [ -z "$errors" ]; then
    echo "no error line"; return 1
  fi
  other=$(grep -vF -- "$text" <<< "$errors" | head -1)
  if [ -n "$other" ]; then
    echo "error without '$text': $other"; return 1
  fi
}

run_one() {
  local name run_seed cmd text verdict=FAIL rc
  IFS='|' read -r name run_seed cmd <<< "$1"
  timeout "${TEST_TIMEOUT:-1200}" $cmd +verilator+rand+reset+2 +verilator+seed+$run_seed \
    +verilator+coverage+file+$data/$name.dat > "$logs/$name.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$logs/$name.log"; then
    verdict=PASS
  elif text=$(awk -F '\t' -v name="$name" '$1 == name { print $2; found = 1 } END { exit !found }' <<< "$known"); then
    check_known "$logs/$name.log" $rc "$text" > "$logs/$name.why" && verdict=KNOWN
  fi
  echo "$verdict $name $SECONDS"
}
export -f run_one check_known
export logs data known ERROR_LINES STOP_LINES
start=$SECONDS
printf '%s\n' "${jobs[@]}" | xargs -P "${TEST_JOBS:-$(nproc)}" -I{} bash -c 'run_one "$@"' _ {} > "$logs/summary.txt"
wall=$((SECONDS - start))

# A listed NAME covers the run of that exact name, a listed NAME:N that seed
passed=0 failed=0 expected=0
while read -r verdict name seconds; do
  listed=$(cut -f1 <<< "$known" | grep -cx -- "$name")
  if [ "$verdict" = KNOWN ]; then
    expected=$((expected + 1)); echo "known failure: $name ($seconds s)"
  elif [ "$verdict" = PASS ] && [ "$listed" -gt 0 ]; then
    failed=$((failed + 1)); echo "FAIL $name (listed as a known failure but passed: update the list)"
  elif [ "$verdict" = PASS ]; then
    passed=$((passed + 1)); echo "PASS $name ($seconds s)"
  else
    failed=$((failed + 1)); echo "FAIL $name ($seconds s, log: $logs/$name.log)"
    [ "$listed" -gt 0 ] && echo "  listed as a known failure, not accepted: $(cat "$logs/$name.why")"
    tail -5 "$logs/$name.log"
  fi
done < <(sort -k2 "$logs/summary.txt")

[ $((passed + failed + expected)) -gt 0 ] || { echo "no test ran"; exit 1; }
echo "known failures: $expected"
echo "tests: $passed passed, $failed failed in $wall s"
[ "$failed" -eq 0 ]
