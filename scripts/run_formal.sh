#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : run sby tasks side by side, print result and depth
# ============================================================================
# Arguments: work folder, then FILE:TASK pairs. FORMAL_JOBS tasks run at a
# time. A task passes only when sby reports PASS; a failed, undecided or
# errored task fails the run.
set -u
work=$1
shift
mkdir -p "$work"
rm -f "$work"/*.result

run_task() {
  local work=$1 item=$2
  local file=${item%%:*} task=${item#*:}
  local name dir start rc seconds mode depth result scope
  name=$(basename "$file" .sby)_$task
  dir=$work/$name
  rm -rf "$dir"
  start=$(date +%s)
  (cd "$(dirname "$file")" && env -u MAKEFLAGS -u MFLAGS sby -f -d "$dir" "$(basename "$file")" "$task") \
    > "$work/$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))

  # Depth or induction length of the task, from its options
  mode=$(sed -n "s/^\(${task}: \)\?mode \([a-z]*\)\$/\2/p" "$file" | tail -1)
  depth=$(sed -n "s/^\(${task}: \)\?depth \([0-9]*\)\$/\2/p" "$file" | tail -1)
  result=$(awk '{print $1}' "$dir/status" 2> /dev/null)
  [ -n "$result" ] || result=ERROR
  [ "$rc" -eq 0 ] || [ "$result" != PASS ] || result=ERROR

  case $mode in
    prove) scope="induction, k=$depth" ;;
    cover) scope="cover, up to $depth steps" ;;
    *)     scope="bmc, depth $depth" ;;
  esac
  {
    printf '%-28s %-6s %-26s %5d s\n' "$name" "$result" "$scope" "$seconds"
    [ "$result" = PASS ] || grep -E 'Assert failed|Unreached cover|summary: .*(FAIL|failed|ERROR|UNKNOWN)|ERROR' "$work/$name.log" | head -8
  } > "$work/$name.result"
}
export -f run_task

printf '%s\n' "$@" | xargs -P "${FORMAL_JOBS:-4}" -I{} bash -c 'run_task "$@"' _ "$work" {}

# Every task must leave a result line, in the order given
failed=0 passed=0
for item in "$@"; do
  file=${item%%:*} task=${item#*:}
  name=$(basename "$file" .sby)_$task
  if [ -f "$work/$name.result" ]; then
    cat "$work/$name.result"
  else
    echo "$name: no result"
  fi
  if head -1 "$work/$name.result" 2> /dev/null | awk '{exit !($2 == "PASS")}'; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
