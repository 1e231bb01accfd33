#!/bin/bash
# Runs every mutant of the table against a copy of the sources; each one must be killed by its test.
set -uo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
build=${BUILD:-$PWD/build}/mutants
units=${MUTANT_UNITS:-ingress fabric array tap root node fail common}
jobs=${MUTANT_JOBS:-4}
only=("$@")

# Shorter runs of the unit benches; a mutant needs one failing check, not the full target figures
declare -A quick=(
  [framer]="FRAMER_EPISODES_large=3000 FRAMER_EPISODES_small=3000"
  [router]=""
  [slice]=""
  [tap]=""
  [root]=""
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
  if make -C "$work/src" --no-print-directory BUILD="$work/build" ${quick[$test]} "test-$test" \
    >"$work/test.log" 2>&1; then
    if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
      echo "waived $id: $(grep "^$id"$'\t' "$waivers" | cut -f2)" >"$work/result"
    else
      echo "survived $id: $file:$line ($test)" >"$work/result"
    fi
  else
    echo "killed $id: by $test" >"$work/result"
    rm -rf "$work/build"
  fi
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
