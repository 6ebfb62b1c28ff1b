#!/usr/bin/env bash
# =============================================================================
# prove.sh
# Equivalence proofs of the waived mutant rows
# =============================================================================
#
# Usage: dv/mutants/prove.sh [-o FOLDER] [-t TREE] ID...
#
# The row's module is read twice by eqy, once from TREE and once from a copy
# of TREE's rtl/ with the row's new text on its line. Both are taken to the
# state one reset cycle leaves (async2sync, then one simulated cycle with
# rst_ni low written back as initial values), so the proof covers every run
# that starts with a reset, as every testbench and the top level do. TREE's
# dv/mutants/proofs/ID.eqy adds the row's match, collect and strategy
# sections, and may name a module above the row's own as the top. The outcome in FOLDER/proof-ID/ is proved only when eqy ends with
# PASS.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD_DIR:-build}/mutants
tree=$root
proof_timeout=${MUTANT_PROOF_TIMEOUT:-1200}
proof_jobs=${MUTANT_PROOF_JOBS:-2}

while getopts "o:t:" option; do
  case $option in
    o) out=$OPTARG ;;
    t) tree=$OPTARG ;;
    *)
      echo "usage: $0 [-o FOLDER] [-t TREE] ID..." >&2
      exit 2
      ;;
  esac
done
shift $((OPTIND - 1))
if (($# == 0)); then
  echo "prove: no row given" >&2
  exit 2
fi

mkdir -p "$out"
out=$(cd "$out" && pwd)
tree=$(cd "$tree" && pwd)
status=0

for id in "$@"; do
  folder=$out/proof-$id
  started=$SECONDS
  rm -rf "$folder"
  mkdir -p "$folder"

  # writes the two RTL copies and the eqy file, or says why it cannot
  if ! python3 - "$tree" "$id" "$folder" "$tree/dv/mutants/proofs/$id.eqy" > "$folder/setup.log" 2>&1 << 'PYTHON'; then
import csv
import os
import shutil
import sys

tree, wanted, folder, fragment = sys.argv[1:5]

with open(os.path.join(tree, "dv/mutants/mutants.csv")) as handle:
    lines = [line for line in handle if not line.startswith("#")]
rows = [row for row in csv.DictReader(lines) if row["id"] == wanted]
if len(rows) != 1:
    sys.exit(f"{wanted} is not in the table")
row = rows[0]
if not os.path.isfile(fragment):
    sys.exit(f"no proof settings for {wanted} in dv/mutants/proofs/")

# both sides read a copy, so edits to the tree during the proof do not count
for side in ("gold", "gate"):
    shutil.copytree(os.path.join(tree, "rtl"), os.path.join(folder, side, "rtl"))

path = os.path.join(folder, "gate", row["file"])
text = open(path).read().split("\n")
line = int(row["line"])
if line > len(text) or text[line - 1].strip() != row["old"]:
    sys.exit(f"{row['file']}:{line} no longer holds the old text")
indent = text[line - 1][: len(text[line - 1]) - len(text[line - 1].lstrip())]
text[line - 1] = indent + row["new"]
open(path, "w").write("\n".join(text))


def expand(listing, side):
    files = []
    for entry in open(os.path.join(folder, side, listing)).read().split():
        if entry == "-f":
            continue
        if entry.endswith(".f"):
            files += expand(entry, side)
        else:
            files.append(os.path.join(side, entry))
    return files


# the row's own module, unless its settings name a top above it
unit = row["file"].split("/")[1]
top = os.path.splitext(os.path.basename(row["file"]))[0]
settings = []
for entry in open(fragment).read().split("\n"):
    if entry.startswith("top "):
        top = entry.split()[1]
    else:
        settings.append(entry)
lists = ["rtl/pkg/pkg.f", "rtl/common/common.f", f"rtl/{unit}/{unit}.f"]
with open(os.path.join(folder, f"{wanted}.eqy"), "w") as config:
    for side in ("gold", "gate"):
        files = []
        for listing in dict.fromkeys(lists):
            files += [name for name in expand(listing, side) if name not in files]
        config.write(f"[{side}]\n")
        config.write(f"read_slang -D SYNTHESIS {' '.join(files)} --top {top}\n")
        config.write(f"prep -top {top}\n")
        config.write("flatten\n")
        config.write("async2sync\n")
        config.write(f"sim -clock clk -resetn rst_ni -rstlen 1 -n 1 -w {top}\n\n")
    config.write("\n".join(settings))
PYTHON
    outcome=error
    detail=$(tail -n 1 "$folder/setup.log" | cut -c 1-100)
  else
    (cd "$folder" && timeout "$proof_timeout" eqy -f -j "$proof_jobs" -d work "$id.eqy") \
      > "$folder/eqy.log" 2>&1 < /dev/null
    result=$?
    if ((result == 124)); then
      outcome=timeout
      detail="eqy ran past $proof_timeout s"
    elif ((result == 0)) && grep -q 'DONE (PASS, rc=0)' "$folder/eqy.log"; then
      outcome=proved
      detail="eqy: $(grep -c 'Successfully proved equivalence of partition' "$folder/eqy.log") partitions equal"
    else
      outcome=not-proved
      detail=$(grep -m 1 -E 'Failed to prove|ERROR|Error' "$folder/eqy.log" | sed 's/^EQY [0-9:]* \[[^]]*\] //' | cut -c 1-100)
      detail=${detail:-"eqy exit status $result"}
    fi
  fi

  echo "$outcome" > "$folder/outcome"
  echo "$detail" > "$folder/detail"
  echo $((SECONDS - started)) > "$folder/seconds"
  printf 'mutants: proof of %s %s after %d s\n' "$id" "$outcome" $((SECONDS - started))
  [[ $outcome == proved ]] || status=1
done

exit $status
