#!/bin/bash
# Runs bench cases a few at a time and prints one line per case and the closing count.
# Usage: run_cases.sh LABEL DIR BINARY "EXTRA" BUILD:NAME:SEED...
# Each case runs DIR/BUILD/BINARY with its test, seed and the extra arguments, in which {build},
# {name}, {seed} and {log} are replaced. A case passes when it exits 0 and its log has a PASS line.
set -u
label=$1
dir=$2
binary=$3
extra=$4
shift 4
jobs=${CASE_JOBS:-$(nproc)}

run_case() {
  local entry=$1
  local build=${entry%%:*}
  local rest=${entry#*:}
  local name=${rest%%:*}
  local seed=${rest##*:}
  local log=$dir/$build/$name-$seed.log
  local arguments=${extra//\{build\}/$build}
  arguments=${arguments//\{name\}/$name}
  arguments=${arguments//\{seed\}/$seed}
  arguments=${arguments//\{log\}/$log}
  rm -f "$log.result"
  # shellcheck disable=SC2086
  if "$dir/$build/$binary" +test="$name" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    $arguments >"$log" 2>&1 && grep -q '^PASS' "$log"; then
    echo pass >"$log.result"
  else
    echo FAIL >"$log.result"
  fi
}
export -f run_case
export dir binary extra

printf '%s\n' "$@" | xargs -P "$jobs" -I {} bash -c 'run_case "$1"' _ {}

pass=0
fail=0
for entry in "$@"; do
  build=${entry%%:*}
  rest=${entry#*:}
  name=${rest%%:*}
  seed=${rest##*:}
  log=$dir/$build/$name-$seed.log
  if [ "$(cat "$log.result" 2>/dev/null)" = pass ]; then
    pass=$((pass + 1))
    echo "$label $build $name seed $seed: pass"
  else
    fail=$((fail + 1))
    echo "$label $build $name seed $seed: FAIL (see $log)"
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
