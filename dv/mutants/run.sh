#!/usr/bin/env bash
# =============================================================================
# run.sh
# Run table mutants against their tests on copies of the tree
# =============================================================================
#
# Usage: dv/mutants/run.sh [-j JOBS] [ID...]
#
# A mutant is killed only when its testbench reports it: a FAIL line, a failed
# assertion or $fatal, or the cycle watchdog. A build error, a wall-clock
# timeout or a crash without any of these is a run that could not be judged,
# and it fails the run as a survivor does.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.csv
waived=$here/waived.txt
jobs=${MUTANT_JOBS:-1}
build_jobs=${MUTANT_BUILD_JOBS:-2}
run_timeout=${MUTANT_TIMEOUT:-600}
build_timeout=${MUTANT_BUILD_TIMEOUT:-1800}
seed=${SEED:-1}

while getopts "j:" option; do
  case $option in
    j) jobs=$OPTARG ;;
    *)
      echo "usage: $0 [-j JOBS] [ID...]" >&2
      exit 2
      ;;
  esac
done
shift $((OPTIND - 1))
if [[ ! $jobs =~ ^[1-9][0-9]*$ ]]; then
  echo "mutants: job count '$jobs' is not a positive number" >&2
  exit 2
fi

cd "$root"
mkdir -p "${BUILD_DIR:-build}/mutants"
out=$(cd "${BUILD_DIR:-build}/mutants" && pwd)

