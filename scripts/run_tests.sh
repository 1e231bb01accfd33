#!/bin/sh
# Runs each test target, sums the closing counts and fails if any target failed.
passed=0
failed=0
status=0
for target in "$@"; do
  log="$BUILD/logs/$target.log"
  mkdir -p "$BUILD/logs"
  echo "== $target"
  if $MAKE --no-print-directory "$target" >"$log" 2>&1; then
    result=ok
  else
    result=failed
    status=1
  fi
  line=$(grep -E '^[A-Za-z]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$target: no closing count ($result)"
    tail -n 20 "$log"
    failed=$((failed + 1))
    status=1
    continue
  fi
  echo "$target: $line ($result)"
  [ "$result" = ok ] || tail -n 40 "$log"
  p=$(echo "$line" | sed -E 's/.*[^0-9]?([0-9]+) passed, ([0-9]+) failed.*/\1/')
  f=$(echo "$line" | sed -E 's/.*[^0-9]?([0-9]+) passed, ([0-9]+) failed.*/\2/')
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
exit $status
