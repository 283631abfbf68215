import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
UNITS = ["parse", "pbuf", "flow", "tcp", "disp", "scan", "act", "regs"]
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# FAULT OPERATORS, first match wins
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=[^=])", "<"),
    (r"(?<![<=!>])<(?![<=])", "<="),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\bif \(", "if (!"),
    (r"~", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|full|empty|grant|last|start|done)\b")

# EXCLUSIONS
# Seven of the first draw's fifteen control rows invert a reset condition,
# which every test kills in its first cycles, so later draws leave such lines
# out of the pool (--no-reset) to test the control logic proper.
RESET_CONDITION = re.compile(r"\bif\s*\(.*\brst_n\b")

# DRAWS
# Each draw as it was made. A rerun would append further rows, so each runs once.
#   first:  --count 30 --seed ndp
#   second: --count 7 --kind control --seed ndp-second --no-reset
# Replacements for rows whose line is gone, one each in the unit and kind of
# the row it replaces (M37 for M14, M38 for M20, M39 for M34). Files under
# rework at the time of the draw were left out where the unit has others.
#   --unit act --kind control --count 1 --seed ndp-act --no-reset
#   --unit scan --kind data --count 1 --seed ndp-scan --no-reset
#   --unit disp --kind control --count 1 --seed ndp-disp --no-reset
#     --exclude rtl/disp/ndp_disp_pick.sv --exclude rtl/disp/ndp_disp_ooo.sv

# The test run against each unit's faults: its own unit testbench where it
# has one, else the top-level module that exercises it most.
DEFAULT_TEST = {
    "flow": "unit:flow",
    "scan": "unit:scan",
    "regs": "top:test_startup",
}


ASSIGNMENT = re.compile(r"^\s*[\w.\[\]:+\- ]+<=")


def applicable(code):
    # a non-blocking assignment's <= is no comparison
    body = ASSIGNMENT.sub("", code, count=1)
    for pattern, replacement in OPERATORS:
        if re.search(pattern, body):
            return pattern, replacement, code[: len(code) - len(body)], body
    return None


def candidate_lines(unit, no_reset=False, exclude=()):
    found = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        if path.relative_to(ROOT).as_posix() in exclude:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or code.strip().startswith(("module", "import", "input", "output", "parameter", "localparam", "logic", "typedef", "`")):
                continue
            if "assert" in code or "$" in code:
                continue
            if no_reset and RESET_CONDITION.search(code):
                continue
            if applicable(code):
                kind = "control" if CONTROL.search(code) else "data"
                found.append((path.relative_to(ROOT).as_posix(), number, kind, code.rstrip()))
    return found


def shuffled(items, seed):
    lines = "\n".join(f"{i}" for i in range(len(items)))
    source = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"],
                            input=lines, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in source.stdout.split()]


def mutate(code):
    pattern, replacement, head, body = applicable(code)
    return head + re.sub(pattern, replacement, body, count=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="ndp")
    parser.add_argument("--kind", choices=("both", "control", "data"), default="both",
                        help="draw only control or only data lines")
    parser.add_argument("--no-reset", action="store_true",
                        help="leave reset conditions out of the pool")
    parser.add_argument("--unit", action="append", choices=UNITS,
                        help="draw only from this unit (repeatable)")
    parser.add_argument("--exclude", action="append", default=[],
                        help="leave this file out of the pool (repeatable)")
    args = parser.parse_args()
    units = args.unit or UNITS

    rows, notes, trailer, lines = [], [], [], []
    if TABLE.exists():
        lines = TABLE.read_text().splitlines()
        # notes above the header stay there, the others after the rows
        header = next(index for index, line in enumerate(lines) if not line.startswith("#"))
        notes = lines[:header]
        trailer = [line for line in lines[header:] if line.startswith("#")]
        rows = list(csv.DictReader(line for line in lines if not line.startswith("#")))
    taken = {(row["file"], row["line"]) for row in rows}

    # ids of rows that left the table stay in use
    used = [int(found) for found in re.findall(r"^#?\s*M(\d+),", "\n".join(lines), re.M)]

    pools = {"control": [], "data": []}
    for unit in units:
        for item in candidate_lines(unit, args.no_reset, args.exclude):
            if (item[0], str(item[1])) not in taken:
                pools[item[2]].append((unit,) + item)
    wanted = {"control": args.count // 2, "data": args.count - args.count // 2}
    if args.kind != "both":
        wanted = {kind: args.count if kind == args.kind else 0 for kind in wanted}

    next_id = max(used, default=-1) + 1
    for kind, pool in pools.items():
        if not wanted[kind]:
            continue
        # spread the draw across units: round robin over the shuffled pool
        by_unit = {}
        for item in shuffled(pool, f"{args.seed}-{kind}"):
            by_unit.setdefault(item[0], []).append(item)
        picked = []
        while len(picked) < wanted[kind] and any(by_unit.values()):
            for unit in UNITS:
                if by_unit.get(unit) and len(picked) < wanted[kind]:
                    picked.append(by_unit[unit].pop(0))
        for unit, file, line, _, code in picked:
            new = mutate(code)
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": str(line),
                         "kind": kind, "old": code.strip(), "new": new.strip(),
                         "test": DEFAULT_TEST.get(unit, "top:test_flow")})
            next_id += 1

    with TABLE.open("w", newline="") as handle:
        handle.write("".join(note + "\n" for note in notes))
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
        handle.write("".join(note + "\n" for note in trailer))
    print(f"{len(rows)} mutants in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
