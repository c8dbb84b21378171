#!/usr/bin/env python3

import csv
import hashlib
import io
import re
import subprocess
import sys
from pathlib import Path

# control and data-path rows per unit, 15 of each over the eight units
SHARES = {
    "ingress": (2, 2),
    "cordic": (2, 2),
    "cfo": (2, 2),
    "msdd": (2, 2),
    "slice": (2, 2),
    "regs": (2, 2),
    "egress": (1, 2),
    "pream": (2, 1),
}
UNIT_SUITE = {"cfo": "cfo", "msdd": "msdd", "pream": "pream"}
PREFERRED_TEST = {"regs": ["reg_reset"]}
TOP_TESTS = ["random", "static_offset", "smoke"]
CONTROL = re.compile(
    r"valid|first|state|enable|active|drain|count|clear|rst_n|psel|penable|pready|pwrite"
    r"|pslverr|paddr|pstrb|gear|bypass|zero|\bsat\b|\bsat_|modulation|lsel|irq|live|mask|\bif\s*\(")
SKIP = re.compile(
    r"^(input|output|logic|wire|localparam|parameter|typedef|module|import|function|"
    r"endfunction|task|endtask|for\s*\(|always|end|begin|case|unique|priority|endcase|"
    r"assert|`|\)|\w+\s*#?\(\s*$|\.[A-Z][A-Z0-9_]*\s*\()|PCR_(ASSERT|COVER)|rst_ni|"
    r"\$(error|display|fatal|warning)|begin\s*:\s*g_|\bwhile\b|\+\+")
HEADER = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "result"]
PREAMBLE = """Mutants
=======

Every row below is a deliberate bug. ``make mutants`` plants each one alone in a copy of the RTL and runs the named test, which must fail on it. A build error or a wall-clock time-out does not count as a kill. None of these changes belongs in the design.

The rows were drawn by ``scripts/mutant_draw.py``, which picks lines with ``shuf`` from a fixed random source and the fault from a fixed list of operators. A line counts as control when it handles a valid, first, enable, state, count, clear, reset or flag signal or holds a branch condition, and as data otherwise. Fifteen of the thirty rows are control lines, spread over the units. A row leaves the table only when it no longer builds or its line is gone, and later draws only add rows.

.. csv-table::
   :header: {}

"""


def region(code):
    """Span of the line that holds an expression."""
    match = re.match(r"\s*[\w.\[\]:+\- ]+?\s*(<=|=)(?!=)\s*", code)
    if match and not code.lstrip().startswith("if"):
        return match.end(), len(code)
    match = re.search(r"\bif\s*\(", code)
    if match:
        return match.end(), len(code)
    return 0, len(code)


