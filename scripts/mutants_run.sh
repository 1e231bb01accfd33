#!/bin/bash
set -uo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
top_build=${BUILD:-$PWD/build}
build=$top_build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
only=("$@")
builds=(small large)
slang=${SLANG:-slang}
sby=${SBY:-sby}
eqy=${EQY:-eqy}
proof_limit=${MUTANT_PROOF_LIMIT:-600}
proof_jobs=${MUTANT_PROOF_JOBS:-2}
case_limit=${MUTANT_CASE_LIMIT:-900}
framer_episodes=${MUTANT_FRAMER_EPISODES:-5000}

# COMPILER CACHE
# A copy builds its bench with coverage in its own build folder, at the same depth below its sources
# as the test stage's build, so ccache finds the test stage's objects for every file that a row's
# line leaves alone.
if [ -z "${OBJCACHE:-}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$top_build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
  export CCACHE_NOHASHDIR=1
fi

# TESTS
# A row's test is BENCH:BUILD:CASE:SEED, one case of a unit bench or one top-level test on one
# seed, or eqy for a row proved equivalent. The RA bench takes the number of fault maps as its case,
# and the slice bench runs all its shapes in one case.
binary() {
  local bench=$1 variant=$2
  case $bench in
    top) echo "top/$variant/Vtmb_harness_top" ;;
    framer) echo "framer/sim-$variant/Vtmb_framer_bench" ;;
    tap) [ "$variant" = fifo ] && echo tap/sim/fifo/Vtb_async_fifo || echo "tap/sim/$variant/Vtb_tap" ;;
    root) [ "$variant" = inject ] && echo root/sim/inject/Vtb_inject || echo "root/sim/$variant/Vtb_root" ;;
    router | scan | repair) echo "$bench/sim/$variant/Vtb_$bench" ;;
    slice) echo slice/sim/Vtb_slice ;;
    ra) echo ra/sim/Vtb_ra ;;
  esac
}

valid_test() {
  local bench variant name seed
  IFS=: read -r bench variant name seed <<<"$1"
  [[ "$1" =~ ^[a-z]+:[a-z]+:[a-z0-9_]+:[0-9]+$ ]] && [ -n "$(binary "$bench" "$variant")" ]
}

# Runs test $3 from sources $1 with binaries under $2 and prints pass, killed, hang or error. A kill
# is a FAIL or ERROR line of the bench or harness, or a failed assertion of a checker. The cycle
# watchdogs report through these lines, and a wall-clock limit is never a kill. A pass needs exit 0
# and a PASS line or a closing count with no failure.
# The binaries are coverage builds. Their data is written beside the test's log, because a file
# left among the test stage's data would be read by the coverage report.
run_case() {
  local source=$1 binaries=$2 test=$3 log=$4
  local bench variant name seed command status
  IFS=: read -r bench variant name seed <<<"$test"
  local program=$binaries/$(binary "$bench" "$variant")
  case $bench in
    top)
      mkdir -p "$log.d"
      printf '%s %s\n' "$name" "$seed" >"$log.d/suite.txt"
      command=("$program" --build "$variant" --suite "$log.d/suite.txt"
        --known dv/tests/cases/known_failing.txt --jobs 1 --timeout "$case_limit"
        --openocd-dir "$source/dv/openocd" --log-dir "$log.d")
      ;;
    framer) command=("$program" --seed "$seed" --episodes "$framer_episodes" "$name") ;;
    ra) command=("$program" "+maps=$name" +verilator+rand+reset+2 +verilator+seed+"$seed"
      "+verilator+coverage+file+$log.dat") ;;
    *) command=("$program" +test="$name" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
      "+verilator+coverage+file+$log.dat") ;;
  esac
  (cd "$source" && exec timeout -k 10 "$((case_limit + 60))" "${command[@]}") >"$log" 2>&1
  status=$?
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ] || grep -q -E '^FAIL .*wall-clock limit' "$log"; then
    echo hang
  elif grep -q -E '^(FAIL|ERROR)|%(Error|Fatal): .*\.sv:[0-9]+' "$log"; then
    echo killed
  elif [ "$status" -eq 0 ] && grep -q -E '^PASS|^[1-9][0-9]* passed, 0 failed$' "$log"; then
    echo pass
  else
    echo error
  fi
}

# First line of the check that failed in log $1
check_line() {
  grep -m 1 -E '^(FAIL|ERROR)|%(Error|Fatal): .*\.sv:[0-9]+' "$1" | cut -c 1-200
}

# Processor seconds of a shell's finished children, from bash's times written to file $1
processor_seconds() {
  awk 'NR == 2 {
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m")
      total += part[1] * 60 + part[2]
    }
    printf "%.0f\n", total
  }' "$1" 2>/dev/null
}