# keep the output folder out of the copies when it lies inside the tree
excludes=(--exclude /build --exclude /.git)
if [[ $out == "$root"/* ]]; then
  inside=${out#"$root"/}
  excludes+=(--exclude "/${inside%%/*}")
fi

# =============================================================================
# Table rows
# =============================================================================

rows=$(python3 - "$table" "$@" << 'PYTHON'
import csv
import sys

wanted = set(sys.argv[2:])
with open(sys.argv[1]) as handle:
    lines = [line for line in handle if not line.startswith("#")]
found = set()
for row in csv.DictReader(lines):
    if not wanted or row["id"] in wanted:
        found.add(row["id"])
        print("\t".join([row["id"], row["file"], row["line"], row["old"], row["new"], row["test"]]))
for missing in sorted(wanted - found):
    print(f"mutants: {missing} is not in the table", file=sys.stderr)
sys.exit(3 if wanted - found else 0)
PYTHON
)
missing=$?
if [[ -z $rows ]]; then
  echo "mutants: no rows selected, nothing can run" >&2
  exit 1
fi

# =============================================================================
# One run
# =============================================================================

# Builds and runs TEST on a fresh copy of the tree, with the fault applied
# unless FILE is -. Leaves outcome, seconds and detail in $out/NAME/, next
# to the tree, the build folder and the logs.
run_one() {
  local name=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local folder=$out/$name
  local tree=$folder/tree
  local outcome detail= status check
  local started=$SECONDS
  local unit=${test%-b*}
  local build=${test##*-b}

  rm -rf "$folder"
  mkdir -p "$tree"
  rsync -a "${excludes[@]}" "$root/" "$tree/"

  # the line must still hold the old text
  if [[ $file != - ]] && ! python3 - "$tree/$file" "$line" "$old" "$new" << 'PYTHON'; then
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit(1)
if line > len(lines) or lines[line - 1].strip() != old:
    sys.exit(1)
text = lines[line - 1]
lines[line - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
PYTHON
    outcome=line-gone
    detail="$file:$line no longer holds the old text"
  elif [[ ! $test =~ ^[a-z0-9_]+-b[0-9]$ || ! -f $tree/dv/unit/$unit/tb.f ]]; then
    outcome=unknown-test
    detail="no testbench for $test"
  else
    (cd "$tree" && timeout "$build_timeout" verilator --binary --timing --assert -Wno-fatal \
      --x-initial unique --x-assign unique --build-jobs "$build_jobs" \
      -f "dv/unit/$unit/tb.f" --top "tb_$unit" -GBUILD="$build" --Mdir "$folder/obj") \
      > "$folder/build.log" 2>&1 < /dev/null
    status=$?

    if ((status == 124)); then
      outcome=timeout
      detail="build ran past $build_timeout s"
    elif ((status != 0)); then
      outcome=build-error
      detail=$(grep -m 1 '%Error' "$folder/build.log" | cut -c 1-100)
    else
      (cd "$tree" && timeout "$run_timeout" "$folder/obj/Vtb_$unit" \
        +verilator+rand+reset+2 "+verilator+seed+$seed") > "$folder/run.log" 2>&1 < /dev/null
      status=$?

      # the first report of the testbench, its assertions or its watchdog
      check=$(grep -m 1 -E '^(FAIL|ERROR)|%(Error|Fatal)' "$folder/run.log" | cut -c 1-100)
      if ((status == 124)); then
        outcome=timeout
        detail="run went past $run_timeout s"
      elif grep -q -E '^FAIL|%(Error|Fatal)' "$folder/run.log"; then
        outcome=killed
        detail=$check
      elif ((status == 0)) && grep -qx 'PASS' "$folder/run.log"; then
        outcome=survived
      else
        outcome=crash
        detail="exit status $status without a report"
      fi
    fi
  fi

  # a decode engine build takes over 150 MB, and only survivors are looked into
  if [[ $outcome == killed ]]; then
    rm -rf "$folder/obj"
  fi

  echo "$outcome" > "$folder/outcome"
  echo "$detail" > "$folder/detail"
  echo $((SECONDS - started)) > "$folder/seconds"
  printf 'mutants: %s %s after %d s\n' "$name" "$outcome" $((SECONDS - started))
}

# =============================================================================
# Parallel runs
# =============================================================================

# Every test first runs once without a fault. A mutant counts only when
# that run passes, because a failing test would kill anything.
tests=$(cut -f 6 <<< "$rows" | sort -u)
queue=$(
  while read -r test; do
    printf 'base-%s\t-\t-\t-\t-\t%s\n' "$test" "$test"
  done <<< "$tests"
  echo "$rows"
)

# each run has its own process group, so an interrupt also ends its build
# and simulation
set -m
pids=()
stop_all() {
  local pid
  for pid in "${pids[@]}"; do
    kill -- "-$pid" 2> /dev/null
  done
  exit 130
}
trap stop_all INT TERM

running=0
wall_started=$SECONDS
while IFS=$'\t' read -r name file line old new test; do
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
  run_one "$name" "$file" "$line" "$old" "$new" "$test" < /dev/null &
  pids+=($!)
  running=$((running + 1))
done <<< "$queue"
wait
set +m
trap - INT TERM
wall_seconds=$((SECONDS - wall_started))

# =============================================================================
# Results
# =============================================================================

results=$out/results.txt
count=0
killed=0
survived=0
waived_count=0
unjudged=0
row_format='%-15s  %-38s  %-9s  %-9s  %5s  %s\n'

result_of() {
  outcome=$(cat "$out/$1/outcome" 2> /dev/null || echo crash)
  detail=$(cat "$out/$1/detail" 2> /dev/null)
  seconds=$(cat "$out/$1/seconds" 2> /dev/null || echo -)
}

{
  printf "$row_format" id file:line test outcome s detail

  while read -r test; do
    result_of "base-$test"
    if [[ $outcome == survived ]]; then
      outcome=passed
    else
      unjudged=$((unjudged + 1))
    fi
    printf "$row_format" "base-$test" - "$test" "$outcome" "$seconds" "$detail"
  done <<< "$tests"

  while IFS=$'\t' read -r id file line old new test; do
    count=$((count + 1))
    result_of "$id"
    base=$(cat "$out/base-$test/outcome" 2> /dev/null)
    if [[ $base != survived && ($outcome == killed || $outcome == survived) ]]; then
      outcome=unjudged
      detail="$test fails without the fault"
    fi

    case $outcome in
      killed) killed=$((killed + 1)) ;;
      survived)
        reason=
        if [[ -f $waived ]]; then
          reason=$(awk -v id="$id" '$1 == id { $1 = ""; sub(/^ /, ""); print; exit }' "$waived")
        fi
        if [[ -n $reason ]]; then
          outcome=waived
          detail=$reason
          waived_count=$((waived_count + 1))
        else
          survived=$((survived + 1))
        fi
        ;;
      *) unjudged=$((unjudged + 1)) ;;
    esac
    printf "$row_format" "$id" "$file:$line" "$test" "$outcome" "$seconds" "$detail"
  done <<< "$rows"
} > "$results"

cat "$results"
echo "mutants: $count run with $jobs in parallel in $wall_seconds s: $killed killed," \
  "$waived_count waived, $survived survived, $unjudged could not be judged"
((survived == 0 && unjudged == 0 && missing == 0))
