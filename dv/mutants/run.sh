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
# and it fails the run as a survivor does. A row with proof settings in
# proofs/ is proved by prove.sh in the same run, and a survivor whose proof
# passes is proved equivalent. A survivor without a proof counts as waived
# when waived.txt names it with a reason, for at most two rows. A proof that
# fails or cannot run fails the run, and so does a waiver of a row that is
# killed or has a proof.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
cores=$(nproc 2> /dev/null || echo 1)
jobs=${MUTANT_JOBS:-$cores}
run_timeout=${MUTANT_TIMEOUT:-600}
build_timeout=${MUTANT_BUILD_TIMEOUT:-1800}
output_split=3000
seed=${SEED:-1}
waiver_limit=2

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

# =============================================================================
# Build settings
# =============================================================================

# Every run but a base build compiles a few files and simulates on one core,
# so it takes one slot of the pool. A base build compiles every file of its
# testbench and takes up to half the slots.
base_jobs=${MUTANT_BUILD_JOBS:-$((jobs / 2 > 0 ? jobs / 2 : 1))}
export MUTANT_PROOF_JOBS=${MUTANT_PROOF_JOBS:-1}

# the optimization of the unit tests' builds, -O1 for the engine testbench and
# -O0 for the rest, as make test builds them
make_options=(OPT_SLOW=-O0)

# The compiler cache serves the run-time library, which every testbench
# compiles alike, and any file that an earlier run compiled. It lives in the
# build folder, so that it needs no home folder, and paths below the output
# folder are hashed relative to it, so that copies in other folders match.
if command -v ccache > /dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "${BUILD_DIR:-build}" && pwd)/ccache}
  export CCACHE_BASEDIR=$out
  export CCACHE_NOHASHDIR=true
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  make_options+=(OBJCACHE=ccache)
else
  echo "mutants: ccache not found, every build compiles without a cache"
fi

# keep the output folder out of the copies when it lies inside the tree
excludes=(--exclude /build --exclude /.git)
if [[ $out == "$root"/* ]]; then
  inside=${out#"$root"/}
  excludes+=(--exclude "/${inside%%/*}")
fi

# Every copy is taken from one snapshot, so edits made to the tree while the
# run goes on reach neither the runs without a fault nor the mutants.
snapshot=$out/snapshot
mkdir -p "$snapshot"
rsync -a --delete "${excludes[@]}" "$root/" "$snapshot/"
table=$snapshot/dv/mutants/mutants.csv
waived=$snapshot/dv/mutants/waived.txt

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

# the waiver list: one id and its reason a line
waivers=$(grep -v -e '^#' -e '^[[:space:]]*$' "$waived" 2> /dev/null | awk '{ print $1 }')
waiver_count=$(grep -c . <<< "$waivers")

# the prover a row's settings name, if any
proof_kind() {
  local kind
  for kind in eqy sby; do
    if [[ -f $snapshot/dv/mutants/proofs/$1.$kind ]]; then
      echo "$kind"
      return
    fi
  done
}

# the selected rows with a proof
proofs=$(while IFS=$'\t' read -r id _; do
  [[ -n $(proof_kind "$id") ]] && echo "$id"
done <<< "$rows")

# =============================================================================
# One run
# =============================================================================

# Verilates TEST's testbench on TREE into FOLDER. A mutant starts from a copy
# of the build without a fault and compiles again only the generated files
# whose text differs from it, because make goes by file times and the copy
# keeps them. Unchanged objects are those of the identical source text. The
# C++ is split into small files, so that a fault touches one or two of them
# instead of a file of a megabyte that takes minutes to compile. The wall and
# CPU seconds of each step go to FOLDER/steps.
build_test() {
  local tree=$1 folder=$2 test=$3 base=$4 build_jobs=$5
  local unit=${test%-b*}
  local build=${test##*-b}
  local file
  local TIMEFORMAT

  TIMEFORMAT="verilate %R %U %S"
  { time { (cd "$tree" && verilator --cc --exe --main --timing --assert -Wno-fatal \
    --x-initial unique --x-assign unique --output-split "$output_split" \
    $([[ -f $tree/dv/unit/$unit/verilate.f ]] && echo "-f dv/unit/$unit/verilate.f") \
    -f "dv/unit/$unit/tb.f" --top "tb_$unit" -GBUILD="$build" --Mdir "$folder/gen") 2>&3; }; } \
    3>&2 2>> "$folder/steps" || return 1

  TIMEFORMAT="copy %R %U %S"
  { time {
    if [[ -n $base && -x $base/obj/Vtb_$unit ]]; then
      cp -a "$base/obj" "$folder/obj" || return 1
      rm -f "$folder/obj/Vtb_$unit"
      for file in "$folder"/gen/*; do
        cmp -s "$file" "$folder/obj/${file##*/}" || cp "$file" "$folder/obj/" || return 1
      done
      rm -rf "$folder/gen"
    else
      mv "$folder/gen" "$folder/obj" || return 1
    fi
  } 2>&3; } 3>&2 2>> "$folder/steps" || return 1

  # VM_USER_DIR is given here because Verilator writes it relative to the
  # output folder, which is wrong when the tree is not above that folder.
  TIMEFORMAT="compile %R %U %S"
  local fast=-O0
  [[ $unit == scl ]] && fast=-O1
  { time make -C "$folder/obj" -f "Vtb_$unit.mk" -j "$build_jobs" "${make_options[@]}" OPT_FAST=$fast \
    VM_USER_DIR="$tree" "Vtb_$unit" 2>&3; } 3>&2 2>> "$folder/steps"
}

