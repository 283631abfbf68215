import argparse
import collections
import concurrent.futures
import csv
import os
import pathlib
import queue
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.csv"
KNOWN_SURVIVORS = ROOT / "dv" / "mutants" / "known_survivors.txt"
SIM_CHECK = ROOT / "tools" / "sim_check.sh"
WORK = pathlib.Path(os.environ.get("MUTANTS_WORK", ROOT / "build" / "mutants"))
MAX_WAIVED = 2

# wall-clock limit of one mutant's build and test together
TIMEOUT = 1200

# wall-clock limit of a proof on a mutated copy, as for the formal target
FORMAL_LIMIT = int(os.environ.get("FORMAL_LIMIT", 600))


def read_table():
    lines = TABLE.read_text().splitlines()
    return list(csv.DictReader(line for line in lines if not line.startswith("#")))


def known_survivors():
    """Rows that survive with a reason in the known issues; each takes one of the waivers."""
    known = {}
    if KNOWN_SURVIVORS.exists():
        for text in KNOWN_SURVIVORS.read_text().splitlines():
            text = text.strip()
            if text and not text.startswith("#"):
                ident, _, reason = text.partition(" ")
                known[ident] = reason.strip()
    return known


def model_of(test):
    """The model a test column runs on: None for the top level, else the unit name."""
    scope, _, rest = test.partition(":")
    if scope in ("eqy", "formal", "prove", "sim-check"):
        return None
    if scope == "unit":
        return rest.partition(":")[0]
    if scope == "top":
        return None
    raise ValueError(f"test column '{test}' is none of unit:, top:, eqy:, formal:, prove: and "
                     f"sim-check:")


def model_folder(unit):
    return f"sim-{unit}-small" if unit else "sim-small"


def test_command(test, jobs, timeout):
    # unit:NAME[:MODULE.TEST] or top:MODULE[.TEST], always on the small build.
    # The models are optimized although a mutant recompiles its changed files:
    # row M00 took 44 s to build and 677 s to fail its test unoptimized, and
    # 53 s and 75 s optimized.
    command = [sys.executable, "dv/run.py", "--build", "small",
               "--jobs", str(jobs), "--timeout", str(timeout)]
    unit = model_of(test)
    selection = test.partition(":")[2]
    if unit:
        selection = selection.partition(":")[2]
        return command + ["--unit", unit] + (["--test", selection] if selection else [])
    return command + ["--test", selection]


def measured(command, cwd, timeout, log_path):
    """Runs a command; returns its exit code (None after a time-out), its output and its CPU time.

    The CPU time is user plus system time of the command and of every process
    it waited for, which for dv/run.py, sby and eqy covers the simulator's
    generation, the compiler, the simulation and the solvers.
    """
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
    deadline = time.monotonic() + timeout
    code = None
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            break
        if time.monotonic() > deadline:
            # dv/run.py stops its tests on SIGTERM, then the group goes
            os.killpg(process.pid, signal.SIGTERM)
            time.sleep(5)
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            _, _, usage = os.wait4(process.pid, 0)
            break
        time.sleep(0.5)
    process.returncode = 0 if code is None else code
    output = pathlib.Path(log_path).read_text(errors="replace")
    return code, output, usage.ru_utime + usage.ru_stime


def refresh(target):
    """A clean copy of rtl/ and dv/ in target; its build folders stay for the next build."""
    target.mkdir(parents=True, exist_ok=True)
    for folder in ("rtl", "dv"):
        if (target / folder).exists():
            shutil.rmtree(target / folder)
        shutil.copytree(ROOT / folder, target / folder, ignore=shutil.ignore_patterns("__pycache__"))


class Lane:
    """A copy of the sources with a build folder per model, used by one mutant at a time.

    Every mutant of a lane builds at the same path, starting from the lane's
    unmutated build, so it compiles only the code that its own fault
    changed. Generated code holds source paths, and a copy at a new path
    recompiles about twice as much.
    """

    def __init__(self, path):
        self.path = path
        self.dirty = set()

    def restore(self):
        for name in self.dirty:
            shutil.copy2(ROOT / name, self.path / name)
        self.dirty.clear()

    def keep(self, folder):
        saved = self.path / "unmutated" / folder.name
        if saved.exists():
            shutil.rmtree(saved)
        shutil.copytree(self.path / folder, saved, symlinks=True)

    def reset(self, folder):
        saved = self.path / "unmutated" / folder.name
        if not saved.exists():
            return
        if (self.path / folder).exists():
            shutil.rmtree(self.path / folder)
        shutil.copytree(saved, self.path / folder, symlinks=True)


