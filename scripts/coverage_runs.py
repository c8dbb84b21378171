#!/usr/bin/env python3
"""Pick the coverage data of the test runs, and the runs that must be repeated for it."""

import argparse
import pathlib
import re
import sys

DATA = re.compile(r"\+verilator\+coverage\+file\+(\S+)")


def known_names(path):
    names = set()
    for line in pathlib.Path(path).read_text(encoding="utf-8").splitlines():
        fields = line.split(None, 1)
        if fields and not fields[0].startswith("#"):
            names.add(fields[0])
    return names


def passed(result, binary):
    """True when the run's result is newer than its binary and every test in it passed."""
    if not result.is_file() or result.stat().st_mtime < binary.stat().st_mtime:
        return False
    lines = [line for line in result.read_text(encoding="utf-8").splitlines() if line.strip()]
    return bool(lines) and all(line.split("\t", 1)[-1].startswith("ok") for line in lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("plan", help="test plan of make test")
    parser.add_argument("known", help="list of known failures")
    parser.add_argument("logs", help="result folder of make test")
    parser.add_argument("output", help="folder for the plan of repeated runs and the data list")
    args = parser.parse_args()

    known = known_names(args.known)
    logs = pathlib.Path(args.logs)
    output = pathlib.Path(args.output)
    data_files = []
    repeat = []
    left_out = []
    for line in pathlib.Path(args.plan).read_text(encoding="utf-8").splitlines():
        if not line.strip():
            continue
        run, expected, command = line.split("\t")
        match = DATA.search(command)
        if not match:
            continue

        # a run with a known failure in it stays out whole
        tests = expected.split() if expected != "-" else []
        if run in known or any(f"{run}.{test}" in known for test in tests):
            left_out.append(run)
            continue

        data = pathlib.Path(match.group(1))
        binary = pathlib.Path(command.split()[0])
        data_files.append(str(data))
        if not binary.is_file():
            raise SystemExit(f"error: {binary} is missing, its build failed")
        fresh = data.is_file() and data.stat().st_mtime >= binary.stat().st_mtime
        if not (fresh and passed(logs / f"{run}.result", binary)):
            data.unlink(missing_ok=True)
            repeat.append(line)

    if not data_files:
        raise SystemExit("error: the test plan has no run that writes coverage")
    output.mkdir(parents=True, exist_ok=True)
    (output / "plan.tsv").write_text("".join(line + "\n" for line in repeat), encoding="utf-8")
    (output / "known.txt").write_text("# every repeated run must pass\n", encoding="utf-8")
    (output / "data.txt").write_text("".join(path + "\n" for path in data_files), encoding="utf-8")
    print(f"{len(data_files)} runs under coverage, {len(data_files) - len(repeat)} of them from the"
          f" last make test, {len(repeat)} to run")
    for run in left_out:
        print(f"left out as a known failure: {run}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        sys.exit(2)