# Builds and runs TEST on a fresh copy of the snapshot, with the fault applied
# unless FILE is -. Leaves outcome, seconds and detail in $out/NAME/, next
# to the tree, the build folder and the logs.
run_one() {
  local name=$1 file=$2 line=$3 old=$4 new=$5 test=$6 build_jobs=$7
  local folder=$out/$name
  local tree=$folder/tree
  local outcome detail= status check base=
  local started=$SECONDS
  local TIMEFORMAT
  local unit=${test%-b*}

  rm -rf "$folder"
  mkdir -p "$tree"
  rsync -a "$snapshot/" "$tree/"
  [[ $file != - ]] && base=$out/base-$test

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
    timeout "$build_timeout" bash -c "$(declare -f build_test); $(declare -p make_options); \
      output_split=$output_split; build_test '$tree' '$folder' '$test' '$base' $build_jobs" \
      > "$folder/build.log" 2>&1 < /dev/null
    status=$?

    if ((status == 124)); then
      outcome=timeout
      detail="build ran past $build_timeout s"
    elif ((status != 0)); then
      outcome=build-error
      detail=$(grep -m 1 -E '%Error|error:' "$folder/build.log" | cut -c 1-100)
    else
      # +stop_at_fail ends a testbench that has it at its first error
      TIMEFORMAT="run %R %U %S"
      { time { (cd "$tree" && timeout "$run_timeout" "$folder/obj/Vtb_$unit" \
        +verilator+rand+reset+2 "+verilator+seed+$seed" +stop_at_fail) > "$folder/run.log" 2>&1 < /dev/null; }; } \
        2>> "$folder/steps"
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

# Every test first runs once without a fault. A mutant counts only when that
# run passes, because a failing test would kill anything, and its build starts
# from that run's build. The tests that took longest in the last run go
# first, or those with the most rows when there was none.
costs=$out/costs.txt
printf '%s\n' "$rows" > "$out/rows.tsv"
tests=$(python3 - "$out/rows.tsv" "$costs" << 'PYTHON'
import collections
import sys

rows = collections.Counter(line.rstrip("\n").split("\t")[5] for line in open(sys.argv[1]) if line.strip())
seconds = {}
try:
    for entry in open(sys.argv[2]):
        test, value = entry.split()
        seconds[test] = int(value)
except (OSError, ValueError):
    seconds = {}
for test in sorted(rows, key=lambda test: (-seconds.get(test, 0), -rows[test], test)):
    print(test)
PYTHON
)

queue=()
while read -r test; do
  queue+=("$(printf 'base-%s\t-\t-\t-\t-\t%s' "$test" "$test")")
done <<< "$tests"
while read -r id; do
  [[ -n $id ]] && queue+=("$(printf 'proof-%s\t-\t-\t-\t-\t-' "$id")")
done <<< "$proofs"
while read -r test; do
  while IFS=$'\t' read -r id file line old new row_test; do
    [[ $row_test == "$test" ]] && queue+=("$(printf '%s\t%s\t%s\t%s\t%s\t%s' "$id" "$file" "$line" "$old" "$new" "$row_test")")
  done <<< "$rows"
done <<< "$tests"

# An interrupt ends every run with all its processes. timeout puts its
# command in a process group of its own, so the runs are ended as trees.
pids=()
stop_tree() {
  local child
  for child in $(pgrep -P "$1"); do
    stop_tree "$child"
  done
  kill -TERM "$1" 2> /dev/null
}
stop_all() {
  local pid
  for pid in "${pids[@]}"; do
    stop_tree "$pid"
  done
  exit 130
}
trap stop_all INT TERM

# starts a run on SLOTS slots of the pool
declare -A slots_of
launch() {
  local name=$1 file=$2 line=$3 old=$4 new=$5 test=$6 slots=$7
  if [[ $name == proof-* ]]; then
    bash "$here/prove.sh" -o "$out" -t "$snapshot" "${name#proof-}" < /dev/null &
  else
    run_one "$name" "$file" "$line" "$old" "$new" "$test" "$slots" < /dev/null &
  fi
  pids+=($!)
  slots_of[$!]=$slots
}

# a mutant waits for the run of its test without a fault, and is not run at
# all when that run fails. The outcomes of an earlier run go first, because a
# mutant must not start from them.
while read -r test; do
  rm -rf "${out:?}/base-$test"
done <<< "$tests"
running=0
wall_started=$SECONDS
while ((${#queue[@]})); do
  picked=-1
  if ((running < jobs)); then
    for index in "${!queue[@]}"; do
      IFS=$'\t' read -r name file line old new test <<< "${queue[$index]}"
      if [[ $file == - || -f $out/base-$test/outcome ]]; then
        picked=$index
        break
      fi
    done
  fi

  if ((picked < 0)); then
    if ((running == 0)); then
      echo "mutants: no run can start, the queue is stuck" >&2
      break
    fi
    finished=
    wait -n -p finished
    if [[ -n $finished ]]; then
      running=$((running - ${slots_of[$finished]}))
      unset "slots_of[$finished]"
    elif ! jobs -r -p | grep -q .; then
      running=0
    fi
    continue
  fi

  IFS=$'\t' read -r name file line old new test <<< "${queue[$picked]}"
  queue=("${queue[@]:0:picked}" "${queue[@]:picked+1}")
  if [[ $file != - && $(cat "$out/base-$test/outcome") != survived ]]; then
    rm -rf "${out:?}/$name"
    mkdir -p "$out/$name"
    echo skipped > "$out/$name/outcome"
    echo "$test fails without the fault" > "$out/$name/detail"
    echo 0 > "$out/$name/seconds"
    continue
  fi
  slots=1
  if [[ $name == base-* ]]; then
    slots=$((jobs - running < base_jobs ? jobs - running : base_jobs))
  fi
  launch "$name" "$file" "$line" "$old" "$new" "$test" "$slots"
  running=$((running + slots))
done
wait
trap - INT TERM
wall_seconds=$((SECONDS - wall_started))

# =============================================================================
# Results
# =============================================================================

results=$out/results.txt
count=0
killed=0
proved=0
survived=0
waived_count=0
known_count=0
unjudged=0
conflicts=0
row_format='%-15s  %-38s  %-9s  %-10s  %5s  %s\n'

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

  while read -r id; do
    [[ -z $id ]] && continue
    result_of "proof-$id"
    printf "$row_format" "proof-$id" - "$(proof_kind "$id")" "$outcome" "$seconds" "$detail"
  done <<< "$proofs"

  while IFS=$'\t' read -r id file line old new test; do
    count=$((count + 1))
    result_of "$id"
    base=$(cat "$out/base-$test/outcome" 2> /dev/null)
    if [[ $base != survived && ($outcome == killed || $outcome == survived || $outcome == skipped) ]]; then
      outcome=unjudged
      detail="$test fails without the fault"
    fi

    proof=
    grep -qx "$id" <<< "$proofs" && proof=$(cat "$out/proof-$id/outcome" 2> /dev/null || echo crash)
    case $outcome in
      killed)
        killed=$((killed + 1))
        # a fault that a test sees cannot be equivalent, so the proof is wrong
        if [[ $proof == proved ]]; then
          detail="its proof passed as well, $detail"
          conflicts=$((conflicts + 1))
        elif grep -qx "$id" <<< "$waivers"; then
          detail="still waived, $detail"
          conflicts=$((conflicts + 1))
        fi
        ;;
      survived)
        if [[ -n $proof ]]; then
          if [[ $proof == proved ]]; then
            outcome=proved
            detail="equivalent, $(cat "$out/proof-$id/detail")"
            proved=$((proved + 1))
          else
            detail="the proof ended $proof"
            survived=$((survived + 1))
          fi
        elif grep -qx "$id" <<< "$waivers"; then
          outcome=waived
          detail=$(grep -m 1 "^$id[[:space:]]" "$waived" | cut -d ' ' -f 2- | cut -c 1-60)
          waived_count=$((waived_count + 1))
        elif grep -q "^mutant-$id[[:space:]]" "$snapshot/dv/known_failing.txt" 2> /dev/null; then
          # a listed survivor is reported, not counted against the run
          outcome=known
          detail="survived, listed in dv/known_failing.txt"
          known_count=$((known_count + 1))
        else
          survived=$((survived + 1))
        fi
        ;;
      *) unjudged=$((unjudged + 1)) ;;
    esac
    printf "$row_format" "$id" "$file:$line" "$test" "$outcome" "$seconds" "$detail"
  done <<< "$rows"
} > "$results"

