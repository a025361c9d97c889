#!/usr/bin/env bash
# ============================================================================
# ci.sh : run every CI check and count the results
# ============================================================================
set -u
cd "$(dirname "$0")/.."
mkdir -p build
passed=0
failed=0

# Checks that pass or fail as a whole
whole_check() {
  if make --no-print-directory "$1" > "build/$1.log" 2>&1; then
    echo "check $1: PASS"
    passed=$((passed + 1))
  else
    echo "check $1: FAIL (see build/$1.log)"
    tail -n 30 "build/$1.log"
    failed=$((failed + 1))
  fi
}

# Checks that count their own cases
counted_check() {
  local status line
  make --no-print-directory "$1" 2>&1 | tee "build/$1.log"
  status=${PIPESTATUS[0]}
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "build/$1.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "check $1: FAIL (no summary line, exit $status)"
    failed=$((failed + 1))
    return
  fi
  passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$line" | cut -d' ' -f3)))
  if [ "$status" -ne 0 ] && [ "$(echo "$line" | cut -d' ' -f3)" -eq 0 ]; then
    echo "check $1: FAIL (exit $status)"
    failed=$((failed + 1))
  fi
}

for target in lint elab formal; do
  whole_check "$target"
done

# Reference model self-tests
for script in dv/model/tests/test_*.py; do
  name=$(basename "$script" .py)
  if python3 "$script" > "build/model_$name.log" 2>&1; then
    echo "check model $name: PASS"
    passed=$((passed + 1))
  else
    echo "check model $name: FAIL (see build/model_$name.log)"
    tail -n 30 "build/model_$name.log"
    failed=$((failed + 1))
  fi
done

# Coverage merges the data that the test run wrote
counted_check test
whole_check coverage
grep -E '^(rtl|coverage:)' build/coverage.log
counted_check mutants

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
