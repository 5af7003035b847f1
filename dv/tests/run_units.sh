#!/usr/bin/env bash
# Runs the unit testbenches in parallel and prints one summary line.
set -u
build=${BUILD:-build}
known=dv/tests/known_issues.txt
units=("$@")
mkdir -p "$build"

for unit in "${units[@]}"; do
  ( make --no-print-directory "unit-${unit}" BUILD="$build" > "$build/unit_${unit}.out" 2>&1
    echo $? > "$build/unit_${unit}.rc" ) &
done
wait

passed=0
failed=0
known_failed=0
for unit in "${units[@]}"; do
  rc=$(cat "$build/unit_${unit}.rc" 2>/dev/null || echo 1)
  if [ "$rc" = "0" ]; then
    echo "PASS unit-${unit}"
    passed=$((passed + 1))
  elif grep -q "^unit-${unit}[[:space:]]" "$known" 2>/dev/null; then
    echo "KNOWN FAIL unit-${unit}: $(grep "^unit-${unit}[[:space:]]" "$known" | cut -f2- -d' ')"
    tail -5 "$build/unit_${unit}.out" | sed 's/^/  /'
    known_failed=$((known_failed + 1))
  else
    echo "FAIL unit-${unit}"
    tail -20 "$build/unit_${unit}.out" | sed 's/^/  /'
    failed=$((failed + 1))
  fi
done

echo "units: ${passed} passed, ${failed} failed, ${known_failed} known failures"
[ "$failed" = "0" ]
