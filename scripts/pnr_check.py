#!/usr/bin/env python3
"""Pass check of one layout run, read from the reports that the flow's hooks write."""

import argparse
import re
import sys
from pathlib import Path

SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack\s+\((MET|VIOLATED)\)")


def read_figures(path, figures, problems):
    if not path.is_file():
        problems.append(f"missing {path}")
        return
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != 2:
            problems.append(f"{path}:{number}: cannot read '{line}'")
            continue
        figures[words[0]] = words[1]


def worst_path(path, problems):
    """Slack, start and end of the worst path in a report_checks report, which holds one
    path for each path group."""
    if not path.is_file():
        problems.append(f"missing {path}")
        return None
    paths = []
    start = end = None
    for line in path.read_text().splitlines():
        match = SLACK_LINE.match(line)
        if match:
            paths.append((float(match.group(1)), start, end))
            start = end = None
        elif "slack (" in line:
            problems.append(f"{path}: cannot read '{line.strip()}'")
        elif line.startswith("Startpoint:"):
            start = line.split(":", 1)[1].strip()
        elif line.startswith("Endpoint:"):
            end = line.split(":", 1)[1].strip()
    if not paths:
        problems.append(f"{path}: no slack line")
        return None
    return min(paths, key=lambda entry: entry[0])


def number(figures, name, problems, kind=float):
    if name not in figures:
        problems.append(f"figure {name} missing")
        return None
    try:
        return kind(figures[name])
    except ValueError:
        problems.append(f"figure {name} is not a number: {figures[name]}")
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", type=Path, help="report folder of the run")
    parser.add_argument("--runtime", type=Path, help="file holding the run time in seconds")
    parser.add_argument("--corners", default="WC BC",
                        help="corners whose setup and hold reports must exist")
    args = parser.parse_args()

    problems = []
    failures = []
    figures = {}
    read_figures(args.reports / "pcr_route_figures.txt", figures, problems)
    read_figures(args.reports / "pcr_figures.txt", figures, problems)

    if args.runtime and args.runtime.is_file():
        print(f"runtime            {args.runtime.read_text().strip()} s")

    cells = number(figures, "cells", problems, int)
    cell_area = number(figures, "cell_area_um2", problems)
    core_area = number(figures, "core_area_um2", problems)
    utilization = number(figures, "utilization", problems)
    if None not in (cells, cell_area, core_area, utilization):
        print(f"cells              {cells}")
        print(f"cell area          {cell_area:.1f} um2 in a core of {core_area:.1f} um2")
        print(f"utilization        {100 * utilization:.1f} %")

    routed = number(figures, "routed", problems, int)
    unrouted = number(figures, "unrouted_nets", problems, int)
    drc = number(figures, "router_drc", problems, int)
    if routed is not None and unrouted is not None:
        print(f"unrouted nets      {unrouted}")
        if routed != 1 or unrouted != 0:
            failures.append(f"{unrouted} nets without a wire, routed flag {routed}")
    if drc is not None:
        print(f"router DRC         {drc}")
        if drc != 0:
            failures.append(f"{drc} router DRC violations")

    corners = args.corners.split()
    if not corners:
        problems.append("no corner given")
    for check in ("setup", "hold"):
        for corner in corners:
            result = worst_path(args.reports / f"pcr_{check}_{corner}.rpt", problems)
            if result is None:
                continue
            slack, start, end = result
            print(f"{check} slack {corner:3}    {slack:+.1f} ps")
            if slack < 0:
                failures.append(f"{check} slack {slack:+.1f} ps at {corner}: {start} -> {end}")

    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    for failure in failures:
        print(f"failed: {failure}", file=sys.stderr)
    if problems or failures:
        return 1
    print("layout passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
