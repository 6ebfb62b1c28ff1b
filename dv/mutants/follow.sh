#!/usr/bin/env bash
# =============================================================================
# follow.sh
# Move mutant rows with their lines after RTL edits
# =============================================================================
#
# Usage: dv/mutants/follow.sh [-w]
#
# Line numbers are carried from the table's last commit to the working tree
# through git diff, so the script gives the same table when run again. Rows
# drawn since that commit are looked up by their text. A row follows its line when edits above it moved it, or
# when only the spacing of the line changed. A row whose line was edited or
# removed is listed as gone, and stays in the table for the run to report.
# Without -w the moves are printed and the table is left as it is.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
write=0

while getopts "w" option; do
  case $option in
    w) write=1 ;;
    *) exit 2 ;;
  esac
done

cd "$root"
commit=$(git log -1 --format=%H -- dv/mutants/mutants.csv)

python3 - "$commit" "$write" << 'PYTHON'
import csv
import io
import re
import subprocess
import sys

commit, write = sys.argv[1], sys.argv[2] == "1"
table = "dv/mutants/mutants.csv"
text = open(table).read()
header = [line for line in text.split("\n") if line.startswith("#")]
body = "\n".join(line for line in text.split("\n") if line and not line.startswith("#"))
rows = list(csv.reader(io.StringIO(body)))
fields, rows = rows[0], rows[1:]
column = {name: index for index, name in enumerate(fields)}

committed = subprocess.run(["git", "show", f"{commit}:{table}"], capture_output=True, text=True,
                           check=True).stdout
committed = [line for line in committed.split("\n") if line and not line.startswith("#")]
origin = {row["id"]: int(row["line"]) for row in csv.DictReader(committed)}


def hunks(path):
    listing = subprocess.run(["git", "diff", "-U0", commit, "--", path],
                             capture_output=True, text=True, check=True).stdout
    found = []
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", listing, re.M):
        old_start, old_count, new_start, new_count = match.groups()
        found.append((int(old_start), int(old_count or 1), int(new_start), int(new_count or 1)))
    return found


def squash(line):
    return re.sub(r"\s+", "", line)


def place(text, count):
    """index in text after count characters that are not spaces"""
    seen = 0
    for index, character in enumerate(text):
        if seen == count:
            return index
        seen += not character.isspace()
    return len(text)


def respace(old, new, current):
    """new with the spacing of current, when current is old respaced"""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    start = place(current, len(squash(old[:prefix])))
    end = place(current, len(squash(old[: len(old) - suffix])))
    return current[:start] + new[prefix: len(new) - suffix] + current[end:]


moved = gone = 0
for row in rows:
    path, line = row[column["file"]], int(row[column["line"]])
    old, new = row[column["old"]], row[column["new"]]
    try:
        lines = open(path).read().split("\n")
    except OSError:
        print(f"{row[0]}: {path} is gone")
        gone += 1
        continue

    # the line's place in the working tree, or None when a hunk changed it
    target = origin.get(row[0])
    for old_start, old_count, new_start, new_count in hunks(path) if target else []:
        if old_count and old_start <= origin[row[0]] < old_start + old_count:
            target = None
            break
        if (old_count and old_start + old_count <= origin[row[0]]) or (not old_count and old_start < origin[row[0]]):
            target += new_count - old_count

    # an edited line that holds the same text with other spacing still counts
    if target is None and line <= len(lines) and lines[line - 1].strip() == old:
        target = line
    if target is None:
        near = [n + 1 for n, text in enumerate(lines) if squash(text) == squash(old)]
        target = near[0] if len(near) == 1 else None
    if target is None or target > len(lines) or squash(lines[target - 1]) != squash(old):
        print(f"{row[0]}: {path}:{line} is gone")
        gone += 1
        continue

    current = lines[target - 1].strip()
    if target != line or current != old:
        print(f"{row[0]}: {path}:{line} -> {target}" + ("" if current == old else ", spacing"))
        row[column["line"]] = str(target)
        row[column["new"]] = respace(old, new, current) if current != old else new
        row[column["old"]] = current
        moved += 1

print(f"follow: {moved} rows moved, {gone} gone, {len(rows) - moved - gone} in place")
if write and moved:
    output = io.StringIO()
    writer = csv.writer(output, lineterminator="\n")
    writer.writerow(fields)
    writer.writerows(rows)
    open(table, "w").write("\n".join(header) + "\n" + output.getvalue())
PYTHON
