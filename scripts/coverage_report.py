#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the cover points of the test plan."""

import argparse
import collections
import pathlib
import re
import sys

ASSERTION_MACROS = ("`PCR_ASSERT", "`PCR_COVER")
CONDITIONAL = re.compile(r"^\s*`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")
FUNCTION = re.compile(r"^\s*function\b[^(;]*?(\w+)\s*[(;]")
PARAMETER = ("localparam", "parameter")


class ReportError(Exception):
    pass


def read_points(path):
    """Coverage points of one file as (fields, count)."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: not a coverage file")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "f" not in fields and "page" not in fields:
            raise ReportError(f"{path}:{number}: point without file or page")
        points.append((fields, int(match.group(2))))
    return points


def statement_lines(fields):
    spec = fields.get("S")
    if not spec:
        return []
    lines = []
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def excluded_lines(source):
    """Lines of checker code: `ifndef SYNTHESIS blocks and assertion macro calls."""
    excluded = set()
    stack = []
    depth = 0
    for number, text in enumerate(source, start=1):
        match = CONDITIONAL.match(text)
        if match:
            word, name = match.groups()
            if word in ("ifdef", "ifndef"):
                stack.append(word == "ifndef" and name == "SYNTHESIS")
            elif word in ("else", "elsif") and stack:
                stack[-1] = False
            elif word == "endif" and stack:
                stack.pop()
            continue
        if any(stack):
            excluded.add(number)
        elif depth > 0 or text.strip().startswith(ASSERTION_MACROS):
            excluded.add(number)
            depth = max(0, depth + text.count("(") - text.count(")"))
    if stack:
        raise ReportError("unbalanced conditional compilation")
    return excluded


def elaboration_functions(sources):
    """Lines of functions that are only called to compute parameters.

    Such a function runs during elaboration, and its points can never count in a run.
    """
    functions = {}
    for source, lines in sources.items():
        start = None
        for number, text in enumerate(lines, start=1):
            match = FUNCTION.match(text)
            if match:
                start, name = number, match.group(1)
            elif start and text.strip().startswith("endfunction"):
                functions[(source, name)] = (start, number)
                start = None

    def enclosing(source, number):
        for (where, name), (first, last) in functions.items():
            if where == source and first <= number <= last:
                return (where, name)
        return None

    def in_parameter(lines, number):
        first = number
        while first > 1 and number - first < 8:
            previous = lines[first - 2].strip()
            ends = re.search(r"(;|\bbegin\b.*|\bend\b.*)$", previous)
            if not previous or previous.startswith("//") or ends:
                break
            first -= 1
        return lines[first - 1].strip().startswith(PARAMETER)

    # calls resolve to the function of the same file, else to the package's
    callers = {key: set() for key in functions}
    names = {name for _, name in functions}
    for source, lines in sources.items():
        for number, text in enumerate(lines, start=1):
            if FUNCTION.match(text):
                continue
            for name in names:
                if not re.search(rf"\b{name}\s*\(", text):
                    continue
                targets = [key for key in functions if key == (source, name)]
                targets = targets or [key for key in functions if key[1] == name]
                caller = enclosing(source, number)
                if caller is None:
                    caller = "parameter" if in_parameter(lines, number) else "logic"
                for target in targets:
                    callers[target].add(caller)

    # elaboration-only: every caller is a parameter or another such function
    elaboration = {key for key, found in callers.items() if found and "logic" not in found}
    changed = True
    while changed:
        changed = False
        for key in list(elaboration):
            if any(caller != "parameter" and caller not in elaboration for caller in callers[key]):
                elaboration.discard(key)
                changed = True

    excluded = collections.defaultdict(set)
    for key in elaboration:
        first, last = functions[key]
        excluded[key[0]].update(range(first, last + 1))
    return excluded


def list_tables(plan_text, title):
    """Rows of the list-table with the given title, each a list of cell texts."""
    lines = plan_text.splitlines()
    for index, line in enumerate(lines):
        if line.strip() != f".. list-table:: {title}":
            continue
        rows = []
        for row_line in lines[index + 1:]:
            if row_line.strip() == "" or row_line.startswith("   :"):
                continue
            if not row_line.startswith("   "):
                break
            stripped = row_line.strip()
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
            elif stripped.startswith("- "):
                rows[-1].append(stripped[2:])
            elif rows:
                rows[-1][-1] += " " + stripped
        if len(rows) < 2:
            raise ReportError(f"table '{title}' has no rows")
        return rows[1:]
    raise ReportError(f"no table '{title}' in the plan")


def literal(cell):
    match = re.fullmatch(r"``(.+?)``", cell.strip())
    if not match:
        raise ReportError(f"expected a literal, found: {cell}")
    return match.group(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--plan", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--line-target", type=float, required=True)
    parser.add_argument("--branch-target", type=float, required=True)
    parser.add_argument("--holes", help="file to receive every uncovered line and branch")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    plan_text = pathlib.Path(args.plan).read_text(encoding="utf-8")
    cover_rows = list_tables(plan_text, "Cover points")
    exclusion_rows = list_tables(plan_text, "Exclusions")

    # merge every run, points keyed without their instance
    code = collections.Counter()
    code_lines = {}
    bins = collections.Counter()
    missing_runs = []
    for path in args.data:
        if not pathlib.Path(path).is_file():
            missing_runs.append(path)
            continue
        for fields, count in read_points(path):
            page = fields.get("page", "")
            if page.startswith("v_covergroup/"):
                bins[fields["h"]] += count
                continue
            source = fields.get("f", "")
            if not source.startswith(args.rtl.rstrip("/") + "/"):
                continue
            kind = fields.get("t")
            if kind not in ("line", "branch"):
                continue
            key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""), kind)
            code[key] += count
            code_lines[key] = statement_lines(fields)

    if not code:
        raise ReportError("no line or branch point of the RTL in the coverage files")

    # exclusions: checker code as a class, listed lines with a reason
    sources = {}
    for path in sorted(pathlib.Path(args.rtl).glob("*.sv*")):
        sources[str(path)] = path.read_text(encoding="utf-8").splitlines()
    missing = {key[0] for key in code} - set(sources)
    if missing:
        raise ReportError(f"no source for {', '.join(sorted(missing))}")
    excluded = {source: excluded_lines(lines) for source, lines in sources.items()}
    for source, lines in elaboration_functions(sources).items():
        excluded[source] |= lines
    for row in exclusion_rows:
        if len(row) < 3 or not row[2].strip():
            raise ReportError(f"exclusion without a reason: {row}")
        source = args.rtl.rstrip("/") + "/" + literal(row[0])
        text = literal(row[1])
        if source not in sources:
            raise ReportError(f"exclusion names {source}, which has no coverage point")
        lines = sources[source]
        found = [n for n, line in enumerate(lines, start=1) if line.strip() == text]
        if len(found) != 1:
            raise ReportError(f"exclusion '{text}' matches {len(found)} lines of {source}")
        last = found[0]
        # a function header excludes the function
        if FUNCTION.match(lines[last - 1]):
            while last < len(lines) and not lines[last - 1].strip().startswith("endfunction"):
                last += 1
        excluded[source].update(range(found[0], last + 1))

    # figures per unit
    lines_hit = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for key, count in code.items():
        source, line, column, comment, kind = key
        if line in excluded[source]:
            continue
        for statement in code_lines[key] or ([] if comment != "block" else [line]):
            if statement in excluded[source]:
                continue
            lines_hit[source][statement] = lines_hit[source].get(statement, False) or count > 0
        if kind == "branch" or comment not in ("block", ""):
            branches[source][(line, column, comment)] = count > 0

    rows = []
    holes = []
    totals = [0, 0, 0, 0]
    for source in sorted(set(lines_hit) | set(branches)):
        line_values = lines_hit[source]
        branch_values = branches[source]
        figures = (sum(line_values.values()), len(line_values),
                   sum(branch_values.values()), len(branch_values))
        totals = [total + value for total, value in zip(totals, figures)]
        rows.append((pathlib.Path(source).stem, *figures))
        for line in sorted(n for n, hit in line_values.items() if not hit):
            holes.append(f"{source}:{line}: line: {sources[source][line - 1].strip()}")
        for line, column, comment in sorted(k for k, hit in branch_values.items() if not hit):
            holes.append(f"{source}:{line}: branch {comment}: {sources[source][line - 1].strip()}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<22} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    for unit, line_hit, line_total, branch_hit, branch_total in rows + [("total", *totals)]:
        print(f"{unit:<22} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):6.1f}%"
              f" {branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f}%")
    if args.holes:
        pathlib.Path(args.holes).write_text("".join(hole + "\n" for hole in holes), encoding="utf-8")

    failures = [f"{path}: missing, its run wrote no coverage" for path in missing_runs]
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    if line_figure < args.line_target:
        failures.append(f"line coverage {line_figure:.1f} % is below {args.line_target:g} %")
    if branch_figure < args.branch_target:
        failures.append(f"branch coverage {branch_figure:.1f} % is below {args.branch_target:g} %")

    # cover points: every bin of a listed coverpoint or cross needs a hit
    listed = set()
    print()
    for row in cover_rows:
        name = literal(row[0])
        listed.add(name)
        point_bins = {h: count for h, count in bins.items() if h.startswith(name + ".")}
        if not point_bins:
            failures.append(f"cover point {name} has no data")
            continue
        missing = sorted(h[len(name) + 1:] for h, count in point_bins.items() if count == 0)
        hit = len(point_bins) - len(missing)
        print(f"{name:<36} {hit:>3}/{len(point_bins):<3} bins hit")
        if missing:
            failures.append(f"cover point {name} has no hit in {', '.join(missing)}")
    unlisted = sorted({".".join(h.split(".")[:2]) for h in bins} - listed)
    if unlisted:
        failures.append(f"cover points missing from the plan: {', '.join(unlisted)}")

    for failure in failures:
        print(f"error: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, UnicodeDecodeError, ValueError, KeyError) as error:
        print(f"error: {error}", file=sys.stderr)
        sys.exit(2)
