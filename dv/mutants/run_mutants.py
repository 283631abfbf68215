import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
WORK = ROOT / "build" / "mutants"


def ci_units():
    units = []
    for text in CI_UNITS.read_text().splitlines():
        text = text.split("#")[0].strip()
        if text:
            units.append(text)
    return units


def test_command(test):
    # unit:NAME[:MODULE.TEST] or top:MODULE[.TEST]
    scope, _, rest = test.partition(":")
    if scope == "unit":
        name, _, selection = rest.partition(":")
        command = [sys.executable, "dv/run.py", "--unit", name, "--build", "small"]
        return command + (["--test", selection] if selection else [])
    return [sys.executable, "dv/run.py", "--build", "small", "--test", rest]


def run_one(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("__pycache__"))

    # APPLY THE FAULT
    path = copy / row["file"]
    # the nearest line that still holds the drawn text
    lines = path.read_text().splitlines(keepends=True)
    drawn = int(row["line"]) - 1
    places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return "line gone"
    index = min(places, key=lambda i: abs(i - drawn))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))

    result = subprocess.run(test_command(row["test"]), cwd=copy, capture_output=True, text=True)
    log = copy / "run.log"
    log.write_text(result.stdout + result.stderr)
    if "BUILD FAILED" in result.stdout:
        return "build error"
    return "killed" if result.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="every row, not only the CI units")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    units = None if args.all else set(ci_units())
    chosen = [row for row in rows if units is None or row["unit"] in units]
    if not chosen:
        print("mutants: no unit has joined CI yet")
        print("0 passed, 0 failed")
        return 0

    # A waived row is an equivalent fault; its reason stands in the test column.
    waived = [row for row in chosen if row["test"].startswith("waived:")]
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows waived, at most two are allowed")
        print(f"0 passed, {len(waived)} failed")
        return 1
    for row in waived:
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} waived ({row['test'][7:].strip()})")
    chosen = [row for row in chosen if row not in waived]

    killed = 0
    failed = 0
    workers = max(1, min(4, (os.cpu_count() or 2) // 2))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for row, outcome in zip(chosen, pool.map(run_one, chosen)):
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}", flush=True)
            if outcome == "killed":
                killed += 1
            else:
                failed += 1
    print(f"{killed} passed, {failed} failed, {len(waived)} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
