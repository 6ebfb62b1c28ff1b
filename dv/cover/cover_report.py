#!/usr/bin/env python3
# =============================================================================
# cover_report.py
# Merges coverage data and checks the figures
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ["common", "cons", "dma", "enc", "regs", "rrec", "scl", "search", "top", "pkg"]
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
HEADER = "# SystemC::Coverage-3"


class CoverError(Exception):
    pass


# =============================================================================
# Coverage data
# =============================================================================

def parse_dat(path, points):
    """Adds each point of one file to points, keyed without the hierarchy."""
    text = Path(path).read_text()
    lines = text.splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CoverError(f"{path}:{number}: cannot parse line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise CoverError(f"{path}:{number}: point without {key}")
        kind = fields["t"]
        if kind in ("line", "branch"):
            key = (kind, fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        elif kind == "user":
            key = (kind, fields["f"], fields.get("page", ""), fields.get("o", ""))
        elif kind == "covergroup":
            hier = fields.get("h", "").split(".")
            key = (kind, fields["f"], fields.get("page", ""), ".".join(hier[-3:]))
        else:
            continue
        entry = points.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += int(match.group(2))
        entry["lines"] |= expand_lines(fields.get("S", ""), int(fields["l"]))


def expand_lines(text, first):
    if not text:
        return {first}
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def unit_of(path):
    parts = Path(path).parts
    if len(parts) < 3 or parts[0] != "rtl" or parts[1] not in UNITS:
        return None
    return parts[1]


# =============================================================================
# Exclusions
# =============================================================================

def read_exclusions(path):
    """Each entry: file | line, branch or function | text or name | reason."""
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        words = fields[1].split() if len(fields) == 4 else [""]
        unmeasured = words[0] == "unmeasured" and len(words) == 2
        kind, _, arm = words[-1].partition(":")
        if kind not in ("line", "branch", "function") or (arm and kind != "branch") or not all(fields):
            raise CoverError(f"{path}:{number}: expected 'file | [unmeasured] line, branch[:arm] or function | text | reason'")
        if len(words) != (2 if unmeasured else 1):
            raise CoverError(f"{path}:{number}: unknown kind '{fields[1]}'")
        entry = {"file": fields[0], "kind": kind, "arm": arm, "text": fields[2], "reason": fields[3],
                 "unmeasured": unmeasured, "where": f"{path}:{number}", "used": 0, "lines": set()}
        if entry["kind"] == "function":
            entry["lines"] = function_lines(entry)
        entries.append(entry)
    return entries


def function_lines(entry):
    """Line numbers of one function, from its header to endfunction."""
    lines = Path(entry["file"]).read_text().splitlines()
    header = re.compile(r"\bfunction\b.*\b" + re.escape(entry["text"]) + r"\s*\(")
    starts = [i for i, text in enumerate(lines) if header.search(text)]
    if len(starts) != 1:
        raise CoverError(f"{entry['where']}: {len(starts)} functions named {entry['text']}")
    for end in range(starts[0], len(lines)):
        if re.search(r"\bendfunction\b", lines[end]):
            return set(range(starts[0] + 1, end + 2))
    raise CoverError(f"{entry['where']}: function {entry['text']} has no endfunction")


def source_line(cache, path, number):
    if path not in cache:
        cache[path] = Path(path).read_text().splitlines()
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


# =============================================================================
# Cover points expected from the bind modules
# =============================================================================

def expected_points(files):
    """Cover property labels and covergroup bins written in the bind modules."""
    expected = set()
    for path in files:
        group = point = None
        bins = defaultdict(list)
        for line in Path(path).read_text().splitlines():
            code = line.split("//")[0]
            match = re.match(r"\s*covergroup\s+(\w+)", code)
            if match:
                group = match.group(1)
            match = re.match(r"\s*(\w+)\s*:\s*coverpoint\b", code)
            if match:
                point = match.group(1)
            for name in re.findall(r"\bbins\s+(\w+)", code):
                bins[(group, point)].append(name)
                expected.add(("covergroup", f"{group}.{point}.{name}"))
            match = re.match(r"\s*(\w+)\s*:\s*cross\s+(\w+)\s*,\s*(\w+)\s*;", code)
            if match:
                for first in bins[(group, match.group(2))]:
                    for second in bins[(group, match.group(3))]:
                        expected.add(("covergroup", f"{group}.{match.group(1)}.{first}_x_{second}"))
        code = "\n".join(line.split("//")[0] for line in Path(path).read_text().splitlines())
        for name in re.findall(r"(\w+)\s*:\s*cover\s+property\b", code):
            expected.add(("user", name))
    return expected


# =============================================================================
# Report
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--binds", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("dats", nargs="+")
    args = parser.parse_args()

    points = {}
    for path in args.dats:
        if not Path(path).is_file():
            raise CoverError(f"{path}: coverage data file is missing")
        parse_dat(path, points)
    exclusions = read_exclusions(args.exclusions)
    binds = args.binds.split()
    if not binds:
        raise CoverError("no bind module with cover points was given")

    # lines and branch arms of rtl/
    cache = {}
    line_hits = defaultdict(int)
    line_excluded = set()
    branches = {}
    for key, entry in points.items():
        kind, path = key[0], key[1]
        if kind not in ("line", "branch") or unit_of(path) is None:
            continue
        for number in entry["lines"]:
            line_hits[(path, number)] += entry["count"]
        if key[4] in BRANCH_ARMS:
            branches[key] = entry["count"]

    def excluded(kind, path, number, arm=""):
        text = source_line(cache, path, number)
        for rule in exclusions:
            if rule["file"] != path:
                continue
            if rule["kind"] == "function" and number in rule["lines"]:
                return rule
            if rule["kind"] == kind and rule["text"] in text and rule["arm"] in ("", arm):
                return rule
        return None

    # An unreachable point that was hit disproves its exclusion. A point that
    # the simulator does not count may show hits from its neighbours.
    unmeasured = [0, 0]
    for (path, number), count in line_hits.items():
        rule = excluded("line", path, number)
        if rule:
            if count and not rule["unmeasured"]:
                raise CoverError(f"{rule['where']}: excluded line {path}:{number} was hit {count} times")
            rule["used"] += 1
            unmeasured[0] += rule["unmeasured"]
            line_excluded.add((path, number))
    branch_excluded = set()
    for key, count in branches.items():
        rule = excluded("branch", key[1], key[2], key[4])
        if rule:
            if count and not rule["unmeasured"]:
                raise CoverError(f"{rule['where']}: excluded branch {key[1]}:{key[2]} ({key[4]}) "
                                 f"was hit {count} times")
            rule["used"] += 1
            unmeasured[1] += rule["unmeasured"]
            branch_excluded.add(key)
    for rule in exclusions:
        if not rule["used"]:
            raise CoverError(f"{rule['where']}: exclusion matches no point of {rule['file']}")

    totals = {unit: [0, 0, 0, 0] for unit in UNITS}
    uncovered = []
    for (path, number), count in sorted(line_hits.items()):
        if (path, number) in line_excluded:
            continue
        figures = totals[unit_of(path)]
        figures[1] += 1
        if count:
            figures[0] += 1
        else:
            uncovered.append(f"{path}:{number}: line: {source_line(cache, path, number).strip()}")
    for key, count in sorted(branches.items()):
        if key in branch_excluded:
            continue
        figures = totals[unit_of(key[1])]
        figures[3] += 1
        if count:
            figures[2] += 1
        else:
            text = source_line(cache, key[1], key[2]).strip()
            uncovered.append(f"{key[1]}:{key[2]}: branch {key[4]}: {text}")
    Path(args.uncovered).write_text("".join(line + "\n" for line in uncovered))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    def figure(hit, total):
        return f"{hit:>7} / {total:<5} " + (f"{percent(hit, total):6.1f}%" if total else "      -")

    # The package holds types, constants and functions only, which are
    # counted where they are called.
    print(f"{'Unit':<8} {'Lines':>15} {'':>7} {'Branches':>15} {'':>7}")
    for unit in UNITS:
        lhit, ltotal, bhit, btotal = totals[unit]
        if ltotal == 0 and unit != "pkg":
            raise CoverError(f"unit {unit}: no coverage points in rtl/{unit}")
        print(f"{unit:<8} {figure(lhit, ltotal)} {figure(bhit, btotal)}")
    lhit, ltotal, bhit, btotal = (sum(totals[u][i] for u in UNITS) for i in range(4))
    line_percent, branch_percent = percent(lhit, ltotal), percent(bhit, btotal)
    print(f"{'total':<8} {figure(lhit, ltotal)} {figure(bhit, btotal)}")
    print(f"excluded as unreachable: {len(line_excluded) - unmeasured[0]} lines and "
          f"{len(branch_excluded) - unmeasured[1]} branch arms")
    print(f"not counted by the simulator: {unmeasured[0]} lines and {unmeasured[1]} branch arms")
    print(f"entries: {len(exclusions)} in {args.exclusions}")
    print(f"uncovered lines and branch arms: {len(uncovered)}, listed in {args.uncovered}")

    # cover points
    bind_files = {str(Path(path)) for path in binds}
    seen = defaultdict(int)
    for key, entry in points.items():
        if key[0] in ("user", "covergroup") and str(Path(key[1])) in bind_files:
            seen[(key[0], key[3])] += entry["count"]
    expected = expected_points(binds)
    missing = sorted(name for kind, name in expected if (kind, name) not in seen)
    unexpected = sorted(name for kind, name in seen if (kind, name) not in expected)
    if unexpected:
        raise CoverError(f"cover points in the data but not in the bind modules: {', '.join(unexpected)}")
    zero = sorted(name for (kind, name), count in seen.items() if count == 0)
    print(f"cover points: {len(expected)}, {len(expected) - len(zero) - len(missing)} hit")
    for name in missing:
        print(f"  MISSING {name} (in the bind modules, not in the data)")
    for name in zero:
        print(f"  NO HIT  {name}")

    failed = []
    if line_percent < args.min:
        failed.append(f"line coverage {line_percent:.1f}% is below {args.min:g}%")
    if branch_percent < args.min:
        failed.append(f"branch coverage {branch_percent:.1f}% is below {args.min:g}%")
    if missing:
        failed.append(f"{len(missing)} cover points missing from the data")
    if zero:
        failed.append(f"{len(zero)} cover points without a hit")
    for reason in failed:
        print(f"coverage: FAIL, {reason}")
    if failed:
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverError, OSError, ValueError) as error:
        print(f"coverage: FAIL, {error}")
        sys.exit(1)
