#!/usr/bin/env python3
"""Summarize a synthesis run, and fail when one of its reports is missing or incomplete."""

import argparse
import collections
import pathlib
import re
import sys

SEQUENTIAL_CELL = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF|ICG)")


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{name} is missing")
    return path.read_text(errors="replace")


def number(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"{name}: no line matches {pattern!r}")
    return float(match.group(1))


def parse_log(text, fail_codes, estimate_code, relaxed_code):
    lines = text.splitlines()
    problems = [line for line in lines if line.startswith("ERROR")]
    problems += [line for line in lines for code in fail_codes if f"[{code}]" in line]
    estimate = None
    if estimate_code:
        matches = [line for line in lines if f"[{estimate_code}]" in line]
        if not matches:
            raise ReportError(f"synth.log: the closing estimate ({estimate_code}) is missing")
        estimate = matches[-1].split("] ", 1)[-1]
    relaxed = [line.split("] ", 1)[-1] for line in lines if relaxed_code and f"[{relaxed_code}]" in line]
    return problems, estimate, relaxed


def parse_results(text):
    results = {
        "cells": number(text, r"^cells (\d+)", "results.rpt"),
        "registers": number(text, r"^registers (\d+)", "results.rpt"),
        "area": number(text, r"^area ([0-9.]+)", "results.rpt"),
        "cpu_s": number(text, r"^cpu ([0-9.]+) s", "results.rpt"),
        "memory_mb": number(text, r"^peak memory ([0-9.]+) MB", "results.rpt"),
    }
    worst = re.search(r"^worst slack (\S+)", text, re.MULTILINE)
    total = re.search(r"^total negative slack (\S+)", text, re.MULTILINE)
    if not worst or not total:
        raise ReportError("results.rpt: slack lines are missing")
    if worst.group(1) == "none":
        raise ReportError("results.rpt: no path was timed")
    results["worst_slack"] = float(worst.group(1))
    results["total_negative_slack"] = float(total.group(1))
    return results


def parse_paths(text):
    """Return one entry per endpoint: start, end, slack and logic depth."""
    paths = []
    blocks = re.split(r"^(?=Endpoint )", text, flags=re.MULTILINE)
    for block in blocks:
        if not block.startswith("Endpoint "):
            continue
        head = re.match(r"Endpoint (\S+), slack (\S+)", block)
        start = re.search(r"^Startpoint (\S+),", block, re.MULTILINE)
        slack = re.search(r"^\s+(-?[0-9.]+)\s+slack", block, re.MULTILINE)
        arrival = re.search(r"^\s+([0-9.]+)\s+arrival at", block, re.MULTILINE)
        if not (head and start and slack and arrival):
            raise ReportError(f"paths.rpt: cannot read the path to {block.split()[1]}")
        # the clock-to-output arc of the launching register is no logic level
        arcs = re.findall(r"^.*\S+/(\S+) -> \S+ \((\S+)\) \S+$", block, re.MULTILINE)
        cells = [cell for pin, cell in arcs if pin not in ("CLK", "CK")]
        paths.append(
            {
                "end": head.group(1),
                "start": start.group(1),
                "slack": float(slack.group(1)),
                "arrival": float(arrival.group(1)),
                "depth": len(cells),
            }
        )
    if not paths:
        raise ReportError("paths.rpt: no path is reported")
    return paths


def parse_failing_ends(text, none_line):
    ends = []
    lines = [line for line in text.splitlines() if line.strip()]
    if none_line and [line.strip() for line in lines] == [none_line]:
        return ends
    for line in lines:
        match = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", line)
        if not match:
            raise ReportError(f"failing_ends.rpt: unread line {line!r}")
        ends.append((match.group(1), float(match.group(2)), match.group(3)))
    return ends


def parse_cells(text):
    total = re.search(r"^\s+(\d+)\s+([0-9.]+) cells$", text, re.MULTILINE)
    if not total:
        raise ReportError("cells.rpt: the total line is missing")
    usage = {}
    for match in re.finditer(r"^\s+(\d+)\s+([0-9.]+)\s+(\S+_ASAP7\S*)$", text, re.MULTILINE):
        usage[match.group(3)] = usage.get(match.group(3), 0) + int(match.group(1))
    if not usage:
        raise ReportError("cells.rpt: no cell lines")
    flops = sum(count for cell, count in usage.items() if SEQUENTIAL_CELL.match(cell))
    return int(total.group(1)), float(total.group(2)), flops


def operator_findings(read_text, estimate_text):
    """Products, quotients and remainders on signals in the design as read."""
    findings = []
    if not re.search(r"^module ", read_text, re.MULTILINE):
        raise ReportError("read.v: no module in the design as read")
    # a read of an array at a signal index is written as index * stride +: width
    word_select = re.compile(r"\[[^\[\]]* \* \d+'[dh][0-9a-f]+ [+-]: \d+\]")
    for line_number, line in enumerate(read_text.splitlines(), 1):
        if not line.lstrip().startswith("assign "):
            continue
        if re.search(r" (\*\*?|/|%) ", word_select.sub("[word]", line)):
            findings.append(f"read.v:{line_number}: {line.strip()}")
    operators = re.search(r"^Operators that were built whole.*?$(.*)", estimate_text, re.MULTILINE | re.DOTALL)
    if operators:
        for line in operators.group(1).splitlines():
            if re.search(r"product|quotient|remainder", line):
                findings.append(f"estimate.rpt: {line.strip()}")
    return findings