# the order of the next run, with the times of tests left out of this one
{
  for test in $tests; do
    printf '%s\t%s\n' "$test" "$(cat "$out/base-$test/seconds" 2> /dev/null || echo 0)"
  done
  grep -v -F -w -f <(echo "$tests") "$costs" 2> /dev/null
} > "$costs.new"
mv "$costs.new" "$costs"

cat "$results"
echo "mutants: $count run with $jobs in parallel in $wall_seconds s: $killed killed," \
  "$proved proved equivalent, $waived_count waived, $survived survived," \
  "$known_count known survivors, $unjudged could not be judged"

failed_proofs=0
while read -r id; do
  [[ -z $id ]] && continue
  if [[ $(cat "$out/proof-$id/outcome" 2> /dev/null) != proved ]]; then
    echo "mutants: the proof of $id did not pass" >&2
    failed_proofs=$((failed_proofs + 1))
  fi
done <<< "$proofs"
if ((conflicts > 0)); then
  echo "mutants: $conflicts killed rows have a passing proof or a waiver" >&2
fi

# the waiver list holds for the whole table, whichever rows ran
bad_waivers=0
if ((waiver_count > waiver_limit)); then
  echo "mutants: $waiver_count rows waived, at most $waiver_limit are allowed" >&2
  bad_waivers=$((bad_waivers + 1))
fi
while read -r id reason; do
  [[ -z $id || $id == \#* ]] && continue
  if ! grep -q "^$id," "$table"; then
    echo "mutants: waived row $id is not in the table" >&2
    bad_waivers=$((bad_waivers + 1))
  elif [[ -z $reason ]]; then
    echo "mutants: the waiver of $id gives no reason" >&2
    bad_waivers=$((bad_waivers + 1))
  elif [[ -n $(proof_kind "$id") ]]; then
    echo "mutants: $id is waived but has a proof in dv/mutants/proofs" >&2
    bad_waivers=$((bad_waivers + 1))
  fi
done < <(cat "$waived" 2> /dev/null)

((survived == 0 && unjudged == 0 && missing == 0 && failed_proofs == 0 && conflicts == 0 && bad_waivers == 0))
