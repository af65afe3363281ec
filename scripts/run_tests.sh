#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run make test targets and print the summary line
# =============================================================================
set -u
mkdir -p build/logs
passed=0
failed=0
known=0
run_one() {
  make --no-print-directory "$1" > "build/logs/$1.log" 2>&1
}
for target in "$@"; do
  if run_one "$target"; then
    echo "PASS $target"
    passed=$((passed + 1))
  else
    echo "FAIL $target (build/logs/$target.log)"
    tail -n 20 "build/logs/$target.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
# Known issues run too; a pass is reported so the list can be updated.
for target in ${KNOWN_ISSUE_TESTS:-}; do
  if run_one "$target"; then
    echo "KNOWN-ISSUE-NOW-PASSES $target"
  else
    echo "KNOWN-ISSUE $target still fails (build/logs/$target.log)"
  fi
  known=$((known + 1))
done
echo "known issues run: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
