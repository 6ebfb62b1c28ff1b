#!/usr/bin/env bash
# =============================================================================
# shm_run.sh
# Runs harness tests for each build and sums up
# =============================================================================
#
# usage: shm_run.sh OUT "BUILDS" "TESTS" SEED JOBS KNOWN_LIST VECTORS [COVERAGE_DIR]

set -u

out=$1
builds=$2
tests=$3
seed=$4
jobs=$5
known=$6
vectors=$7
coverage=${8:-}

mkdir -p "$out/logs"
[ -n "$coverage" ] && mkdir -p "$coverage"

run_one() {
  local build=$1 test=$2
  local log="$out/logs/$build.$test.log"
  local extra=()
  [ -n "$coverage" ] && extra=(--coverage "$coverage/$build")
  local started=$SECONDS
  "$out/$build/shm_harness" --test "$test" --seed "$seed" --vectors "$vectors" "${extra[@]}" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" >"$log" 2>&1
  echo $? >"$log.rc"
  echo $((SECONDS - started)) >"$log.seconds"
}
export -f run_one
export out seed vectors coverage

# The tests in SHM_FIRST run longest, so they start first and none of them is
# left to the end. The summary keeps the order of TESTS.
for pass in first rest; do
  for test in $tests; do
    [[ " ${SHM_FIRST:-} " == *" $test "* ]] && group=first || group=rest
    [ "$group" = "$pass" ] || continue
    for build in $builds; do
      echo "$build $test"
    done
  done
done | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"'

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

judge=$(dirname "$0")/shm_known.sh
passed=0
failed=0
known_failed=0
for build in $builds; do
  for test in $tests; do
    log="$out/logs/$build.$test.log"
    rc=$(cat "$log.rc" 2>/dev/null || echo 99)
    grep -h "FIGURE" "$log" 2>/dev/null | sed "s/^ *FIGURE/FIGURE $build/"
    verdict=$(bash "$judge" "$known" "$seed" "$test" "$test:$build" "$log" "$rc")
    case $verdict in
      PASS)
        echo "PASS $build $test"
        passed=$((passed + 1));;
      KNOWN*)
        echo "KNOWN-FAIL $build $test ${verdict#KNOWN }, listed in $known"
        grep "^ *FAIL " "$log" | head -12 | sed 's/^ */    /'
        known_failed=$((known_failed + 1));;
      *)
        echo "FAIL $build $test ${verdict#FAIL } (log $log)"
        grep -A3 "FAIL " "$log" | head -24 | sed 's/^/    /'
        failed=$((failed + 1));;
    esac
  done
done

echo "harness: $known_failed known failing tests run and reported"
echo "harness: $passed passed, $failed failed"
[ "$failed" = 0 ]
