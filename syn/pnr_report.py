#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# Per-layout results of the layout flow
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
    "util": "finish__design__instance__utilization",
}
TIMING_LINE = re.compile(r"^timing\s+(\w+)\s+(setup|hold)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(\d+)$")
COUNT_LINE = re.compile(r"^(nets|unrouted|opens)\s+(\d+)$")
ROUTE_METRICS = {
    "drc": "detailedroute__route__drc_errors",
    "antenna": "detailedroute__antenna__violating__nets",
}


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


# =============================================================================
# One layout
# =============================================================================


def layout_results(root, layout):
    base = Path("asap7") / layout / "base"
    result = {"layout": layout}

    metrics = json.loads(read(root / "logs" / base / "6_report.json"))
    for name, key in METRICS.items():
        if key not in metrics:
            raise ReportError(f"{layout}: no {key} in 6_report.json")
        result[name] = float(metrics[key])

    for line in read(root / "reports" / base / "6_signoff.rpt").splitlines():
        if not line.strip():
            continue
        timing = TIMING_LINE.match(line)
        count = COUNT_LINE.match(line)
        if timing:
            corner, check, worst, total, _ = timing.groups()
            result[f"{check}_{corner}"] = (float(worst), float(total))
        elif count:
            result[count.group(1)] = int(count.group(2))
        else:
            raise ReportError(f"{layout}: cannot parse sign-off line '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if f"{check}_{corner}" not in result:
                raise ReportError(f"{layout}: no {check} figure at corner {corner}")
    for name in ("nets", "unrouted", "opens"):
        if name not in result:
            raise ReportError(f"{layout}: no {name} count in 6_signoff.rpt")

    route = json.loads(read(root / "logs" / base / "5_2_route.json"))
    for name, key in ROUTE_METRICS.items():
        if key not in route:
            raise ReportError(f"{layout}: no {key} in 5_2_route.json")
        result[name] = int(route[key])

    # The equivalence step leaves proved, failed, or proved-x-dont-care with
    # the strict check's exit. The last counts only after no answer (exit 2).
    verdict = root / "equiv" / "result.txt"
    words = verdict.read_text().split() if verdict.is_file() else ["not run"]
    if words[0] == "proved-x-dont-care" and words[1:] != ["strict-exit", "2"]:
        words = ["failed", "retried", "after"] + words[1:]
    result["equiv"] = words[0] if words[0].startswith("proved") else " ".join(words)
    return result


def misses(result):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            worst, _ = result[f"{check}_{corner}"]
            if worst < 0:
                found.append(f"{check} slack {worst:.1f} ps at {corner}")
    if result["drc"] or result["antenna"]:
        found.append(f"{result['drc']} DRC violations, {result['antenna']} antenna nets")
    if result["unrouted"] or result["opens"]:
        found.append(f"{result['unrouted']} unrouted nets, {result['opens']} opens")
    if not result["equiv"].startswith("proved"):
        found.append(f"equivalence {result['equiv']}")
    return found


# =============================================================================
# Table
# =============================================================================


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py PNR_DIR LAYOUT..", file=sys.stderr)
        return 2
    root = Path(sys.argv[1])
    header = ("layout", "cells", "macros", "area um2", "util %",
              "WC setup WNS/TNS ps", "WC hold WNS/TNS ps",
              "BC setup WNS/TNS ps", "BC hold WNS/TNS ps", "DRC", "unrouted", "equivalence")
    rows = []
    problems = []
    for layout in sys.argv[2:]:
        try:
            result = layout_results(root / layout, layout)
        except (ReportError, ValueError) as error:
            problems.append(str(error))
            rows.append((layout, "no result") + ("",) * (len(header) - 2))
            continue
        row = [layout, f"{result['cells']:.0f}", f"{result['macros']:.0f}",
               f"{result['area']:.0f}", f"{100 * result['util']:.1f}"]
        for corner in CORNERS:
            for check in CHECKS:
                worst, total = result[f"{check}_{corner}"]
                row.append(f"{worst:.1f} / {total:.1f}")
        row += [str(result["drc"]), str(result["unrouted"]), result["equiv"]]
        rows.append(tuple(row))
        problems += [f"{layout}: {miss}" for miss in misses(result)]

    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(name.ljust(width) for name, width in zip(header, widths)))
    print(rule)
    for row in rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)))
    print(rule)

    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        return 1
    print("pnr: every layout routed, clean and proved")
    return 0


if __name__ == "__main__":
    sys.exit(main())
