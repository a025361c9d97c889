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
for target in lint elab formal; do
  if make --no-print-directory "$target" > "build/$target.log" 2>&1; then
    echo "check $target: PASS"
    passed=$((passed + 1))
  else
    echo "check $target: FAIL (see build/$target.log)"
    tail -n 30 "build/$target.log"
    failed=$((failed + 1))
  fi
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

# Checks that count their own cases
for target in test mutants; do
  make --no-print-directory "$target" 2>&1 | tee "build/$target.log"
  status=${PIPESTATUS[0]}
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "build/$target.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "check $target: FAIL (no summary line, exit $status)"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$line" | cut -d' ' -f3)))
  if [ "$status" -ne 0 ] && [ "$(echo "$line" | cut -d' ' -f3)" -eq 0 ]; then
    echo "check $target: FAIL (exit $status)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
