#!/usr/bin/env python3

import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
from jobslots import Slots  # noqa: E402
from mutant_draw import read_table  # noqa: E402

FAILURE = re.compile(r"^(TEST \S+ FAILED|%Error|ERROR)", re.M)
KEPT_LINES = 2000
WAIVED = "waived"
PROOF = "eqy:"
EQUIVALENT = "equivalent"
PROOF_LIMIT = 1800
MAX_WAIVERS = 2


def stop(process, reasons, reason):
    reasons.append(reason)
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def make(copy, *targets):
    return subprocess.run(["make", "-s", "--no-print-directory", "-C", str(copy), "BUILD=build",
                           *targets], capture_output=True, text=True)


def run_test(copy, test, limit):
    """Build with the simulator, then run the test's command from the plan."""
    suite = test.split(".")[0]
    built = make(copy, f"sim-compile-{suite}")
    if built.returncode:
        return "build error", (built.stdout + built.stderr).strip().splitlines()[-1:], 0.0
    planned = make(copy, "plan")
    plan = dict(line.split("\t")[0::2] for line in
                (copy / "build/test/plan.tsv").read_text().splitlines()) if not planned.returncode else {}
    if test not in plan:
        return "no such test", [test], 0.0
    start = time.time()
    # stop at the first failing check, since a broken design can write gigabytes of errors
    process = subprocess.Popen(["bash", "-c", plan[test]], cwd=copy, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               start_new_session=True)
    reasons = []
    timer = threading.Timer(limit, stop, (process, reasons, "time-out"))
    timer.start()
    kept, first, passed = [], None, False
    for line in process.stdout:
        if len(kept) < KEPT_LINES:
            kept.append(line)
        if FAILURE.match(line):
            first = line.rstrip()
            break
        passed = passed or bool(re.match(r"TEST \S+ PASSED", line))
    if first is not None:
        stop(process, reasons, "killed")
    process.stdout.close()
    status = process.wait()
    timer.cancel()
    seconds = time.time() - start
    (copy / "build/test.log").write_text("".join(kept))
    if first is not None:
        return "killed", [first], seconds
    if "time-out" in reasons:
        return "time-out", [f"after {limit} s"], seconds
    if status == 0 and passed:
        return "survived", [], seconds
    return "crashed", [f"exit status {status}"], seconds


def run_proof(copy, test):
    """Prove the planted copy equal to the unchanged one, which lies beside it as base."""
    config = test[len(PROOF):]
    if not (copy / config).exists():
        return "no such proof", [config], 0.0
    start = time.time()
    try:
        done = subprocess.run(["eqy", "-f", config, "-d", "build/eqy"], cwd=copy, capture_output=True,
                              text=True, timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        return "time-out", [f"after {PROOF_LIMIT} s"], time.time() - start
    except FileNotFoundError:
        return "no proof", ["eqy is not on PATH"], 0.0
    seconds = time.time() - start
    log = done.stdout + done.stderr
    (copy / "build").mkdir(exist_ok=True)
    (copy / "build/proof.log").write_text(log)
    # eqy ends with 0 on an undecided partition too, so only its summary line counts
    if done.returncode == 0 and re.search(r"Successfully proved designs equivalent", log):
        return EQUIVALENT, [], seconds
    failed = [line for line in log.splitlines() if "Could not prove" in line or "ERROR" in line]
    return "no proof", (failed or [f"exit status {done.returncode}"])[:1], seconds


def plant(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].split("//")[0].strip() != row["old"]:
        matches = [index for index, line in enumerate(lines)
                   if line.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def main():
    table, out = Path(sys.argv[1]), Path(sys.argv[2]).resolve()
    wanted = set(sys.argv[3:])
    rows = [row for row in read_table(table) if not wanted or {row["id"], row["unit"]} & wanted]
    # a proof that passes settles its row, so only argued waivers and listed survivors count
    waivers = [row["id"] for row in read_table(table) if row["test"] == WAIVED]
    known = {}
    for line in Path("dv/known_failures.txt").read_text().splitlines():
        name, _, reason = line.partition(" ")
        if name.startswith("mutant.") and reason.strip():
            known[name[len("mutant."):]] = reason.strip()
    jobs = int(os.environ.get("JOBS", "2"))
    started = time.time()
    shutil.rmtree(out, ignore_errors=True)
    base = out / "base"
    base.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(base)], input=archive, check=True)

    slots = Slots(alone=jobs)

    # every test must pass on the unchanged design first
    def check(test):
        copy = out / ("baseline-" + test)
        shutil.copytree(base, copy)
        with slots.slot():
            return run_test(copy, test, 1800)

    baseline = {}
    tests = sorted({row["test"] for row in rows if not row["test"].startswith(PROOF)} - {WAIVED})
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, (result, evidence, seconds) in zip(tests, pool.map(check, tests)):
            baseline[test] = (result, seconds)
            print(f"baseline {test}: { {'survived': 'passed', 'killed': 'failed'}.get(result, result)} "
                  f"({seconds:.0f} s) {' '.join(evidence)}", flush=True)

    def one(row):
        with slots.slot():
            return planted(row)

    def planted(row):
        if row["test"] == WAIVED:
            return row, WAIVED, [], 0.0
        if row["test"].startswith(PROOF):
            copy = out / ("m" + row["id"])
            shutil.copytree(base, copy)
            if not plant(copy, row):
                return row, "line gone", [], 0.0
            return (row, *run_proof(copy, row["test"]))
        result, seconds = baseline[row["test"]]
        if result != "survived":
            return row, "no baseline", [], 0.0
        copy = out / ("m" + row["id"])
        shutil.copytree(base, copy)
        if not plant(copy, row):
            return row, "line gone", [], 0.0
        return (row, *run_test(copy, row["test"], int(3 * seconds) + 60))

    counts = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, result, evidence, seconds in pool.map(one, rows):
            if result == "survived" and row["id"] in known:
                result = "known"
                evidence = [known[row["id"]]]
                waivers.append(row["id"])
            counts[result] = counts.get(result, 0) + 1
            print(f"{row['id']:>3} {row['unit']:<8} {row['kind']:<8} {row['operator']:<17} "
                  f"{result:<12} {seconds:5.0f} s  {' '.join(evidence)}", flush=True)
    print(", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    print(f"wall time {time.time() - started:.0f} s")
    survivors = sum(count for result, count in counts.items()
                    if result not in ("killed", WAIVED, EQUIVALENT, "known"))
    if len(waivers) > MAX_WAIVERS:
        print(f"error: {len(waivers)} rows waived, at most {MAX_WAIVERS} allowed")
    sys.exit(1 if survivors or len(waivers) > MAX_WAIVERS else 0)


if __name__ == "__main__":
    main()
