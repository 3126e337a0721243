#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run unit and top-level tests, print the tally
# ============================================================================
set -u
build=$1 seed=$2 units=$3 tops=$4
logs=$build/logs
data=$build/coverage/data
mkdir -p "$logs" "$data"
rm -f "$logs"/*.log "$data"/*.dat
known=$(sed -n 's/^.*``known-fail:\([a-z0-9_:]*\)``.*$/\1/p' doc/known_issues.rst 2>/dev/null)

# Each test is one simulator run; a run passes only on exit 0 with TEST PASSED.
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

run_one() {
  local name run_seed cmd verdict=FAIL
  IFS='|' read -r name run_seed cmd <<< "$1"
  timeout 1200 $cmd +verilator+rand+reset+2 +verilator+seed+$run_seed \
    +verilator+coverage+file+$data/$name.dat > "$logs/$name.log" 2>&1 \
    && grep -q '^TEST PASSED' "$logs/$name.log" && verdict=PASS
  echo "$verdict $name $SECONDS"
}
export -f run_one
export logs data
start=$SECONDS
printf '%s\n' "${jobs[@]}" | xargs -P "${TEST_JOBS:-$(nproc)}" -I{} bash -c 'run_one "$@"' _ {} > "$logs/summary.txt"
wall=$((SECONDS - start))

passed=0 failed=0 expected=0
# A listed NAME covers every seed of the test, a listed NAME:N that seed only
while read -r verdict name seconds; do
  if grep -qx -e "$name" -e "${name%%:*}" <<< "$known"; then
    if [ "$verdict" = FAIL ]; then
      expected=$((expected + 1)); echo "known failure: $name ($seconds s)"
    else
      failed=$((failed + 1)); echo "FAIL $name (listed as a known failure but passed: update the list)"
    fi
  elif [ "$verdict" = PASS ]; then
    passed=$((passed + 1)); echo "PASS $name ($seconds s)"
  else
    failed=$((failed + 1)); echo "FAIL $name ($seconds s, log: $logs/$name.log)"; tail -5 "$logs/$name.log"
  fi
done < <(sort -k2 "$logs/summary.txt")

[ $((passed + failed + expected)) -gt 0 ] || { echo "no test ran"; exit 1; }
echo "known failures: $expected"
echo "tests: $passed passed, $failed failed in $wall s"
[ "$failed" -eq 0 ]
