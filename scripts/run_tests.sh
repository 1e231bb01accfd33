#!/bin/bash
# Runs the test targets a few at a time, sums their closing counts and fails if any target failed.
set -u
jobs=${TEST_JOBS:-3}
logs=${LOG_DIR:-$BUILD/logs}
mkdir -p "$logs"

# A target's builds are independent of each other, so make runs two at a time
run_target() {
  local target=$1
  local start=$SECONDS
  rm -f "$logs/$target.status"
  if $MAKE --no-print-directory -j 2 "$target" >"$logs/$target.log" 2>&1; then
    echo ok >"$logs/$target.status"
  else
    echo failed >"$logs/$target.status"
  fi
  echo "$((SECONDS - start))" >"$logs/$target.seconds"
  times >"$logs/$target.times"
  awk 'NR == 2 {
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m")
      total += part[1] * 60 + part[2]
    }
    printf "%.0f\n", total
  }' "$logs/$target.times" >"$logs/$target.cpu"
}
export -f run_target
export BUILD MAKE logs

printf '%s\n' "$@" | xargs -P "$jobs" -I {} bash -c 'run_target "$1"' _ {}

passed=0
failed=0
status=0
for target in "$@"; do
  log="$logs/$target.log"
  result=$(cat "$logs/$target.status" 2>/dev/null || echo failed)
  seconds=$(cat "$logs/$target.seconds" 2>/dev/null || echo "?")
  cpu=$(cat "$logs/$target.cpu" 2>/dev/null || echo "?")
  line=$(grep -E '^[A-Za-z-]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$target: no closing count ($result, ${seconds} s wall, ${cpu} s processor)"
    tail -n 20 "$log"
    failed=$((failed + 1))
    status=1
    continue
  fi
  echo "$target: $line ($result, ${seconds} s wall, ${cpu} s processor)"
  if [ "$result" != ok ]; then
    status=1
    grep -E '^(FAIL|ERROR)' "$log" | head -n 20
  fi
  counts=$(echo "$line" | grep -o -E '[0-9]+ passed, [0-9]+ failed')
  passed=$((passed + ${counts%% passed*}))
  rest=${counts#* passed, }
  failed=$((failed + ${rest%% failed*}))
done
echo "$passed passed, $failed failed"
exit $status
