#!/bin/bash
# Runs every mutant of the table against a copy of the sources; each one must be killed by its test.
set -uo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
build=${BUILD:-$PWD/build}/mutants
units=${MUTANT_UNITS:-ingress fabric array tap root node fail common ra repair scan}
jobs=${MUTANT_JOBS:-4}
top_jobs=${MUTANT_TOP_JOBS:-2}
only=("$@")

# Shorter runs of the unit benches; a mutant needs one failing check, not the full target figures
declare -A quick=(
  [framer]="FRAMER_EPISODES_large=3000 FRAMER_EPISODES_small=3000"
  [router]=""
  [slice]=""
  [tap]=""
  [root]=""
  [ra]="RA_ARGS=+maps=2000"
  [repair]=""
  [scan]=""
  [top-small]=""
)

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work/src"
  git ls-files -z | xargs -0 tar -cf - | tar -C "$work/src" -xf -

  # A line that moved keeps its row: the nearest line with the same text is taken
  if [ "$(sed -n "${line}p" "$work/src/$file")" != "$old" ]; then
    local nearest
    nearest=$(grep -n -x -F -- "$old" "$work/src/$file" | cut -d: -f1 |
      awk -v want="$line" '{ d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) { best = d; at = $1 } }
        END { print at }')
    if [ -z "$nearest" ]; then
      echo "gone $id: line $file:$line is gone" >"$work/result"
      return
    fi
    line=$nearest
  fi
  awk -v number="$line" -v text="$new" 'NR == number { print text; next } { print }' "$file" >"$work/src/$file"

  # A build error is no kill
  if ! make -C "$work/src" --no-print-directory BUILD="$work/build" ${quick[$test]} "build-$test" \
    >"$work/build.log" 2>&1; then
    echo "broken $id: does not build ($file:$line), see $work/build.log" >"$work/result"
    return
  fi
  run_test "$work" "$test"
  local outcome=$?
  if [ "$outcome" -eq 2 ]; then
    echo "undecided $id: a wall-clock limit ended a test, which is no kill ($file:$line)" >"$work/result"
  elif [ "$outcome" -eq 0 ]; then
    if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
      echo "waived $id: $(grep "^$id"$'\t' "$waivers" | cut -f2)" >"$work/result"
    else
      echo "survived $id: $file:$line ($test)" >"$work/result"
    fi
  else
    echo "killed $id: by $test$(grep -m 1 -E '^FAIL ' "$work/test.log" | sed 's/^FAIL / (/; s/$/)/')" \
      >"$work/result"
    rm -rf "$work/build"
  fi
}

# Runs one test target of a mutant copy. The top-level suite stops at the first failing test, since
# one failure is a kill, and its known failures never count as one.
run_test() {
  local work=$1 test=$2
  if [ "$test" != top-small ]; then
    make -C "$work/src" --no-print-directory BUILD="$work/build" ${quick[$test]} "test-$test" \
      >"$work/test.log" 2>&1 || return 1
    return 0
  fi
  mkdir -p "$work/build/top-logs"
  (cd "$work/src" && exec "$work/build/top/small/Vtmb_harness_top" --build small \
    --suite dv/tests/cases/top_ci.txt --known dv/tests/cases/known_failing.txt --jobs "$top_jobs" \
    --timeout 900 --openocd-dir "$work/src/dv/openocd" --log-dir "$work/build/top-logs") \
    >"$work/test.log" 2>&1 &
  local runner=$!
  # A wall-clock time-out is no kill; the cycle watchdog's failure is one
  while kill -0 "$runner" 2>/dev/null; do
    if grep -E '^FAIL ' "$work/test.log" | grep -q -v 'wall-clock limit'; then
      pkill -TERM -P "$runner" 2>/dev/null
      kill -TERM "$runner" 2>/dev/null
      wait "$runner" 2>/dev/null
      return 1
    fi
    sleep 1
  done
  wait "$runner"
  local status=$?
  if grep -E '^FAIL ' "$work/test.log" | grep -q -v 'wall-clock limit'; then
    return 1
  elif grep -q -E '^FAIL ' "$work/test.log"; then
    return 2
  fi
  return $status
}

mkdir -p "$build"
selected=()
skipped=0
while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  if [ ${#only[@]} -gt 0 ] && [[ " ${only[*]} " != *" $id "* ]]; then continue; fi
  if [[ " $units " != *" $unit "* ]]; then
    skipped=$((skipped + 1))
    continue
  fi
  selected+=("$id")
  while [ "$(jobs -r | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
done <"$table"
wait

killed=0
failed=0
for id in "${selected[@]}"; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "broken $id: no result")
  echo "$result"
  case "$result" in
    killed* | waived*) killed=$((killed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
echo "mutants not run, their unit waits for its tests: $skipped"
echo "mutants: $killed passed, $failed failed"
[ "$failed" -eq 0 ]