def build_base(unit, jobs, lane):
    """The unmutated model at the lane's path, from the lane's last unmutated build if it has one."""
    folder = pathlib.Path("build") / model_folder(unit)
    lane.reset(folder)
    command = [sys.executable, "dv/run.py", "--build", "small", "--build-only",
               "--jobs", str(jobs)] + (["--unit", unit] if unit else [])
    log = WORK / "logs" / f"base-{unit or 'top'}-{lane.path.name}.log"
    code, output, cpu = measured(command, lane.path, TIMEOUT, log)
    if code != 0 or "BUILD FAILED" in output:
        return f"the unmutated {unit or 'top-level'} model does not build", cpu
    lane.keep(folder)
    return None, cpu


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
    # Text that moved is followed only where it stands once; on several lines
    # the nearest one may do another job, as it did for M25.
    if hint not in places and len(places) > 1:
        return (f"line ambiguous: '{row['old']}' is not at line {row['line']} and stands at lines "
                f"{', '.join(str(place + 1) for place in places)}")
    index = hint if hint in places else places[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    row["found"] = index + 1
    return None


def line_outcome(problem):
    return "LINE AMBIGUOUS" if problem.startswith("line ambiguous") else "LINE GONE"


def run_baseline(test, jobs, timeout, lanes):
    """The catching test on the lane's unmutated copy; a row counts a kill only where it passes."""
    lane = lanes.get()
    try:
        lane.restore()
        lane.reset(pathlib.Path("build") / model_folder(model_of(test)))
        outcome, detail, cpu = run_test({"id": "base-" + test.replace(":", "-"), "test": test},
                                        lane.path, jobs, timeout)
        if outcome == "SURVIVED":
            problem = None
        elif outcome == "killed":
            problem = f"{test} fails on the unmutated copy, {detail.partition('by ')[2]}"
        else:
            problem = f"{test} gives {outcome} on the unmutated copy, {detail}"
        return problem, cpu
    finally:
        lanes.put(lane)


def run_one(row, jobs, timeout, lanes):
    lane = lanes.get()
    try:
        lane.restore()
        problem = apply(row, lane.path)
        if problem:
            return line_outcome(problem), problem, 0.0
        lane.dirty.add(row["file"])
        lane.reset(pathlib.Path("build") / model_folder(model_of(row["test"])))
        return run_test(row, lane.path, jobs, timeout)
    finally:
        lanes.put(lane)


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
        return line_outcome(problem), problem, 0.0
    begin = time.monotonic()
    command = ["eqy", "-f", "-d", "eqy", "formal/" + pathlib.Path(row["test"][4:]).name]
    code, output, cpu = measured(command, work, timeout, work / "eqy.log")
    spent = f"{time.monotonic() - begin:.0f} s"
    if code == 0 and "DONE (PASS" in output:
        return "proved", f"equivalent by {row['test'][4:]} ({spent})", cpu
    return "NOT PROVED", f"the equivalence check did not pass, see {work.name}/eqy.log", cpu


def proof_run(row, mutated=True):
    """Runs dv/formal/PROOF.sby on a copy; returns an outcome, or the status and its details.

    The copy carries the row's fault unless mutated is false. The outcome is
    set only when the proof could not run or ran past its limit. The status
    is the word of the last DONE line, and it stands only when sby also ended
    with the return code that belongs to it.
    """
    proof = row["test"].partition(":")[2]
    work = WORK / (row["id"] if mutated else f"{row['id']}-design")
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(ROOT / "dv" / "formal", work / "dv" / "formal",
                    ignore=shutil.ignore_patterns("__pycache__"))
    if not (work / "dv" / "formal" / f"{proof}.sby").exists():
        return ("NO RESULT", f"no proof dv/formal/{proof}.sby", 0.0), None
    if mutated:
        problem = apply(row, work)
        if problem:
            return (line_outcome(problem), problem, 0.0), None
    begin = time.monotonic()
    command = ["sby", "-f", "-d", str(work / "sby"), f"{proof}.sby"]
    code, output, cpu = measured(command, work / "dv" / "formal", FORMAL_LIMIT, work / "sby.log")
    spent = f"{time.monotonic() - begin:.0f} s"
    if code is None:
        detail = f"the proof ran past {FORMAL_LIMIT} s, see {work.name}/sby.log"
        return ("TIME-OUT", detail, cpu), None
    ended = [line for line in output.splitlines() if "DONE (" in line]
    status = ended[-1].split("DONE (")[1].split(",")[0].rstrip(")") if ended else "no status"
    if (status, code) not in (("PASS", 0), ("FAIL", 2)):
        status = f"{status} (return code {code})" if status in ("PASS", "FAIL") else status
    return None, (proof, status, spent, cpu, work)


def prove_fails(row):
    """formal:PROOF kills the mutant when dv/formal/PROOF.sby ends with FAIL on the mutated copy.

    The formal target runs the same proof on the design itself, where it must
    pass, so a FAIL here comes from the fault. An error, an undecided proof or
    a time-out is no kill.
    """
    outcome, result = proof_run(row)
    if outcome:
        return outcome
    proof, status, spent, cpu, work = result
    if status == "FAIL":
        return "killed", f"by {proof}, which fails on the copy ({spent})", cpu
    if status == "PASS":
        return "SURVIVED", f"{proof} passes on the copy ({spent})", cpu
    return "NO RESULT", f"{proof} ended with {status}, see {work.name}/sby.log", cpu


def netlist_blocks(path):
    """The statements of an RTLIL file, each with its attributes, as a multiset.

    Yosys may write the same netlist in another order, so two netlists are
    compared as multisets of their statements.
    """
    blocks = collections.Counter()
    pending, block = [], None
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text or text.startswith(("#", "autoidx ")):
            continue
        if block is not None:
            block.append(text)
            if line.startswith("  end"):
                blocks["\n".join(block)] += 1
                block = None
            continue
        if text.startswith("attribute "):
            pending.append(text)
            continue
        if line.startswith("  ") and text.startswith(("cell ", "process ")):
            block, pending = pending + [text], []
            continue
        blocks["\n".join(pending + [text])] += 1
        pending = []
    return blocks


def prove_passes(row):
    """prove:PROOF proves the mutant equivalent through a model that the fault cannot reach.

    The proof shows the copy equal to a model built from the copy with the
    faulted logic cut out, and writes that model's netlist to model.il in the
    src folder of its sby run. The same proof then runs on an unmutated copy. The fault
    is equivalent when both proofs end with PASS and both models are the same
    netlist, because both designs then equal one model. A FAIL, an error, an
    undecided proof, a time-out, a missing model or two different models is
    no pass.
    """
    outcome, result = proof_run(row)
    if outcome:
        return outcome
    proof, status, spent, cpu, work = result
    if status == "FAIL":
        return "NOT PROVED", f"{proof} fails on the copy ({spent}), see {work.name}/sby.log", cpu
    if status != "PASS":
        return "NO RESULT", f"{proof} ended with {status}, see {work.name}/sby.log", cpu

    outcome, result = proof_run(row, mutated=False)
    if outcome:
        return outcome[0], f"on the unmutated copy, {outcome[1]}", cpu + outcome[2]
    _, status, design_spent, design_cpu, design_work = result
    cpu += design_cpu
    if status != "PASS":
        return ("NO RESULT", f"{proof} ended with {status} on the unmutated copy, see "
                f"{design_work.name}/sby.log", cpu)

    models = [folder / "sby" / "src" / "model.il" for folder in (work, design_work)]
    missing = [str(model.relative_to(WORK)) for model in models if not model.exists()]
    if missing:
        return "NO RESULT", f"{proof} wrote no model ({', '.join(missing)})", cpu
    if netlist_blocks(models[0]) != netlist_blocks(models[1]):
        return ("NOT PROVED", f"{proof} passes, but the fault reaches its model ({spent} and "
                f"{design_spent})", cpu)
    return ("proved", f"equivalent by {proof}, which passes on the copy and on the design with "
            f"one model ({spent} and {design_spent})", cpu)


def four_state_run(folder, selection, timeout):
    """One top-level test of the small build with every bound checker, in the four-state simulator."""
    command = ["bash", str(SIM_CHECK), "small", selection, "sim-check"]
    begin = time.monotonic()
    code, output, cpu = measured(command, folder, timeout, folder / "sim-check.log")
    spent = f"{time.monotonic() - begin:.0f} s"
    see = f"see {folder.name}/sim-check.log"
    if code is None:
        return "TIME-OUT", f"wall-clock limit reached after {spent}, {see}", cpu
    if "no results file" in output:
        return "NO RESULT", f"the simulator wrote no results (a build error or a crash), {see}", cpu
    lines = output.splitlines()
    if not any(line.endswith(" failed") and " passed, " in line for line in lines):
        return "NO RESULT", f"the script printed no summary, {see}", cpu
    if code == 0:
        return "SURVIVED", f"({spent})", cpu
    failing = []
    for line in lines:
        if line.startswith("FAIL "):
            name = line.split()[-1].split(".")[-1]
            if name not in failing:
                failing.append(name)
    if not failing:
        return "NO RESULT", f"the run failed with no failing test or assertion, {see}", cpu
    return "killed", f"by {', '.join(failing)} ({spent})", cpu


def copy_for_sim_check(folder):
    if folder.exists():
        shutil.rmtree(folder)
    for name in ("rtl", "dv"):
        shutil.copytree(ROOT / name, folder / name, ignore=shutil.ignore_patterns("__pycache__"))


def sim_check_base(selection, timeout):
    """The test on an unmutated copy, which must pass for a failure on a mutated copy to count."""
    folder = WORK / ("sim-check-" + selection.replace(".", "-"))
    copy_for_sim_check(folder)
    outcome, detail, cpu = four_state_run(folder, selection, timeout)
    if outcome != "SURVIVED":
        return f"{selection} does not pass on the unmutated copy ({outcome} {detail})", cpu
    return None, cpu


def sim_check_row(row, timeout):
    """sim-check:MODULE.TEST kills the mutant when the test or a bound checker fails on the copy.

    The four-state simulator sees faults that the two-state models hide, such
    as a read past the end of a vector. A run that writes no results, such
    as one that does not compile, is no kill.
    """
    folder = WORK / row["id"]
    copy_for_sim_check(folder)
    problem = apply(row, folder)
    if problem:
        return line_outcome(problem), problem, 0.0
    return four_state_run(folder, row["test"].partition(":")[2], timeout)


def run_test(row, copy, jobs, timeout):
    begin = time.monotonic()
    log = WORK / "logs" / f"{row['id']}.log"
    code, output, cpu = measured(test_command(row["test"], jobs, timeout), copy,
                                 timeout + 600, log)
    spent = f"{time.monotonic() - begin:.0f} s"
    see = f"see logs/{log.name}"

    # a build error or a time-out is no kill
    if code is None or "TIMED OUT" in output:
        return "TIME-OUT", f"wall-clock limit reached after {spent}, {see}", cpu
    if "BUILD FAILED" in output:
        return "BUILD ERROR", see, cpu
    lines = output.splitlines()
    summary = [line for line in lines if line.endswith(" failed") and " passed, " in line]
    if not summary:
        return "NO RESULT", f"the test runner printed no summary, {see}", cpu
    if summary[-1].startswith("0 passed, 0 failed"):
        return "NO RESULT", f"no test ran, {see}", cpu
    # The counts decide, not the exit status, which a listed known failure
    # leaves at zero.
    if int(summary[-1].split(" passed, ")[1].split()[0]) > 0:
        failing = [line.split()[-1] for line in lines if line.startswith("FAIL")]
        return "killed", f"by {', '.join(failing)} ({spent})", cpu
    if code != 0:
        return "NO RESULT", f"the runner failed with every test passing, {see}", cpu
    return "SURVIVED", f"({spent})", cpu


def check(rows):
    """Every row's old text must stand at its line; prints where moved text now stands."""
    wrong = 0
    for row in rows:
        path = ROOT / row["file"]
        if not path.exists():
            print(f"{row['id']} {row['file']}:{row['line']} file gone")
            wrong += 1
            continue
        codes = [text.split("//")[0].strip() for text in path.read_text().splitlines()]
        line = int(row["line"])
        if line <= len(codes) and codes[line - 1] == row["old"]:
            continue
        wrong += 1
        places = [str(index + 1) for index, code in enumerate(codes) if code == row["old"]]
        if places:
            print(f"{row['id']} {row['file']}:{row['line']} moved, the text now stands at line "
                  f"{', '.join(places)}")
        else:
            print(f"{row['id']} {row['file']}:{row['line']} text gone: '{row['old']}'")
    print(f"{len(rows) - wrong} rows at their line, {wrong} not")
    return 1 if wrong else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rows", help="only these ids, comma separated")
    parser.add_argument("--check", action="store_true",
                        help="only check that every row's old text stands at its line")
    parser.add_argument("--jobs", "-j", type=int, default=int(os.environ.get("NDP_JOBS", 0)),
                        help="cores to use (default: the core count)")
    parser.add_argument("--timeout", type=int, default=TIMEOUT)
    parser.add_argument("--test", help="run the chosen rows against this test column instead, "
                                       "to try a test before it goes into the table")
    args = parser.parse_args()
    jobs = args.jobs or len(os.sched_getaffinity(0)) or 1

    rows = read_table()
    if args.check:
        return check(rows)

    # A listed survivor takes a waiver as a waived row does.
    known = known_survivors()
    waived = [row["id"] for row in rows if row["test"].startswith("waived:")]
    spent = waived + [ident for ident in known if ident not in waived]
    if len(spent) > MAX_WAIVED:
        print(f"mutants: {len(spent)} rows waived or listed as survivors ({', '.join(spent)}), "
              f"at most {MAX_WAIVED} are allowed")
        print(f"0 passed, {len(spent)} failed")
        return 1

    chosen = list(rows)
    if args.rows:
        wanted = args.rows.split(",")
        unknown = [ident for ident in wanted if ident not in {row["id"] for row in chosen}]
        if unknown:
            print(f"mutants: no row {', '.join(unknown)} in the table")
            print(f"0 passed, {len(unknown)} failed")
            return 1
        chosen = [row for row in chosen if row["id"] in wanted]
    if args.test:
        model_of(args.test)
        for row in chosen:
            row["test"] = args.test
    if not chosen:
        print("mutants: no row chosen")
        print("0 passed, 1 failed")
        return 1

    # A waived row is an equivalent fault; its reason stands in the test column.
    waived = [row for row in chosen if row["test"].startswith("waived:")]
    for row in chosen:
        if row in waived:
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} waived "
                  f"({row['test'][7:].strip()})")
    chosen = [row for row in chosen if row not in waived]

    outcomes, cpu = [], {}
    base_cpu = 0.0

    tally = {}

    def report(row, outcome, detail, seconds):
        cpu[row["id"]] = seconds
        tally[outcome] = tally.get(outcome, 0) + 1
        found = row.get("found", int(row["line"]))
        moved = f" (now line {found})" if found != int(row["line"]) else ""
        if outcome in ("SURVIVED", "NOT PROVED") and row["id"] in known:
            detail += f" (known: {known[row['id']]})"
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}{moved} {outcome} {detail}, "
              f"cpu {seconds:.0f} s", flush=True)
        outcomes.append((row["id"], outcome in ("killed", "proved")))

    # EQUIVALENCE AND FORMAL ROWS
    # eqy:SCRIPT and prove:PROOF count when the check passes, formal:PROOF
    # when the proof fails.
    proofs = [row for row in chosen if row["test"].startswith(("eqy:", "formal:", "prove:"))]
    chosen = [row for row in chosen if row not in proofs]
    for row in proofs:
        if row["test"].startswith("eqy:"):
            report(row, *prove_equivalent(row, args.timeout))
        elif row["test"].startswith("prove:"):
            report(row, *prove_passes(row))
        else:
            report(row, *prove_fails(row))

    # FOUR-STATE ROWS
    checks = [row for row in chosen if row["test"].startswith("sim-check:")]
    chosen = [row for row in chosen if row not in checks]
    for selection in sorted({row["test"].partition(":")[2] for row in checks}):
        problem, seconds = sim_check_base(selection, args.timeout)
        base_cpu += seconds
        print(f"unmutated sim-check of {selection}: {problem or 'passes'}, cpu {seconds:.0f} s",
              flush=True)
        for row in checks:
            if row["test"].partition(":")[2] == selection:
                report(row, *(("NO RESULT", problem, 0.0) if problem
                              else sim_check_row(row, args.timeout)))

    # UNMUTATED MODELS
    # one lane a worker; each mutant compiles with two jobs, then runs one simulator
    # Every child counts one slot of its own beside the jobserver's tokens. The
    # first stands for this target's make slot, which with children waiting on
    # tokens alone sat idle while the test target held the rest, and on two
    # cores that deadlocked CI.
    workers = max(1, min(len(chosen), jobs // 2))
    lanes = [Lane(WORK / f"lane{index}") for index in range(workers)]
    if chosen:
        (WORK / "logs").mkdir(parents=True, exist_ok=True)
        for lane in lanes:
            refresh(lane.path)
        models = sorted({model_of(row["test"]) or "" for row in chosen})
        # each build takes two jobs, so two cores build one model at a time
        builders = max(1, min(len(models), jobs // 2))
        with concurrent.futures.ThreadPoolExecutor(max_workers=builders) as pool:
            built = list(pool.map(
                lambda unit: build_base(unit or None, max(2, jobs // builders), lanes[0]), models))
        models_cpu = sum(seconds for _, seconds in built)
        problems = [problem for problem, _ in built if problem]
        if problems:
            for problem in problems:
                print(f"mutants: {problem}, see {WORK.name}/logs")
            print(f"0 passed, {len(chosen) + len(outcomes)} failed")
            return 1

        # the other lanes start from the first lane's build and rebuild it at their own path
        def build_lane(lane):
            for model in models:
                folder = pathlib.Path("build") / model_folder(model or None)
                if not (lane.path / "unmutated" / folder.name).exists():
                    if (lane.path / folder).exists():
                        shutil.rmtree(lane.path / folder)
                    shutil.copytree(lanes[0].path / folder, lane.path / folder, symlinks=True)
            return [build_base(model or None, 2, lane) for model in models]

        if len(lanes) > 1:
            with concurrent.futures.ThreadPoolExecutor(max_workers=len(lanes) - 1) as pool:
                built = [result for results in pool.map(build_lane, lanes[1:]) for result in results]
            models_cpu += sum(seconds for _, seconds in built)
            problems = [problem for problem, _ in built if problem]
            if problems:
                for problem in problems:
                    print(f"mutants: {problem}, see {WORK.name}/logs")
                print(f"0 passed, {len(chosen) + len(outcomes)} failed")
                return 1
        print(f"unmutated models {', '.join(model or 'top' for model in models)} built, "
              f"cpu {models_cpu:.0f} s", flush=True)
        base_cpu += models_cpu

    # rows of one model run one after another
    chosen.sort(key=lambda row: (model_of(row["test"]) or "", row["file"], int(row["line"])))
    free = queue.Queue()
    for lane in lanes:
        free.put(lane)

    # UNMUTATED RUNS
    # A test that fails on the design itself kills nothing.
    tests = sorted({row["test"] for row in chosen})
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        baselines = dict(zip(tests, pool.map(
            lambda test: run_baseline(test, 2, args.timeout, free), tests)))
    base_failed = {test: problem for test, (problem, _) in baselines.items() if problem}
    base_cpu += sum(seconds for _, seconds in baselines.values())
    print(f"unmutated runs of {len(tests)} catching tests: "
          f"{len(tests) - len(base_failed)} pass, {len(base_failed)} do not", flush=True)
    for row in [row for row in chosen if row["test"] in base_failed]:
        report(row, "NO RESULT", base_failed[row["test"]], 0.0)
    chosen = [row for row in chosen if row["test"] not in base_failed]

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_one, row, 2, args.timeout, free): row for row in chosen}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                outcome, detail, seconds = future.result()
            except Exception as error:
                outcome, detail, seconds = "RUNNER ERROR", repr(error), 0.0
            report(row, outcome, detail, seconds)

    failed = [ident for ident, passed in outcomes if not passed]
    unexpected = [ident for ident in failed if ident not in known]
    total = base_cpu + sum(cpu.values())
    print(f"cpu time: {total:.0f} s ({total / 60:.1f} min), of which {base_cpu:.0f} s the "
          f"unmutated models and runs")
    if failed:
        print(f"not killed: {', '.join(sorted(failed))}")
    stale = [ident for ident, passed in outcomes if passed and ident in known]
    if stale:
        print(f"listed as survivors but killed or proved: {', '.join(sorted(stale))}")
    print(f"waivers taken: {len(spent)} of {MAX_WAIVED} ({', '.join(spent) or 'none'})")
    others = ", ".join(f"{count} {outcome.lower()}" for outcome, count in sorted(tally.items())
                       if outcome not in ("killed", "proved"))
    print(f"table: {len(rows)} rows, {len(waived) + len(outcomes)} run or waived: "
          f"{tally.get('killed', 0)} killed, {tally.get('proved', 0)} proved, {len(waived)} waived"
          + (f", {others}" if others else ""))
    print(f"{len(outcomes) - len(failed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
