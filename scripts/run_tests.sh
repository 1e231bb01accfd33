#!/bin/bash
# Runs the test targets a few at a time, sums their closing counts and fails if any target failed.
set -u
jobs=${TEST_JOBS:-3}
mkdir -p "$BUILD/logs"

run_target() {
  local target=$1
  local start=$SECONDS
  rm -f "$BUILD/logs/$target.status"
  if $MAKE --no-print-directory "$target" >"$BUILD/logs/$target.log" 2>&1; then
    echo ok >"$BUILD/logs/$target.status"
  else
    echo failed >"$BUILD/logs/$target.status"
  fi
  echo "$((SECONDS - start))" >"$BUILD/logs/$target.seconds"
}
export -f run_target
export BUILD MAKE

printf '%s\n' "$@" | xargs -P "$jobs" -I {} bash -c 'run_target "$1"' _ {}

passed=0
failed=0
status=0
for target in "$@"; do
  log="$BUILD/logs/$target.log"
  result=$(cat "$BUILD/logs/$target.status" 2>/dev/null || echo failed)
  seconds=$(cat "$BUILD/logs/$target.seconds" 2>/dev/null || echo "?")
  line=$(grep -E '^[A-Za-z-]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$target: no closing count ($result, ${seconds} s)"
    tail -n 20 "$log"
    failed=$((failed + 1))
    status=1
    continue
  fi
  echo "$target: $line ($result, ${seconds} s)"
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
