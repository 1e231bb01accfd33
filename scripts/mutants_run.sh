#!/bin/bash
# Runs every mutant of the table against a copy of the sources; each one must be killed by its test.
set -uo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
build=${BUILD:-$PWD/build}/mutants
units=${MUTANT_UNITS:-ingress fabric array tap root node fail common}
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

killed=0
survived=0
broken=0
skipped=0
mkdir -p "$build"

while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  if [ ${#only[@]} -gt 0 ] && [[ " ${only[*]} " != *" $id "* ]]; then continue; fi
  if [[ " $units " != *" $unit "* ]]; then
    skipped=$((skipped + 1))
    continue
  fi

  work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work/src"
  git ls-files -z | xargs -0 tar -cf - | tar -C "$work/src" -xf -

  # A line that moved keeps its row when its text is still found exactly once
  if [ "$(sed -n "${line}p" "$work/src/$file")" != "$old" ]; then
    matches=$(grep -n -x -F -- "$old" "$work/src/$file" | cut -d: -f1)
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "$id: line $file:$line is gone"
      broken=$((broken + 1))
      continue
    fi
    line=$matches
  fi
  awk -v number="$line" -v text="$new" 'NR == number { print text; next } { print }' "$file" >"$work/src/$file"

  if ! make -C "$work/src" --no-print-directory BUILD="$work/build" ${quick[$test]} "build-$test" >"$work/build.log" 2>&1; then
    echo "$id: does not build ($file:$line), see $work/build.log"
    broken=$((broken + 1))
    continue
  fi
  if make -C "$work/src" --no-print-directory BUILD="$work/build" ${quick[$test]} "test-$test" >"$work/test.log" 2>&1; then
    if [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
      echo "$id: survived, waived: $(grep "^$id"$'\t' "$waivers" | cut -f2)"
      killed=$((killed + 1))
    else
      echo "$id: SURVIVED $file:$line ($test)"
      survived=$((survived + 1))
    fi
  else
    echo "$id: killed by $test"
    killed=$((killed + 1))
    rm -rf "$work/build"
  fi
done <"$table"

echo "mutants waiting for their unit's tests: $skipped"
echo "mutants: $((killed)) passed, $((survived + broken)) failed"
[ $((survived + broken)) -eq 0 ]