def outside_brackets(code, position):
    """Not inside an index, a replication count or the width of a cast."""
    if code[:position].count("[") != code[:position].count("]"):
        return False
    depth = 0
    for index in range(position, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth < 0:
            return not re.match(r"\)\s*['{]", code[index:])
    return True


def replace_first(code, pattern, make, start=None, brackets=False):
    low, high = region(code) if start is None else (start, len(code))
    for match in re.finditer(pattern, code):
        if low <= match.start() < high and (brackets or outside_brackets(code, match.start())):
            new = make(match)
            if new is not None:
                return code[:match.start()] + new + code[match.end():]
    return None


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth, index = 1, match.end()
    while index < len(code) and depth:
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        index += 1
    if depth:
        return None
    return code[:match.end()] + "!(" + code[match.end():index - 1] + "))" + code[index:]


def swap_relational(code):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_first(code, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", lambda m: swap[m.group(1)])


def swap_equality(code):
    return replace_first(code, r"(?<![=!])(==|!=)(?!=)",
                         lambda m: "!=" if m.group(1) == "==" else "==")


def swap_logic(code):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return replace_first(code, r"(?<= )(&&|\|\||&|\|)(?= )", lambda m: swap[m.group(1)])


def swap_add_sub(code):
    return replace_first(code, r"(?<= )(\+|-)(?= )", lambda m: "-" if m.group(1) == "+" else "+")


def const_by_one(code):
    def sized(match):
        width, base, digits = int(match.group(1)), match.group(2).lower(), match.group(3)
        value = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        return f"{width}'{base}{text}"

    new = replace_first(code, r"\b(\d+)'([dDhHbB])([0-9a-fA-F_]+)", sized)
    if new is None:
        new = replace_first(code, r"(?<![\w'.])(\d+)(?![\w'.])", lambda m: str(int(m.group(1)) + 1))
    return new


def drop_term(code):
    low, _ = region(code)
    operand = r"[\w.'$]+(?:\[[^\]]*\])*"
    matches = [m for m in re.finditer(r" (\+|-|\||&|\^|&&|\|\|) (" + operand + r")(?=\s*[;)]|\s*$)", code)
               if m.start() >= low and outside_brackets(code, m.start())]
    if not matches:
        return None
    last = matches[-1]
    return code[:last.start()] + code[last.end():]


def stuck_reset(code, in_reset):
    if not in_reset:
        return None
    flip = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    match = re.search(r"<=\s*('0|'1|1'b0|1'b1)\s*;", code)
    if not match:
        return None
    return code[:match.start(1)] + flip[match.group(1)] + code[match.end(1):]


def wrong_index(code):
    return replace_first(code, r"\[([a-z_]\w*)\]", lambda m: f"[{m.group(1)} ^ 1]", brackets=True)


def drop_negation(code):
    return replace_first(code, r"(?<![\w)\]])[!~](?=[\w(])(?!=)", lambda m: "")


OPERATORS = [invert_condition, swap_relational, swap_equality, swap_logic, swap_add_sub,
             const_by_one, drop_term, stuck_reset, wrong_index, drop_negation]


def candidates(path):
    """Each mutable line of a file with its kind and the faults that apply."""
    found = []
    in_reset = False
    skipping = 0
    constant_function = False
    macro_depth = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        # the checks close each module, and a fault there is no fault of the design
        if re.match(r"\s*//\s*(assertions|checks)\b", line):
            break
        code = line.split("//")[0].rstrip()
        stripped = code.strip()
        if stripped.startswith("`ifndef SYNTHESIS") or (skipping and stripped.startswith("`if")):
            skipping += 1
        elif skipping and stripped.startswith("`endif"):
            skipping -= 1
        if re.search(r"if\s*\(\s*!\s*rst_ni\s*\)", code):
            in_reset = True
        elif re.search(r"\belse\b", code):
            in_reset = False
        # functions returning int only size the hardware at elaboration
        if re.match(r"function\s+(automatic\s+)?int\b", stripped):
            constant_function = True
        elif stripped.startswith("endfunction"):
            constant_function = False
        # assertion macros may run over several lines
        in_macro = macro_depth > 0
        macro = re.search(r"`PCR_\w+\s*\(", code)
        if macro or in_macro:
            tail = code[macro.end() - 1:] if macro else code
            macro_depth = max(0, macro_depth + tail.count("(") - tail.count(")"))
            continue
        if skipping or constant_function or not stripped or SKIP.search(stripped):
            continue
        faults = []
        for operator in OPERATORS:
            new = operator(code, in_reset) if operator is stuck_reset else operator(code)
            if new is not None and new != code:
                faults.append((operator.__name__, new.strip()))
        if faults:
            kind = "control" if CONTROL.search(code) else "data"
            found.append((number, kind, stripped, faults))
    return found


def read_table(path):
    if not path.exists():
        return []
    text = path.read_text().split(":header:", 1)[1].split("\n", 1)[1]
    rows = [line.strip() for line in text.splitlines() if line.strip()]
    return [dict(zip(HEADER, row)) for row in csv.reader(rows, skipinitialspace=True)]


def pick_test(unit, plan):
    suite = UNIT_SUITE.get(unit, "top")
    if suite + ".sim" in plan:
        return suite + ".sim"
    tests = [name for name in plan if name.startswith(suite + ".sim.") and "random_init" not in name]
    if not tests:
        sys.exit(f"no simulator run of suite {suite} in the plan")
    for wanted in PREFERRED_TEST.get(unit, []) + TOP_TESTS:
        for name in tests:
            if name.startswith(f"{suite}.sim.{wanted}."):
                return name
    return tests[0]


def locate(row):
    """Current line of a row's old text, None once the line is gone or ambiguous."""
    path = Path(row["file"])
    if not path.exists():
        return None
    lines = [line.split("//")[0].strip() for line in path.read_text().splitlines()]
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return matches[0] if len(matches) == 1 else None


def main():
    table = Path(sys.argv[1])
    plan_file = Path(sys.argv[2])
    rows = []
    # ids of rows that left are never given again
    next_id = max((int(row["id"]) for row in read_table(table)), default=0) + 1
    for row in read_table(table):
        number = locate(row)
        if number is None:
            print(f"row {row['id']} left: its line in {row['file']} is gone")
            continue
        row["line"] = str(number)
        rows.append(row)
    used = {(row["file"], row["old"]) for row in rows}
    plan = [line.split("\t")[0] for line in plan_file.read_text().splitlines()]
    tracked = subprocess.run(["git", "ls-files", "rtl"], capture_output=True, text=True,
                             check=True).stdout.split()

    random_source = table.parent / ".random_source"
    random_source.write_bytes(b"".join(
        hashlib.sha256(b"pictor-cr mutants %d" % index).digest() for index in range(8192)))
    # units without a testbench of their own are drawn from the continuous build only
    built = set(Path("rtl/pcr_cont.f").read_text().split())
    for unit, (control, data) in SHARES.items():
        files = sorted(name for name in tracked if re.fullmatch(rf"rtl/pcr_{unit}(_\w+)?\.sv", name)
                       and (unit in UNIT_SUITE or name in built))
        if not files:
            continue
        pool = {(name, number): (kind, old, faults)
                for name in files for number, kind, old, faults in candidates(Path(name))}
        for kind, count in (("control", control), ("data", data)):
            # a unit only tops up its share, so rows already drawn keep their place
            missing = count - sum(row["unit"] == unit and row["kind"] == kind for row in rows)
            if missing <= 0:
                continue
            test = pick_test(unit, plan)
            keys = [f"{name}:{number}" for (name, number), value in sorted(pool.items())
                    if value[0] == kind and (name, value[1]) not in used]
            drawn = subprocess.run(["shuf", f"--random-source={random_source}"],
                                   input="\n".join(keys) + "\n", capture_output=True, text=True,
                                   check=True).stdout.split()[:missing]
            if len(drawn) < missing:
                sys.exit(f"{unit} has only {len(drawn)} {kind} lines to draw from")
            for key in drawn:
                name, number = key.rsplit(":", 1)
                _, old, faults = pool[(name, int(number))]
                row_id = next_id
                next_id += 1
                operator, new = faults[(row_id - 1) % len(faults)]
                rows.append(dict(zip(HEADER, [str(row_id), unit, kind, name, number, operator, old,
                                              new, test])))
                used.add((name, old))
    random_source.unlink()

    out = io.StringIO()
    writer = csv.writer(out, quoting=csv.QUOTE_ALL, lineterminator="\n")
    for row in rows:
        writer.writerow([row.get(key, "") for key in HEADER])
    body = "".join("   " + line + "\n" for line in out.getvalue().splitlines())
    # keep the text of an existing table, since it holds the waivers
    text = PREAMBLE.format(", ".join(f'"{key}"' for key in HEADER))
    if table.exists():
        text = table.read_text().split(":header:", 1)[0] + ":header: " + text.split(":header: ", 1)[1]
    table.write_text(text + body)
    print(f"{len(rows)} rows in {table}")


if __name__ == "__main__":
    main()
