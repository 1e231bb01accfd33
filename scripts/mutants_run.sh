#!/bin/bash
# Runs every mutant of the table against a copy of the sources; each one must be killed by its test
# or proved equivalent.
set -uo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
build=${BUILD:-$PWD/build}/mutants
units=${MUTANT_UNITS:-ingress fabric array tap root node fail common ra repair scan}
jobs=${MUTANT_JOBS:-4}
top_jobs=${MUTANT_TOP_JOBS:-2}
only=("$@")
builds=(small large)
slang=${SLANG:-slang}
sby=${SBY:-sby}
eqy=${EQY:-eqy}
proof_limit=${MUTANT_PROOF_LIMIT:-600}
proof_jobs=${MUTANT_PROOF_JOBS:-2}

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

# A mutant that survives its test or does not build counts only when the waiver table names it
uncaught() {
  local work=$1 id=$2 outcome=$3
  if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
    echo "waived $id: $(grep "^$id"$'\t' "$waivers" | cut -f2) (${outcome%% *})" >"$work/result"
  else
    echo "$outcome" >"$work/result"
  fi
}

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

  # A mutant that the lint's elaboration or the synthesis read refuses does not build, and a build
  # error is no kill. The simulator alone would only warn on an elaboration $error.
  local build_name
  for build_name in "${builds[@]}"; do
    if ! (cd "$work/src" && $slang --quiet -f "rtl/tmb_$build_name.f" -f rtl/sva/sva.f --top tmb_top) \
      >>"$work/elab.log" 2>&1; then
      uncaught "$work" "$id" "broken $id: does not elaborate ($file:$line, $build_name build), see $work/elab.log"
      return
    fi
    if ! make -C "$work/src" --no-print-directory BUILD="$work/build" "elab-$build_name" \
      >>"$work/elab.log" 2>&1; then
      uncaught "$work" "$id" "broken $id: synthesis does not read it ($file:$line, $build_name build), see $work/elab.log"
      return
    fi
  done
  if [ "$test" = eqy ] || [ "$test" = equiv ]; then
    run_proof "$work" "$id" "$file" "$line"
    return
  fi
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
    uncaught "$work" "$id" "survived $id: $file:$line ($test)"
  else
    echo "killed $id: by $test$(grep -m 1 -E '^FAIL ' "$work/test.log" | sed 's/^FAIL / (/; s/$/)/')" \
      >"$work/result"
    rm -rf "$work/build"
  fi
}

# Runs the equivalence proofs of a row (dv/mutants/eqy/ID.sby, ID.eqy, ID_*.sby and ID_*.eqy) in a
# folder where gold is the original sources and gate the mutant copy. The mutant is proved
# equivalent only when every proof passes, and every task of each. A failed, undecided or timed-out
# proof leaves it a survivor.
run_proof() {
  local work=$1 id=$2 file=$3 line=$4
  local proofs=() proof name failed="" root=$PWD
  for proof in dv/mutants/eqy/"$id".sby dv/mutants/eqy/"$id".eqy dv/mutants/eqy/"$id"_*.sby \
    dv/mutants/eqy/"$id"_*.eqy; do
    [ -f "$proof" ] && proofs+=("$proof")
  done
  if [ ${#proofs[@]} -eq 0 ]; then
    echo "survived $id: no proof in dv/mutants/eqy ($file:$line)" >"$work/result"
    return
  fi
  rm -rf "$work/proof"
  mkdir -p "$work/proof"
  ln -s "$root" "$work/proof/gold"
  ln -s "$work/src" "$work/proof/gate"
  for proof in "${proofs[@]}"; do
    name=$(basename "$proof")
    cp "$proof" "$work/proof/$name"
    if [[ "$name" == *.sby ]]; then
      # One DONE line for each task, and each must say PASS
      if ! (cd "$work/proof" && TMPDIR=/tmp timeout "$proof_limit" $sby -f "$name") \
        >"$work/proof/${name%.*}.log" 2>&1 ||
        ! awk '/DONE \(/ { done++; if ($0 !~ /DONE \(PASS, rc=0\)/) bad++ }
          END { exit !(done > 0 && bad == 0) }' "$work/proof/${name%.*}.log"; then
        failed="$failed ${name%.*}"
      fi
    else
      if ! (cd "$work/proof" && TMPDIR=/tmp timeout "$proof_limit" $eqy -f -j "$proof_jobs" "$name") \
        >"$work/proof/${name%.*}.log" 2>&1 || [ ! -f "$work/proof/${name%.*}/PASS" ]; then
        failed="$failed ${name%.*}"
      fi
    fi
  done
  if [ -n "$failed" ]; then
    echo "survived $id: proof not passed:$failed ($file:$line), see $work/proof" >"$work/result"
  else
    echo "proved equivalent $id: ${proofs[*]}" >"$work/result"
  fi
}

# True when the log has a FAIL line other than a wall-clock time-out. One awk pass reads the whole
# file, because a grep that stops at its first match can kill the writer of a pipe, and under
# pipefail such a pipe is false.
real_failure() {
  awk '/^FAIL / && !/wall-clock limit/ { found = 1 } END { exit !found }' "$1"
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
    if real_failure "$work/test.log"; then
      pkill -TERM -P "$runner" 2>/dev/null
      kill -TERM "$runner" 2>/dev/null
      wait "$runner" 2>/dev/null
      return 1
    fi
    sleep 1
  done
  wait "$runner"
  local status=$?
  if real_failure "$work/test.log"; then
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
proved=0
waived=0
failed=0
for id in "${selected[@]}"; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "broken $id: no result")
  echo "$result"
  case "$result" in
    killed*) killed=$((killed + 1)) ;;
    "proved equivalent"*) proved=$((proved + 1)) ;;
    waived*) waived=$((waived + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
echo "mutants not run, their unit waits for its tests: $skipped"
# The failures again at the end, where a truncated log still shows them
for id in "${selected[@]}"; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "broken $id: no result")
  case "$result" in
    killed* | waived* | "proved equivalent"*) ;;
    *)
      echo "FAILED $result"
      for log in "$build/$id"/{elab,build,test}.log; do
        [ -f "$log" ] && tail -n 20 "$log" | sed "s|^|  $id $(basename "$log"): |"
      done
      ;;
  esac
done
# The whole table allows two waivers
waiver_rows=0
[ -f "$waivers" ] && waiver_rows=$(grep -c -v '^id'$'\t' "$waivers")
if [ "$waiver_rows" -gt 2 ]; then
  echo "FAILED the waiver table has $waiver_rows rows, at most 2 are allowed"
  failed=$((failed + 1))
fi
echo "mutants: ${#selected[@]} rows run, $killed killed, $proved proved equivalent, $waived waived, $failed failed"
echo "mutants: $((killed + proved + waived)) passed, $failed failed"
[ "$failed" -eq 0 ]
