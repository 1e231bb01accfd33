#!/bin/bash
# Runs named top-level tests on a harness that poppy built, one at a time, and fails unless every
# test passed and the design printed no error.
set -u
if [ $# -lt 4 ]; then
  echo "usage: tools/harness_run.sh HARNESS BUILD LOG TEST:SEED ..."
  exit 2
fi
harness=$1
build=$2
log=$3
shift 3

if [ ! -x "$harness" ]; then
  echo "harness_run: no harness at $harness"
  exit 1
fi

# The harness counts a failed assertion in the design as an error only past its error limit of
# 1,000, so the log is searched for the design's messages as well.
start=$SECONDS
"$harness" --build "$build" --jobs 1 --timeout "${HARNESS_TIMEOUT:-3600}" \
  --openocd-dir "$(pwd)/dv/openocd" --log-dir "$(dirname "$log")" "$@" >"$log" 2>&1
status=$?
seconds=$((SECONDS - start))

grep -E '^(PASS|FAIL|XPASS|XFAIL) ' "$log"
errors=$(grep -cE '%Error|%Fatal|Assertion failed|Verilog \$stop' "$log")
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
echo "$# tests, ${seconds} s wall, $errors design error lines, exit $status: ${line:-no closing count}"

if [ "$errors" -ne 0 ]; then
  grep -E '%Error|%Fatal|Assertion failed|Verilog \$stop' "$log" | head -n 20
  exit 1
fi
if [ "$line" != "$# passed, 0 failed" ] || [ $status -ne 0 ]; then
  tail -n 20 "$log"
  exit 1
fi
