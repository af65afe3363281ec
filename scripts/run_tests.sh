#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run make test targets in parallel, print the summary line
# =============================================================================
set -u
mkdir -p build/logs
cores=$(nproc)
parallel=$(( cores > 1 ? cores / 2 : 1 ))

# Shared testbench builds first, so parallel cases do not race to build them.
if printf '%s\n' "$@" | grep -q '^\(top\|tb\)-'; then
  make --no-print-directory JOBS="$cores" tb-build tb-build-small \
    > build/logs/tb-build.log 2>&1 \
    || { echo "FAIL tb-build (build/logs/tb-build.log)"; tail -n 20 build/logs/tb-build.log; \
         echo "0 passed, 1 failed"; exit 1; }
fi

run_one() {
  if make --no-print-directory JOBS=2 "$1" > "build/logs/$1.log" 2>&1; then
    echo "PASS $1"
  else
    echo "FAIL $1 (build/logs/$1.log)"
  fi
}
export -f run_one

printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_one {}' | tee build/logs/summary.txt
passed=$(grep -c '^PASS ' build/logs/summary.txt)
failed=$(grep -c '^FAIL ' build/logs/summary.txt)
for target in $(grep '^FAIL ' build/logs/summary.txt | cut -d' ' -f2); do
  echo "---- $target"
  tail -n 20 "build/logs/$target.log" | sed 's/^/    /'
done

# Known issues run too; a pass is reported so the list can be updated.
known=0
for target in ${KNOWN_ISSUE_TESTS:-}; do
  if make --no-print-directory JOBS=2 "$target" > "build/logs/$target.log" 2>&1; then
    echo "KNOWN-ISSUE-NOW-PASSES $target"
  else
    echo "KNOWN-ISSUE $target still fails (build/logs/$target.log)"
  fi
  known=$((known + 1))
done
echo "known issues run: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$((passed + failed))" -eq "$#" ]
