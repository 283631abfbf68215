import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
KNOWN_SURVIVORS = ROOT / "dv" / "mutants" / "known_survivors.txt"
WORK = ROOT / "build" / "mutants"
MAX_WAIVED = 2

# wall-clock limit of one mutant's build and test together
TIMEOUT = 1200


def read_table():
    lines = TABLE.read_text().splitlines()
    return list(csv.DictReader(line for line in lines if not line.startswith("#")))


def known_survivors():
    """Rows that survive with a reason in the known issues; they do not fail the target."""
    known = {}
    if KNOWN_SURVIVORS.exists():
        for text in KNOWN_SURVIVORS.read_text().splitlines():
            text = text.strip()
            if text and not text.startswith("#"):
                ident, _, reason = text.partition(" ")
                known[ident] = reason.strip()
    return known


def ci_units():
    units = []
    for text in CI_UNITS.read_text().splitlines():
        text = text.split("#")[0].strip()
        if text:
            units.append(text)
    return units


def model_of(test):
    """The model a test column runs on: None for the top level, else the unit name."""
    scope, _, rest = test.partition(":")
    if scope == "eqy":
        return None
    if scope == "unit":
        return rest.partition(":")[0]
    if scope == "top":
        return None
    raise ValueError(f"test column '{test}' is neither unit: nor top:")


def model_folder(unit):
    return f"sim-{unit}-small" if unit else "sim-small"


def test_command(test, jobs, timeout):
    # unit:NAME[:MODULE.TEST] or top:MODULE[.TEST], always on the small build.
    # The models are optimized although a mutant recompiles its changed files:
    # row M00 took 44 s to build and 677 s to fail its test unoptimized, and
    # 53 s and 75 s optimized.
    command = [sys.executable, "dv/run.py", "--build", "small", "--no-own-slot",
               "--jobs", str(jobs), "--timeout", str(timeout)]
    unit = model_of(test)
    selection = test.partition(":")[2]
    if unit:
        selection = selection.partition(":")[2]
        return command + ["--unit", unit] + (["--test", selection] if selection else [])
    return command + ["--test", selection]


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, target / folder, ignore=shutil.ignore_patterns("__pycache__"))


