#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run make test targets and print the summary line
# =============================================================================
set -u
mkdir -p build/logs
passed=0
failed=0
failures=()
for target in "$@"; do
  if make --no-print-directory "$target" > "build/logs/$target.log" 2>&1; then
    echo "PASS $target"
    passed=$((passed + 1))
  else
    echo "FAIL $target (build/logs/$target.log)"
    tail -n 20 "build/logs/$target.log" | sed 's/^/    /'
    failed=$((failed + 1))
    failures+=("$target")
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
