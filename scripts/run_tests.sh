#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run make test targets in parallel, print the summary line
# =============================================================================
set -u
build=${BUILD:-build}
logs=$build/logs
mkdir -p "$logs"
cores=${JOBS:-$(nproc)}
: > "$logs/summary.txt"

# One slot per core, or per job when make passes JOBS. Verilator converts
# and each simulation runs on one thread, so two targets per core pair keep
# both busy where one target with two compile jobs would leave a core idle
# most of the time.
slots=$cores

# The top-level builds compile over 100 MB of C++, so they get more jobs.
big_jobs=$(( cores / 2 > 2 ? cores / 2 : 2 ))

# Known issues run in the pool too, but report a KNOWN-ISSUE line, which is
# never counted as a pass or a failure.
known_list=" ${KNOWN_ISSUE_TESTS:-} "

run_one() {
  local target=$1
  local start=$SECONDS
  local jobs=2
  case "$target" in
    tb-build | tb-build-small) jobs=$big_jobs ;;
  esac
  if make --no-print-directory JOBS="$jobs" "$target" > "$logs/$target.log" 2>&1; then
    status=PASS
  else
    status=FAIL
  fi
  local seconds=$((SECONDS - start))
  if [[ "$known_list" == *" $target "* ]]; then
    if [ "$status" = PASS ]; then
      echo "KNOWN-ISSUE-NOW-PASSES $target ($seconds s)"
    else
      echo "KNOWN-ISSUE $target still fails ($seconds s, $logs/$target.log)"
    fi
  elif [ "$status" = PASS ]; then
    echo "PASS $target ($seconds s)"
  else
    echo "FAIL $target ($seconds s, $logs/$target.log)"
  fi
}
export -f run_one
export logs big_jobs known_list

# Targets named in SLOW_TESTS start first in their pool, so the last
# minutes of a pool are not spent waiting for one long target.
slow_first() {
  local target
  local given=" $* "
  for target in ${SLOW_TESTS:-}; do
    [[ "$given" == *" $target "* ]] && echo "$target"
  done
  for target in "$@"; do
    [[ " ${SLOW_TESTS:-} " == *" $target "* ]] || echo "$target"
  done
}

run_pool() {
  [ "$#" -eq 0 ] && return
  slow_first "$@" | xargs -r -P "$slots" -I{} bash -c 'run_one {}' | tee -a "$logs/summary.txt"
}

unit=()
top=()
for target in "$@"; do
  case "$target" in
    top-* | tb-case-* | tb-small-case-*) top+=("$target") ;;
    *) unit+=("$target") ;;
  esac
done

known=()
known_unit=()
known_top=()
for target in ${KNOWN_ISSUE_TESTS:-}; do
  known+=("$target")
  case "$target" in
    top-* | tb-case-* | tb-small-case-*) known_top+=("$target") ;;
    *) known_unit+=("$target") ;;
  esac
done

# The top-level testbenches are built once, alongside the unit tests, and
# every top-level case then shares them.
builds=()
cases=("${top[@]}" "${known_top[@]}")
if [ "${#cases[@]}" -ne 0 ]; then
  if printf '%s\n' "${cases[@]}" | grep -qv '^\(top-small-\|tb-small-case-\)'; then
    builds+=(tb-build)
  fi
  if printf '%s\n' "${cases[@]}" | grep -q '^\(top-small-\|tb-small-case-\)'; then
    builds+=(tb-build-small)
  fi
fi
run_pool "${builds[@]}" "${unit[@]}" "${known_unit[@]}"

# A case whose testbench did not build fails without a second attempt.
ready=()
for target in "${top[@]}" "${known_top[@]}"; do
  case "$target" in
    top-small-* | tb-small-case-*) needs=tb-build-small ;;
    *) needs=tb-build ;;
  esac
  if ! grep -q "^FAIL $needs " "$logs/summary.txt"; then
    ready+=("$target")
  elif [[ "$known_list" == *" $target "* ]]; then
    echo "KNOWN-ISSUE $target still fails (no testbench, see $logs/$needs.log)" \
      | tee -a "$logs/summary.txt"
  else
    echo "FAIL $target (no testbench, see $logs/$needs.log)" | tee -a "$logs/summary.txt"
  fi
done
run_pool "${ready[@]}"

passed=$(grep '^PASS ' "$logs/summary.txt" | grep -cv '^PASS tb-build')
failed=$(grep -c '^FAIL ' "$logs/summary.txt")
lines=$(grep -c '^\(PASS\|FAIL\) ' "$logs/summary.txt")
known_lines=$(grep -c '^KNOWN-ISSUE' "$logs/summary.txt")
for target in $(grep '^FAIL ' "$logs/summary.txt" | cut -d' ' -f2); do
  echo "---- $target"
  tail -n 20 "$logs/$target.log" | sed 's/^/    /'
done
echo "known issues run: $known_lines of ${#known[@]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$lines" -eq "$(($# + ${#builds[@]}))" ] \
  && [ "$known_lines" -eq "${#known[@]}" ]