copy_sources() {
  rm -rf "$1"
  mkdir -p "$1"
  git ls-files -z | xargs -0 tar -cf - | tar -C "$1" -xf -
}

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
  copy_sources "$work/src"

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

  # A mutant that slang or the synthesis read refuses in either build does not build, and a build
  # error is no kill. The simulator alone would only warn on an elaboration $error. Both tools read
  # both builds, whichever build the row's test uses, so that a row is never counted killed on one
  # build while the other refuses it.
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
  times >"$work/elab.times"
  if [ "$test" = eqy ]; then
    run_proof "$work" "$id" "$file" "$line"
    return
  fi
  if ! valid_test "$test"; then
    echo "broken $id: test '$test' names no bench case (BENCH:BUILD:CASE:SEED)" >"$work/result"
    return
  fi
  local reference
  reference=$(cat "$build/unmutated/$test.outcome" 2>/dev/null || echo missing)
  if [ "$reference" != pass ]; then
    echo "broken $id: $test does not pass on the unmutated design ($reference)" >"$work/result"
    return
  fi

  local bench variant name seed
  IFS=: read -r bench variant name seed <<<"$test"
  local binaries=$work/src/build/coverage
  if ! make -C "$work/src" --no-print-directory COVERAGE=1 BUILD="$work/src/build" \
    "$binaries/$(binary "$bench" "$variant")" >"$work/build.log" 2>&1; then
    echo "broken $id: does not build ($file:$line), see $work/build.log" >"$work/result"
    return
  fi
  case $(run_case "$work/src" "$binaries" "$test" "$work/test.log") in
    killed)
      echo "killed $id: by $test ($(check_line "$work/test.log"))" >"$work/result"
      rm -rf "$work/src/build"
      ;;
    pass) uncaught "$work" "$id" "survived $id: $file:$line ($test)" ;;
    hang) echo "undecided $id: a wall-clock limit ended $test, which is no kill ($file:$line)" >"$work/result" ;;
    *) echo "undecided $id: $test ended without a failed check ($file:$line), see $work/test.log" >"$work/result" ;;
  esac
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

# ROWS
mkdir -p "$build"
selected=()
rows=()
while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  if [ ${#only[@]} -gt 0 ] && [[ " ${only[*]} " != *" $id "* ]]; then continue; fi
  selected+=("$id")
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
done <"$table"

# UNMUTATED RUNS
# Each named test runs once on the test stage's own coverage build of its bench, and make builds only
# what that stage left missing or out of date. A row whose test does not pass here is never counted
# killed.
reference=$build/unmutated
binaries=$top_build/coverage
rm -rf "$reference"
mkdir -p "$reference"
tests=()
targets=()
for row in "${rows[@]}"; do
  test=${row##*$'\t'}
  [ "$test" = eqy ] && continue
  valid_test "$test" || continue
  [[ " ${tests[*]} " == *" $test "* ]] && continue
  tests+=("$test")
  IFS=: read -r bench variant name seed <<<"$test"
  target=$binaries/$(binary "$bench" "$variant")
  [[ " ${targets[*]} " == *" $target "* ]] || targets+=("$target")
done
if [ ${#targets[@]} -gt 0 ]; then
  if ! make --no-print-directory -k -j "$jobs" COVERAGE=1 BUILD="$top_build" \
    "${targets[@]}" >"$reference/build.log" 2>&1; then
    echo "unmutated build failed, see $reference/build.log"
    tail -n 20 "$reference/build.log"
  fi
fi
for test in "${tests[@]}"; do
  while [ "$(jobs -r | wc -l)" -ge "$jobs" ]; do wait -n; done
  (
    IFS=: read -r bench variant name seed <<<"$test"
    if [ -x "$binaries/$(binary "$bench" "$variant")" ]; then
      run_case "$PWD" "$binaries" "$test" "$reference/$test.log" >"$reference/$test.outcome"
    else
      echo "not built" >"$reference/$test.outcome"
    fi
  ) &
done
wait
for test in "${tests[@]}"; do
  echo "unmutated $test: $(cat "$reference/$test.outcome")"
done
times >"$reference/times"
echo "unmutated builds and runs: $(processor_seconds "$reference/times") s processor"

# MUTANT RUNS
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new test <<<"$row"
  while [ "$(jobs -r | wc -l)" -ge "$jobs" ]; do wait -n; done
  (
    rm -rf "$build/$id"
    run_one "$id" "$file" "$line" "$old" "$new" "$test"
    times >"$build/$id/times"
  ) &
done
wait

# RESULTS
killed=0
proved=0
waived=0
failed=0
for id in "${selected[@]}"; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "broken $id: no result")
  echo "$result"
  seconds=$(processor_seconds "$build/$id/times")
  elaboration=$(processor_seconds "$build/$id/elab.times")
  echo "  $id: ${seconds:-?} s processor, ${elaboration:-?} s of it for the copy and elaboration"
  case "$result" in
    killed*) killed=$((killed + 1)) ;;
    "proved equivalent"*) proved=$((proved + 1)) ;;
    waived*) waived=$((waived + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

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
