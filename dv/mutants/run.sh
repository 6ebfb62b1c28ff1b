#!/usr/bin/env bash
# =============================================================================
# run.sh
# Apply each mutant to a copy of the tree and run its test
# =============================================================================
#
# Usage: dv/mutants/run.sh [ID...]
#
# A mutant is killed only when its test fails by a check or by the
# testbench's cycle watchdog. A build error or a wall-clock timeout leaves it
# not killed. Survivors listed in waived.txt (id and reason) do not fail the
# run.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.csv
waived=$here/waived.txt
build_dir=${BUILD_DIR:-$root/build}
out=$build_dir/mutants
timeout_s=${MUTANT_TIMEOUT:-600}
seed=${SEED:-1}

cd "$root"
mkdir -p "$out"

rows=$(python3 - "$table" "$@" << 'PYTHON'
import csv
import sys

wanted = set(sys.argv[2:])
with open(sys.argv[1]) as handle:
    lines = [line for line in handle if not line.startswith("#")]
for row in csv.DictReader(lines):
    if not wanted or row["id"] in wanted:
        print("\t".join([row["id"], row["file"], row["line"], row["old"], row["new"], row["test"]]))
PYTHON
)
if [[ -z $rows ]]; then
  echo "mutants: the table holds no rows, nothing can run" >&2
  exit 1
fi

# =============================================================================
# Runs
# =============================================================================

killed=0
survived=0
results=$out/results.txt
: > "$results"

while IFS=$'\t' read -r id file line old new test; do
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  rsync -a --exclude /build --exclude /.git "$root/" "$copy/"

  # apply the fault to the exact line, which must still hold the old text
  if ! python3 - "$copy/$file" "$line" "$old" "$new" << 'PYTHON'; then
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[line - 1]
if text.strip() != old:
    sys.exit(1)
lines[line - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
PYTHON
    verdict="not killed (line gone)"
  else
    unit=${test%-b*}
    build=${test##*-b}
    log=$copy/mutant.log
    if [[ $test != *-b[0-9] || ! -f $copy/dv/unit/$unit/tb.f ]]; then
      verdict="not killed (unknown test $test)"
    elif ! (cd "$copy" && verilator --binary --timing --assert -Wno-fatal --x-initial unique \
      --x-assign unique --build-jobs 2 -f "dv/unit/$unit/tb.f" --top "tb_$unit" \
      -GBUILD="$build" --Mdir "$copy/obj") > "$copy/build.log" 2>&1; then
      verdict="not killed (build error)"
    else
      (cd "$copy" && timeout "$timeout_s" "$copy/obj/Vtb_$unit" +verilator+rand+reset+2 \
        "+verilator+seed+$seed") > "$log" 2>&1
      status=$?
      if ((status == 124)); then
        verdict="not killed (wall-clock timeout)"
      elif ((status != 0)) || grep -q '^FAIL' "$log"; then
        verdict="killed"
      else
        verdict="survived"
      fi
    fi
  fi

  if [[ $verdict == killed ]]; then
    killed=$((killed + 1))
  elif [[ -f $waived ]] && grep -q "^$id " "$waived"; then
    verdict="$verdict, waived: $(grep "^$id " "$waived" | cut -d' ' -f2-)"
  else
    survived=$((survived + 1))
  fi
  printf '%s %-8s %s:%s %s\n' "$id" "$test" "$file" "$line" "$verdict" | tee -a "$results"
done <<< "$rows"

echo "mutants: $killed killed, $survived not killed and not waived"
((survived == 0))