def build_base(unit, jobs):
    """The unmutated model of a copy, built once; every mutant of it starts from its objects."""
    base = WORK / "base"
    command = [sys.executable, "dv/run.py", "--build", "small", "--build-only",
               "--no-own-slot", "--jobs", str(jobs)] + (["--unit", unit] if unit else [])
    result = subprocess.run(command, cwd=base, capture_output=True, text=True)
    (base / f"build-{unit or 'top'}.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0 or "BUILD FAILED" in result.stdout:
        return f"the unmutated {unit or 'top-level'} model does not build"
    return None


def apply(row, copy):
    """Writes the fault into the copy at the line nearest the hint that holds the old text."""
    path = copy / row["file"]
    if not path.exists():
        return f"file {row['file']} gone"
    lines = path.read_text().splitlines(keepends=True)
    hint = int(row["line"]) - 1
    places = [index for index, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if not places:
        return f"line gone: '{row['old']}' is no longer in {row['file']}"
    index = min(places, key=lambda place: abs(place - hint))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    row["found"] = index + 1
    return None


def run_one(row, jobs, timeout, keep=False):
    copy = WORK / row["id"]
    copy_tree(copy)
    problem = apply(row, copy)
    if problem:
        return "LINE GONE", problem
    folder = model_folder(model_of(row["test"]))
    shutil.copytree(WORK / "base" / "build" / folder, copy / "build" / folder, symlinks=True)
    try:
        return run_test(row, copy, jobs, timeout)
    finally:
        if not keep:
            shutil.rmtree(copy / "build" / folder, ignore_errors=True)


def prove_equivalent(row, timeout):
    """eqy:SCRIPT proves the mutant equal to the design; the script reads gold/, gate/ and formal/."""
    work = WORK / row["id"]
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    shutil.copytree(ROOT / "dv" / "formal", work / "formal")
    problem = apply(row, work / "gate")
    if problem:
        return "LINE GONE", problem
    begin = time.monotonic()
    try:
        result = subprocess.run(["eqy", "-f", "-d", "eqy", "formal/" + pathlib.Path(row["test"][4:]).name],
                                cwd=work, capture_output=True, text=True, timeout=timeout)
        output, code = result.stdout + result.stderr, result.returncode
    except (subprocess.TimeoutExpired, OSError) as error:
        output, code = repr(error), None
    (work / "eqy.log").write_text(output)
    spent = f"{time.monotonic() - begin:.0f} s"
    if code == 0 and "DONE (PASS" in output:
        return "proved", f"equivalent by {row['test'][4:]} ({spent})"
    return "NOT PROVED", f"the equivalence check did not pass, see {work.name}/eqy.log"


def run_test(row, copy, jobs, timeout):
    begin = time.monotonic()
    try:
        result = subprocess.run(test_command(row["test"], jobs, timeout), cwd=copy,
                                capture_output=True, text=True, timeout=timeout + 600)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = str(expired.stdout or "") + str(expired.stderr or "")
        code = None
    (copy / "run.log").write_text(output)
    spent = f"{time.monotonic() - begin:.0f} s"

    # a build error or a time-out is no kill
    if code is None or "TIMED OUT" in output:
        return "TIME-OUT", f"wall-clock limit reached after {spent}, see {copy.name}/run.log"
    if "BUILD FAILED" in output:
        return "BUILD ERROR", f"see {copy.name}/run.log"
    lines = output.splitlines()
    summary = [line for line in lines if line.endswith(" failed") and " passed, " in line]
    if not summary:
        return "NO RESULT", f"the test runner printed no summary, see {copy.name}/run.log"
    if summary[-1].startswith("0 passed, 0 failed"):
        return "NO RESULT", f"no test ran, see {copy.name}/run.log"
    if code != 0:
        failing = [line.split()[-1] for line in lines if line.startswith("FAIL")]
        return "killed", f"by {', '.join(failing)} ({spent})"
    return "SURVIVED", f"({spent})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="every row, not only the CI units")
    parser.add_argument("--rows", help="only these ids, comma separated")
    parser.add_argument("--jobs", "-j", type=int, default=int(os.environ.get("NDP_JOBS", 0)),
                        help="cores to use (default: the core count)")
    parser.add_argument("--timeout", type=int, default=TIMEOUT)
    parser.add_argument("--keep", action="store_true", help="keep each mutant's model")
    args = parser.parse_args()
    jobs = args.jobs or os.cpu_count() or 1

    rows = read_table()
    waived = [row for row in rows if row["test"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} are allowed")
        print(f"0 passed, {len(waived)} failed")
        return 1

    units = None if args.all else set(ci_units())
    chosen = [row for row in rows if units is None or row["unit"] in units]
    if args.rows:
        wanted = set(args.rows.split(","))
        chosen = [row for row in chosen if row["id"] in wanted]
    if not chosen:
        print("mutants: no row chosen")
        print("0 passed, 1 failed")
        return 1

    # A waived row is an equivalent fault; its reason stands in the test column.
    for row in chosen:
        if row in waived:
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} waived "
                  f"({row['test'][7:].strip()})")
    chosen = [row for row in chosen if row not in waived]

    # EQUIVALENCE PROOFS
    # A row whose test column is eqy:SCRIPT counts only when the check passes.
    proofs = [row for row in chosen if row["test"].startswith("eqy:")]
    chosen = [row for row in chosen if row not in proofs]
    outcomes = []
    for row in proofs:
        outcome, detail = prove_equivalent(row, args.timeout)
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome} {detail}", flush=True)
        outcomes.append((row["id"], outcome == "proved"))
    if not chosen:
        failed = [ident for ident, passed in outcomes if not passed]
        print(f"{len(outcomes) - len(failed)} passed, {len(failed)} failed")
        return 1 if failed else 0

    # UNMUTATED MODELS
    copy_tree(WORK / "base")
    units = sorted({model_of(row["test"]) or "" for row in chosen})
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(units)) as pool:
        problems = [problem for problem in pool.map(
            lambda unit: build_base(unit or None, max(2, jobs // len(units))), units) if problem]
    if problems:
        for problem in problems:
            print(f"mutants: {problem}, see build/mutants/base")
        print(f"0 passed, {len(chosen)} failed")
        return 1

    # each mutant compiles what its fault changed with two jobs, then runs one simulator
    workers = max(1, jobs // 2)
    killed = sum(1 for _, passed in outcomes if passed)
    failed = [ident for ident, passed in outcomes if not passed]
    known = known_survivors()
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_one, row, 2, args.timeout, args.keep): row for row in chosen}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                outcome, detail = future.result()
            except Exception as error:
                outcome, detail = "RUNNER ERROR", repr(error)
            found = row.get("found", int(row["line"]))
            moved = f" (now line {found})" if found != int(row["line"]) else ""
            if outcome == "SURVIVED" and row["id"] in known:
                detail += f" (known: {known[row['id']]})"
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}{moved} {outcome} {detail}",
                  flush=True)
            if outcome == "killed":
                killed += 1
            else:
                failed.append(row["id"])
    unexpected = [ident for ident in failed if ident not in known]
    if failed:
        print(f"not killed: {', '.join(sorted(failed))}")
    print(f"{killed} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
