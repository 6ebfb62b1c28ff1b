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
  local started=$SECONDS
  [ -n "$coverage" ] && extra=(--coverage "$coverage/$build")
  "$out/$build/shm_harness" --test "$test" --seed "$seed" --vectors "$vectors" "${extra[@]}" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" >"$log" 2>&1
  echo $? >"$log.rc"
  echo $((SECONDS - started)) >"$log.seconds"
}

# -----------------------------------------------------------------------------
# Job slots
# -----------------------------------------------------------------------------

# Under make -j the runs draw on the job slots of make itself, which make 4.4
# passes as a named pipe, so that they share the cores with the targets that
# run beside them. The first run takes the slot of this script. Without a pipe
# up to JOBS runs go at once.
slots=
if [[ ${MAKEFLAGS:-} =~ --jobserver-auth=fifo:([^[:space:]]+) && -p ${BASH_REMATCH[1]} ]]; then
  exec {slots}<>"${BASH_REMATCH[1]}"
fi
held=()

# hands back the slots of ended runs, keeping one for each run but the first
slot_return() {
  local running
  running=$(jobs -rp | wc -l)
  while ((${#held[@]} > 0 && ${#held[@]} >= running)); do
    printf '%s' "${held[-1]}" >&"$slots"
    unset 'held[-1]'
  done
}

# waits until one more run may start
slot_wait() {
  local running token
  while :; do
    slot_return
    running=$(jobs -rp | wc -l)
    if ((running >= jobs)); then
      wait -n
    elif ((running == 0)) || [ -z "$slots" ]; then
      return 0
    elif IFS= LC_ALL=C read -r -n 1 -d '' -t 0.5 -u "$slots" token; then
      held+=("$token")
      return 0
    fi
  done
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# Longest first, by the times of the last run in this folder. A run with no
# time yet goes first, and the given order holds between equals.
order=$(
  index=0
  for build in $builds; do
    for test in $tests; do
      seconds=$(cat "$out/logs/$build.$test.log.seconds" 2>/dev/null || echo 1000000)
      echo "$seconds $index $build $test"
      index=$((index + 1))
    done
  done | sort -k1,1nr -k2,2n | cut -d ' ' -f 3-
)

while read -r build test; do
  slot_wait
  run_one "$build" "$test" </dev/null &
done <<<"$order"
wait
slot_return

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

passed=0
failed=0
known_failed=0
for build in $builds; do
  for test in $tests; do
    log="$out/logs/$build.$test.log"
    rc=$(cat "$log.rc" 2>/dev/null || echo 99)
    grep -h "FIGURE" "$log" 2>/dev/null | sed "s/^ *FIGURE/FIGURE $build/"
    if [ "$rc" = 0 ] && grep -q "^PASS $test\$" "$log"; then
      echo "PASS $build $test"
      passed=$((passed + 1))
    elif [ -f "$known" ] && grep -Eq "^($test|$test:$build)([[:space:]]|\$)" "$known"; then
      echo "KNOWN-FAIL $build $test (listed in $known)"
      grep "^ *FAIL " "$log" | head -12 | sed 's/^ */    /'
      known_failed=$((known_failed + 1))
    else
      echo "FAIL $build $test (log $log)"
      grep -A3 "FAIL " "$log" | head -24 | sed 's/^/    /'
      failed=$((failed + 1))
    fi
  done
done

echo "harness: $known_failed known failing tests run and reported"
echo "harness: $passed passed, $failed failed"
[ "$failed" = 0 ]
