#!/usr/bin/env bash
# =============================================================================
# prove.sh
# Equivalence proofs of surviving mutant rows
# =============================================================================
#
# Usage: dv/mutants/prove.sh [-o FOLDER] [-t TREE] ID...
#
# A row's proof is named by its settings in TREE's dv/mutants/proofs/, either
# ID.eqy or ID.sby, never both. Each proof reads a copy of TREE's rtl/ as it
# is (gold) and a second copy with the row's new text on its line (gate).
#
# eqy reads the row's module from both copies, or the module that ID.eqy
# names on a line "top NAME", which is either above the row's module or a
# wrapper in proofs/ID.sv read on both sides. Both are taken to the state one
# reset cycle leaves (async2sync, then one simulated cycle with rst_ni low
# written back as initial values), so the proof covers every run that starts
# with a reset. ID.eqy adds the match, collect and strategy sections.
#
# SymbiYosys runs ID.sby on the miter ID.sv. In the gate copy the row's
# module is renamed NAME_mutant, so the miter can hold both. sources.f in
# the proof folder lists the packages, the common unit and the row's unit
# from the gold copy, the mutated file and the miter, and ID.sby reads it.
# Other files that ID.sby lists under [files] are taken from proofs/.
#
# The outcome in FOLDER/proof-ID/ is proved only when every task passes.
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

  # writes the two RTL copies and the job, and prints the prover's name
  kind=$(python3 - "$tree" "$id" "$folder" 2> "$folder/setup.log" << 'PYTHON'
import csv
import os
import re
import shutil
import sys

tree, wanted, folder = sys.argv[1:4]
settings = os.path.join(tree, "dv/mutants/proofs")

with open(os.path.join(tree, "dv/mutants/mutants.csv")) as handle:
    lines = [line for line in handle if not line.startswith("#")]
rows = [row for row in csv.DictReader(lines) if row["id"] == wanted]
if len(rows) != 1:
    sys.exit(f"{wanted} is not in the table")
row = rows[0]

kinds = [kind for kind in ("eqy", "sby") if os.path.isfile(os.path.join(settings, f"{wanted}.{kind}"))]
if len(kinds) != 1:
    sys.exit(f"{wanted} needs exactly one of {wanted}.eqy and {wanted}.sby in dv/mutants/proofs/")
kind = kinds[0]
job = open(os.path.join(settings, f"{wanted}.{kind}")).read()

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
module = os.path.splitext(os.path.basename(row["file"]))[0]
unit = row["file"].split("/")[1]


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


def sources(side):
    files = []
    for listing in dict.fromkeys(["rtl/pkg/pkg.f", "rtl/common/common.f", f"rtl/{unit}/{unit}.f"]):
        files += [name for name in expand(listing, side) if name not in files]
    return files


if kind == "eqy":
    open(path, "w").write("\n".join(text))
    top = module
    extra = []
    for entry in job.split("\n"):
        if entry.startswith("top "):
            top = entry.split()[1]
        else:
            extra.append(entry)
    wrapper = []
    if os.path.isfile(os.path.join(settings, f"{wanted}.sv")):
        shutil.copy(os.path.join(settings, f"{wanted}.sv"), folder)
        wrapper = [f"{wanted}.sv"]
    with open(os.path.join(folder, f"{wanted}.eqy"), "w") as config:
        for side in ("gold", "gate"):
            config.write(f"[{side}]\n")
            config.write(f"read_slang -D SYNTHESIS {' '.join(sources(side) + wrapper)} --top {top}\n")
            config.write(f"prep -top {top}\n")
            config.write("flatten\n")
            config.write("async2sync\n")
            config.write(f"sim -clock clk -resetn rst_ni -rstlen 1 -n 1 -w {top}\n\n")
        config.write("\n".join(extra))
else:
    # the gate's module is renamed, the modules it instantiates stay the gold ones
    renamed, count = re.subn(rf"^(\s*module\s+){module}\b", rf"\g<1>{module}_mutant", "\n".join(text),
                             count=1, flags=re.M)
    if count != 1:
        sys.exit(f"no module {module} in {row['file']}")
    open(path, "w").write(renamed)
    miter = os.path.join(settings, f"{wanted}.sv")
    if not os.path.isfile(miter):
        sys.exit(f"no miter {wanted}.sv in dv/mutants/proofs/")
    shutil.copy(miter, folder)
    files = [os.path.join(folder, name) for name in sources("gold")]
    files += [path, os.path.join(folder, f"{wanted}.sv")]
    open(os.path.join(folder, "sources.f"), "w").write("\n".join(files) + "\n")

    listed = re.search(r"^\[files\]\n(.*?)(?=^\[|\Z)", job, re.M | re.S)
    for name in (listed.group(1).split() if listed else []):
        if name != "sources.f":
            if not os.path.isfile(os.path.join(settings, name)):
                sys.exit(f"{wanted}.sby lists {name}, which is not in dv/mutants/proofs/")
            shutil.copy(os.path.join(settings, name), folder)
    open(os.path.join(folder, f"{wanted}.sby"), "w").write(job)
print(kind)
PYTHON
  )

  if [[ -z $kind ]]; then
    outcome=error
    detail=$(tail -n 1 "$folder/setup.log" | cut -c 1-100)
  else
    if [[ $kind == eqy ]]; then
      command=(eqy -f -j "$proof_jobs" -d work "$id.eqy")
    else
      command=(sby -f -j "$proof_jobs" --prefix work "$id.sby")
    fi
    (cd "$folder" && timeout "$proof_timeout" "${command[@]}") > "$folder/$kind.log" 2>&1 < /dev/null
    result=$?

    passed=$(grep -c 'DONE (PASS, rc=0)' "$folder/$kind.log")
    failed=$(grep -c -E 'DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)' "$folder/$kind.log")
    if ((result == 124)); then
      outcome=timeout
      detail="$kind ran past $proof_timeout s"
    elif ((result == 0 && passed > 0 && failed == 0)); then
      outcome=proved
      if [[ $kind == eqy ]]; then
        detail="eqy: $(grep -c 'Successfully proved equivalence of partition' "$folder/eqy.log") partitions equal"
      else
        detail="sby: $passed tasks passed"
      fi
    else
      outcome=not-proved
      detail=$(grep -m 1 -E 'Failed to prove|DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)|ERROR|Error' "$folder/$kind.log" \
        | sed -e 's/^[A-Z]*  *[0-9:]* //' -e 's/^\[work\] //' | cut -c 1-100)
      detail=${detail:-"$kind exit status $result"}
    fi
  fi

  echo "$outcome" > "$folder/outcome"
  echo "$detail" > "$folder/detail"
  echo $((SECONDS - started)) > "$folder/seconds"
  printf 'mutants: proof of %s %s after %d s\n' "$id" "$outcome" $((SECONDS - started))
  [[ $outcome == proved ]] || status=1
done

exit $status
