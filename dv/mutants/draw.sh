#!/usr/bin/env bash
# =============================================================================
# draw.sh
# Draw RTL lines and faults for the mutant table
# =============================================================================
#
# Usage: dv/mutants/draw.sh [-c] [-r REV] [-p] [-n COUNT] [-s SEED] [-t TEST] FILE...
#
# Lines are drawn once with shuf from a fixed random source, half of them on
# control logic where the files allow it. With -c only the lines changed
# since the table was last committed are drawn, in the working tree, and
# every line of a file that git does not track yet. -r REV draws the lines
# changed since REV instead, for changes that reached the table in a merge
# before their rows were drawn. -p prints the rows and
# leaves the table as it is. Each drawn line gets the first
# fault of the operator list, taken in turn from the row's id, that applies
# to it. Rows are appended to mutants.csv. TEST defaults to the unit test of
# the file's folder at build 0 (rtl/dma/x.sv gives dma-b0).
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.csv
count=10
seed=shumen
test_name=
changed=0
base=
print_only=0

while getopts "cr:pn:s:t:" option; do
  case $option in
    c) changed=1 ;;
    r)
      changed=1
      base=$OPTARG
      ;;
    p) print_only=1 ;;
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    t) test_name=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if (($# == 0)); then
  echo "draw.sh: no RTL files given" >&2
  exit 2
fi

cd "$root"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

random_source() {
  openssl enc -aes-256-ctr -pass "pass:$seed" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# =============================================================================
# Candidate lines
# =============================================================================

# the lines that -c keeps, one number a line in $work/<n>.lines
table_commit=${base:-$(git log -1 --format=%H -- dv/mutants/mutants.csv)}
index=0
for file in "$@"; do
  index=$((index + 1))
  if ((changed == 0)); then
    seq 1 "$(wc -l < "$file")" > "$work/$index.lines"
  elif ! git ls-files --error-unmatch "$file" > /dev/null 2>&1; then
    seq 1 "$(wc -l < "$file")" > "$work/$index.lines"
  else
    git diff -U0 "$table_commit" -- "$file" \
      | sed -n 's/^@@ -[0-9,]* +\([0-9]*\)\(,\([0-9]*\)\)\? @@.*/\1 \3/p' \
      | awk '{ count = ($2 == "") ? 1 : $2; for (n = $1; n < $1 + count; n++) print n }' \
      > "$work/$index.lines"
  fi
done

# file<TAB>line<TAB>class for every line that holds logic, outside the
# assertion blocks
index=0
for file in "$@"; do
  index=$((index + 1))
  awk -v file="$file" -v keep="$work/$index.lines" '
    BEGIN { while ((getline entry < keep) > 0) kept[entry] = 1 }
    !(FNR in kept)       { if ($0 ~ /^`ifndef SYNTHESIS/) skip = 1; if ($0 ~ /^`endif/) skip = 0; next }
    /^`ifndef SYNTHESIS/ { skip = 1 }
    /^`endif/            { skip = 0; next }
    skip                 { next }
    {
      text = $0
      sub(/\/\/.*/, "", text)
      gsub(/^[ \t]+|[ \t]+$/, "", text)
      if (text == "") next
      if (text ~ /^(input|output|inout|logic|wire|reg|bit|int|parameter|localparam|typedef|import|module|endmodule|function|endfunction|task|endtask|genvar|end|begin|else|endcase|default:|`|\)|\);|\(|[a-z_]+_[te] [a-z_]+;)/ && text !~ /(<=|=|\?)/) next
      if (text ~ /^(module|endmodule|localparam|parameter|typedef|import|input|output|for )/) next
      if (text ~ /begin : g_/) next
      if (text !~ /(==|!=|&&|\|\||[^<>=!]=[^=]|<=|>=|[<>+&|?-]|[0-9]+.b[01])/) next
      class = (text ~ /(^if|^else if|case|valid|ready|state|_en|busy|done|full|empty|count|ptr|rst_ni|flush|kill|start|last)/) ? "control" : "data"
      printf "%s\t%d\t%s\n", file, NR, class
    }' "$file"
done > "$work/candidates"

grep -P '\tcontrol$' "$work/candidates" | shuf --random-source=<(random_source) > "$work/control" || true
grep -P '\tdata$' "$work/candidates" | shuf --random-source=<(random_source) > "$work/data" || true

# alternate control and data lines, then fill from whichever is left
# lines that no operator fits are passed over, so three times as many are kept
# head reads from a file, because a closed pipe would end the script under pipefail
paste -d '\n' "$work/control" "$work/data" | sed '/^$/d' > "$work/ordered"
head -n $((count * 3)) "$work/ordered" > "$work/drawn"

# =============================================================================
# Faults
# =============================================================================

# ids continue after the highest one, also when rows have left the table
next_id=$(grep -v '^#' "$table" | tail -n +2 | cut -d, -f1 | sed 's/^m0*//; s/^$/0/' | sort -n | tail -n 1)
next_id=$((${next_id:--1} + 1))
python3 - "$work/drawn" "$table" "$next_id" "$test_name" "$count" "$print_only" << 'PYTHON'
import csv
import re
import sys

drawn, table, next_id, test_name, count = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], int(sys.argv[5])
print_only = sys.argv[6] == "1"

# fixed operator list: (name, pattern, replacement)
operators = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("le-to-lt", r"(?<=\s)>=(?=\s)", ">"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("bit-flip", r"1'b([01])", None),
    ("const-plus-one", r"(?<![\w'])(\d+)(?![\w'])", None),
    ("invert-condition", r"\bif \((.*)\)(\s*begin)?\s*$", None),
    ("swap-ternary", r"\?\s*([^:?;]+?)\s*:\s*([^:?;]+?)\s*;", None),
    ("drop-reset", r"^(\s*)(\w+)\s*<=\s*'0;", None),
]


def mutate(text, index):
    name, pattern, replacement = operators[index]
    match = re.search(pattern, text)
    if not match:
        return None
    if name == "bit-flip":
        new = "1'b" + ("0" if match.group(1) == "1" else "1")
    elif name == "const-plus-one":
        new = str(int(match.group(1)) + 1)
    elif name == "invert-condition":
        new = "if (!(" + match.group(1) + "))" + (match.group(2) or "")
    elif name == "swap-ternary":
        new = "? " + match.group(2) + " : " + match.group(1) + ";"
    elif name == "drop-reset":
        new = match.group(1) + match.group(2) + " <= " + match.group(2) + ";"
    else:
        new = replacement
    return text[: match.start()] + new + text[match.end():]


rows = []
with open(drawn) as handle:
    for entry in handle:
        if len(rows) == count:
            break
        path, line, _ = entry.rstrip("\n").split("\t")
        old = open(path).read().split("\n")[int(line) - 1]
        for step in range(len(operators)):
            new = mutate(old, (next_id + step) % len(operators))
            if new is not None and new != old:
                break
        else:
            continue
        unit = path.split("/")[1] if path.startswith("rtl/") else "top"
        rows.append([f"m{next_id:03d}", path, line, old.strip(), new.strip(),
                     test_name or f"{unit}-b0"])
        next_id += 1

if not print_only:
    with open(table, "a", newline="") as handle:
        csv.writer(handle, lineterminator="\n").writerows(rows)
for row in rows:
    print(",".join(row))
PYTHON