def group_of(name):
    """First two instance levels of a flattened register or port name."""
    name = name.split("/")[0]
    parts = re.split(r"\.(?![^\[]*\])", name)
    if len(parts) == 1:
        return "top" if "$" in name else "ports"
    instance = [part for part in parts[:-1] if not part.startswith("g_")]
    return ".".join(instance[:2]) if instance else parts[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--paths", type=int, default=10, help="worst paths to print")
    parser.add_argument("--require-met", action="store_true", help="fail when setup slack is negative")
    parser.add_argument("--fail-code", action="append", default=[], help="log message code that fails the run")
    parser.add_argument("--estimate-code", help="log message code of the closing layout estimate")
    parser.add_argument("--relaxed-code", help="log message code of a clock that was out of reach")
    parser.add_argument("--no-failing-line", help="sole line of the failing endpoint report when none fails")
    options = parser.parse_args()
    folder = options.folder

    lines = []
    failures = []
    try:
        problems, estimate_line, relaxed = parse_log(
            read(folder, "synth.log"), options.fail_code, options.estimate_code, options.relaxed_code
        )
        results = parse_results(read(folder, "results.rpt"))
        paths = parse_paths(read(folder, "paths.rpt"))
        failing = parse_failing_ends(read(folder, "failing_ends.rpt"), options.no_failing_line)
        cell_count, cell_area, flops = parse_cells(read(folder, "cells.rpt"))
        design_area = number(read(folder, "area.rpt"), r"^area ([0-9.]+)", "area.rpt")
        estimate = read(folder, "estimate.rpt")
        if not re.search(r"^Path from ", estimate, re.MULTILINE):
            raise ReportError("estimate.rpt: no path is reported")
        findings = operator_findings(read(folder, "read.v"), estimate)
        runtime = int(read(folder, "runtime_s").strip())
    except (ReportError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    if results["worst_slack"] < 0 and not failing:
        failures.append("failing_ends.rpt is empty although the worst slack is negative")
    if abs(cell_area - design_area) > 0.01 * max(design_area, 1):
        failures.append(f"cell area {cell_area} and design area {design_area} differ")
    if int(results["cells"]) != cell_count:
        failures.append(f"results.rpt counts {int(results['cells'])} cells, cells.rpt {cell_count}")
    if int(results["registers"]) != flops:
        failures.append(f"results.rpt counts {int(results['registers'])} registers, cells.rpt {flops} flip-flops")
    failures.extend(f"log: {line}" for line in problems)
    failures.extend(f"operator on signals: {finding}" for finding in findings)

    lines.append(f"runtime            {runtime} s (cpu {results['cpu_s']:.0f} s, peak memory {results['memory_mb']:.0f} MB)")
    lines.append(f"cells              {cell_count}")
    lines.append(f"flip-flops         {flops}")
    lines.append(f"area               {design_area:.1f} um2")
    lines.append(f"worst setup slack  {results['worst_slack']:.1f} ps (ideal clock, wires by fan-out)")
    lines.append(f"total neg. slack   {results['total_negative_slack']:.1f} ps")
    lines.append(f"failing endpoints  {len(failing)}{'+' if len(failing) >= 5000 else ''}")
    if estimate_line:
        lines.append(f"layout estimate    {estimate_line}")
    for line in relaxed:
        lines.append(f"clock out of reach {line}")
    lines.append(f"operator check     {'failed' if findings else 'no product, quotient or remainder on signals'}")

    if failing:
        groups = collections.defaultdict(list)
        for end, slack, start in failing:
            groups[(group_of(start), group_of(end))].append(slack)
        lines.append("")
        lines.append("failing path groups (start group -> end group: endpoints, worst slack)")
        for (start, end), slacks in sorted(groups.items(), key=lambda item: min(item[1])):
            lines.append(f"  {start} -> {end}: {len(slacks)}, {min(slacks):.1f} ps")

    lines.append("")
    lines.append(f"worst {min(options.paths, len(paths))} setup paths")
    lines.append(f"  {'slack':>8} {'depth':>5}  start -> end")
    for path in paths[: options.paths]:
        lines.append(f"  {path['slack']:8.1f} {path['depth']:5d}  {path['start']} -> {path['end']}")

    text = "\n".join(lines)
    print(text)
    (folder / "summary.txt").write_text(text + "\n")

    if options.require_met and results["worst_slack"] < 0:
        failures.append(f"setup slack is negative ({results['worst_slack']:.1f} ps)")
    for failure in failures:
        print(f"error: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
