#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run make test targets in parallel, print the summary line
# =============================================================================
set -u
build=${BUILD:-build}
logs=$build/logs
mkdir -p "$logs"
cores=$(nproc)
: > "$logs/summary.txt"

# One slot per core. Verilator converts and each simulation runs on one
# thread, so two targets per core pair keep both busy where one target with
# two compile jobs would leave a core idle most of the time.
slots=$cores

# The top-level builds compile over 100 MB of C++, so they get more jobs.
big_jobs=$(( cores / 2 > 2 ? cores / 2 : 2 ))

run_one() {
  local target=$1
  local start=$SECONDS
  local jobs=2
  case "$target" in
    tb-build | tb-build-small) jobs=$big_jobs ;;
  esac
  if make --no-print-directory JOBS="$jobs" "$target" > "$logs/$target.log" 2>&1; then
    echo "PASS $target ($((SECONDS - start)) s)"
  else
    echo "FAIL $target ($((SECONDS - start)) s, $logs/$target.log)"
  fi
}
export -f run_one
export logs big_jobs

run_pool() {
  printf '%s\n' "$@" | xargs -r -P "$slots" -I{} bash -c 'run_one {}' | tee -a "$logs/summary.txt"
}

unit=()
top=()
for target in "$@"; do
  case "$target" in
    top-* | tb-case-* | tb-small-case-*) top+=("$target") ;;
    *) unit+=("$target") ;;
  esac
done

# The top-level testbenches are built once, alongside the unit tests, and
# every top-level case then shares them.
builds=()
if [ "${#top[@]}" -ne 0 ]; then
  if printf '%s\n' "${top[@]}" | grep -qv '^\(top-small-\|tb-small-case-\)'; then
    builds+=(tb-build)
  fi
  if printf '%s\n' "${top[@]}" | grep -q '^\(top-small-\|tb-small-case-\)'; then
    builds+=(tb-build-small)
  fi
fi
run_pool "${builds[@]}" "${unit[@]}"

# A case whose testbench did not build fails without a second attempt.
ready=()
for target in "${top[@]}"; do
  case "$target" in
    top-small-* | tb-small-case-*) needs=tb-build-small ;;
    *) needs=tb-build ;;
  esac
  if grep -q "^FAIL $needs " "$logs/summary.txt"; then
    echo "FAIL $target (no testbench, see $logs/$needs.log)" | tee -a "$logs/summary.txt"
  else
    ready+=("$target")
  fi
done
run_pool "${ready[@]}"

passed=$(grep '^PASS ' "$logs/summary.txt" | grep -cv '^PASS tb-build')
failed=$(grep -c '^FAIL ' "$logs/summary.txt")
lines=$(grep -c '^\(PASS\|FAIL\) ' "$logs/summary.txt")
for target in $(grep '^FAIL ' "$logs/summary.txt" | cut -d' ' -f2); do
  echo "---- $target"
  tail -n 20 "$logs/$target.log" | sed 's/^/    /'
done

# Known issues run too; a pass is reported so the list can be updated.
known=0
for target in ${KNOWN_ISSUE_TESTS:-}; do
  if make --no-print-directory JOBS=2 "$target" > "$logs/$target.log" 2>&1; then
    echo "KNOWN-ISSUE-NOW-PASSES $target"
  else
    echo "KNOWN-ISSUE $target still fails ($logs/$target.log)"
  fi
  known=$((known + 1))
done
echo "known issues run: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$lines" -eq "$(($# + ${#builds[@]}))" ]
