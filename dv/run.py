#!/usr/bin/env python3
import argparse
import atexit
import hashlib
import heapq
import json
import os
import re
import pathlib
import resource
import select as io_select
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[1]
DV = ROOT / "dv"
TESTS = DV / "tests"
UNITS = DV / "unit"
KNOWN_FAILURES = TESTS / "known_failures.txt"
REGRESS_ONLY = TESTS / "regress_only.txt"
TIMES = ROOT / "build" / "test_times.json"
SEED_TIMES = TESTS / "test_times.json"
COVERAGE = ROOT / "build" / "coverage"
GENERATED = "generated.json"

# figures a test logs that the summary repeats
FIGURES = re.compile(r"(?:latency: \d+ cycles|engine load: .*|queue depth: .*|imix: .*)")

# Compile jobs of a build when no jobserver shares the cores. Under a
# jobserver the build holds one slot and its make takes more as they free up,
# so a build gets every core that no test is using.
BUILD_SLOTS = 2

# The model's fast code at -O1 and its slow (construction) code at -O0. With
# coverage the slow code holds one function of about 10,000 counter
# registrations per model, which takes minutes to compile with optimization.
OPTIMIZE = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
QUICK = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

# Each test runs in a session of its own, so a time-out can stop the whole
# simulator; these are stopped with the runner.
CHILDREN = set()


def stop_children(signal_number, frame):
    for pid in list(CHILDREN):
        try:
            os.killpg(pid, signal.SIGKILL)
        except OSError:
            pass
    sys.exit(128 + signal_number)


def read_filelist(path, seen=None, defines=None):
    """Sources and include folders of a .f list; paths are relative to the repository root."""
    seen = seen if seen is not None else set()
    defines = defines if defines is not None else {}
    path = pathlib.Path(path)
    sources, includes = [], []
    if path in seen:
        return sources, includes
    seen.add(path)
    for line in path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            for folder in line[len("+incdir+"):].split("+"):
                if folder:
                    includes.append(_resolve(folder, path))
        elif line.startswith("+define+"):
            for item in line[len("+define+"):].split("+"):
                name, _, value = item.partition("=")
                if name:
                    defines[name] = value or 1
        elif line.startswith("-f "):
            more_sources, more_includes = read_filelist(_resolve(line[3:].strip(), path), seen,
                                                        defines)
            sources += more_sources
            includes += more_includes
        elif line.startswith(("-", "+")):
            continue
        else:
            sources.append(_resolve(line, path))
    return sources, includes


def _resolve(name, listing):
    candidate = ROOT / name
    if candidate.exists():
        return candidate
    return (listing.parent / name).resolve()


def known_failures():
    known = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def regress_only():
    """BUILD:MODULE.TEST REASON, one a line: top-level tests that run only in the regression."""
    listed = {}
    if REGRESS_ONLY.exists():
        for line in REGRESS_ONLY.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                build_kind, _, label = name.partition(":")
                if build_kind not in ("large", "small") or "." not in label or not reason.strip():
                    raise SystemExit(f"{REGRESS_ONLY.name}: not BUILD:MODULE.TEST REASON: {line}")
                listed[(build_kind, label)] = reason.strip()
    return listed


def parse_results(path, module):
    results = []
    if not path.exists():
        return results
    try:
        cases = list(ElementTree.parse(path).iter("testcase"))
    except ElementTree.ParseError:
        return results
    for case in cases:
        name = case.get("name")
        failed = case.find("failure") is not None or case.find("error") is not None
        results.append((f"{module}.{name}", not failed))
    return results


def generated_files(build_dir):
    return [path for path in pathlib.Path(build_dir).glob("Vtop*")
            if path.suffix in (".cpp", ".h", ".mk")]


def snapshot_generated(build_dir):
    """Content and time of every generated C++ file before the simulator regenerates them."""
    record = {}
    for path in generated_files(build_dir):
        record[path.name] = [hashlib.sha1(path.read_bytes()).hexdigest(), path.stat().st_mtime_ns]
    (pathlib.Path(build_dir) / GENERATED).write_text(json.dumps(record))


def keep_unchanged_times(build_dir):
    """Gives a regenerated file that did not change its old time back, so make skips it."""
    listing = pathlib.Path(build_dir) / GENERATED
    if not listing.exists():
        return 0
    record = json.loads(listing.read_text())
    for path in generated_files(build_dir):
        old = record.get(path.name)
        if old and hashlib.sha1(path.read_bytes()).hexdigest() == old[0]:
            os.utime(path, ns=(old[1], old[1]))
    return 0


def discover(module, python_path):
    """Test names of a module, so each can run in its own simulator process."""
    for folder in python_path:
        path = pathlib.Path(folder) / f"{module}.py"
        if path.exists():
            return re.findall(r"@(?:pyuvm|cocotb)\.test\([^)]*\)\s*\n(?:class|async def) (\w+)",
                              path.read_text())
    return []


def select(selection, default_modules):
    modules, testcases = [], {}
    if selection:
        for entry in selection.split(","):
            module, _, testcase = entry.partition(".")
            if module not in modules:
                modules.append(module)
            if testcase:
                testcases.setdefault(module, []).append(testcase)
    else:
        modules = default_modules
    return modules, testcases


# MODELS

class Model:
    """One simulation model (the top level or a unit bench in one build) and its tests."""

    def __init__(self, name, build_kind, listing, top, build_dir, python_path, modules,
                 testcases, extra_listings=()):
        self.name = name
        self.build_kind = build_kind
        self.listing = listing
        self.extra_listings = extra_listings
        self.top = top
        self.build_dir = build_dir
        self.python_path = python_path
        self.modules = modules
        self.testcases = testcases
        self.quick = False
        self.coverage = False
        self.build_jobs = None
        self.skipped = set()            # MODULE.TEST labels left out

    def tests(self):
        out = []
        for module in self.modules:
            for name in self.testcases.get(module) or discover(module, self.python_path) or [None]:
                if f"{module}.{name}" not in self.skipped:
                    out.append((module, name))
        return out

    def build(self, log):
        if not self.listing.exists():
            log(f"BUILD FAILED: {self.listing} does not exist")
            return False
        defines = {}
        sources, includes = read_filelist(self.listing, defines=defines)
        for extra in self.extra_listings:
            more_sources, more_includes = read_filelist(extra, defines=defines)
            sources += more_sources
            includes += more_includes
        if self.build_kind == "small":
            defines["NDP_SMALL"] = 1
        self.build_dir.mkdir(parents=True, exist_ok=True)
        arguments = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                     "--x-initial", "unique"]
        if self.coverage:
            arguments += ["--coverage-line", "--coverage-user"]
        from cocotb_tools import runner as cocotb_runner
        runner = cocotb_runner.get_runner("verilator")

        # Between the simulator's C++ generation and make, unchanged files get
        # their old times back, so a rebuild after a small RTL change (or of a
        # mutant seeded with a built model) compiles only what changed.
        commands = runner._build_command

        # Tests read internal signals anywhere but write only the top level's
        # inputs. Every variable made public for writing, as the runner's
        # --public-flat-rw does, keeps the simulator from optimizing any of them.
        access = self.build_dir / "access.vlt"
        access.write_text("`verilator_config\n"
                          'public_flat_rd -module "*" -var "*"\n'
                          f'public_flat_rw -module "{self.top}" -var "*"\n')

        def build_commands():
            generate, make = commands()
            generate = [str(access) if word == "--public-flat-rw" else word for word in generate]
            keep = [sys.executable, str(pathlib.Path(__file__).resolve()), "--keep-times",
                    str(self.build_dir)]
            shared = "--jobserver-auth=" in os.environ.get("MAKEFLAGS", "")
            jobs = [] if shared else ["-j", str(BUILD_SLOTS)]
            if self.build_jobs:
                jobs = ["-j", str(self.build_jobs)]
            make = [word for index, word in enumerate(make)
                    if word != "-j" and make[index - 1] != "-j"]
            return [generate, keep, make + jobs + (QUICK if self.quick else OPTIMIZE)]

        runner._build_command = build_commands
        snapshot_generated(self.build_dir)
        try:
            runner.build(
                sources=[str(source) for source in sources],
                includes=[str(folder) for folder in includes], defines=defines,
                hdl_toplevel=self.top, build_args=arguments, build_dir=str(self.build_dir),
                timescale=("1ns", "1ps"), always=False, log_file=str(self.build_dir / "build.log"))
        except BaseException as error:
            log(f"BUILD FAILED: {self.name} {self.build_kind}: {error!r}")
            return False
        return True

    def run_test(self, module, name, seed, timeout):
        """Runs one test in its own process; returns (results, figures, note, CPU seconds)."""
        label = f"{module}.{name}" if name else module
        results_xml = self.build_dir / f"results-{label}.xml"
        log_file = self.build_dir / f"{label}.log"
        cpu_file = self.build_dir / f"cpu-{label}.txt"
        for stale in (results_xml, log_file, cpu_file):
            if stale.exists():
                stale.unlink()
        request = {"module": module, "name": name, "top": self.top, "build": self.build_kind,
                   "build_dir": str(self.build_dir), "results": str(results_xml),
                   "log": str(log_file), "cpu": str(cpu_file), "seed": seed,
                   "python_path": self.python_path}
        if self.coverage:
            points = COVERAGE / f"{self.name}-{self.build_kind}" / f"{label}.dat"
            points.parent.mkdir(parents=True, exist_ok=True)
            if points.exists():
                points.unlink()
            request["coverage"] = str(points)
        note = ""
        child = subprocess.Popen([sys.executable, str(pathlib.Path(__file__).resolve()), "--child",
                                  json.dumps(request)], cwd=ROOT, stdout=subprocess.PIPE,
                                 stderr=subprocess.STDOUT, start_new_session=True)
        CHILDREN.add(child.pid)
        try:
            output = child.communicate(timeout=timeout)[0]
        except subprocess.TimeoutExpired:
            os.killpg(child.pid, signal.SIGKILL)
            output = child.communicate()[0]
            note = f"TIMED OUT after {timeout} s"
        finally:
            CHILDREN.discard(child.pid)
        if child.returncode and not note and not results_xml.exists():
            note = f"simulator run failed: {output.decode(errors='replace').strip()[-400:]}"
        figures = []
        if log_file.exists():
            figures = FIGURES.findall(log_file.read_text(errors="replace"))
        found = [] if note.startswith("TIMED OUT") else parse_results(results_xml, module)
        try:
            cpu = float(cpu_file.read_text())
        except (OSError, ValueError):
            cpu = None
        return found or [(label, False)], figures, note, cpu


def child(request):
    """Runs a single test of a built model; called by the parent in a fresh process."""
    for folder in reversed(request["python_path"]):
        if folder not in sys.path:
            sys.path.insert(0, folder)
    from cocotb_tools.runner import get_runner
    seed = request["seed"]
    environment = {"NDP_BUILD": request["build"], "COCOTB_REDUCED_LOG_FMT": "1"}
    plusargs = [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if request.get("coverage"):
        plusargs.append(f"+verilator+coverage+file+{request['coverage']}")
    try:
        get_runner("verilator").test(
            test_module=request["module"], hdl_toplevel=request["top"],
            hdl_toplevel_lang="verilog",
            build_dir=request["build_dir"], test_dir=request["build_dir"],
            results_xml=request["results"], testcase=[request["name"]] if request["name"] else None,
            seed=seed, extra_env=environment,
            plusargs=plusargs,
            log_file=request["log"])
    except SystemExit as error:
        status = int(error.code or 0)
    else:
        status = 0

    # processor time of the simulator and this process, for the runner's summary
    spent = 0.0
    for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN):
        usage = resource.getrusage(who)
        spent += usage.ru_utime + usage.ru_stime
    pathlib.Path(request["cpu"]).write_text(f"{spent:.1f}\n")
    return status


def top_model(build_kind, selection, filelist):
    listing = pathlib.Path(filelist) if filelist else ROOT / "rtl" / f"{build_kind}.f"
    checkers = ROOT / "rtl" / "chk.f"
    extra = (checkers,) if checkers.exists() and not filelist else ()
    modules, testcases = select(selection, sorted(path.stem for path in TESTS.glob("test_*.py")))
    return Model("ndp_top", build_kind, listing, "ndp_top", ROOT / "build" / f"sim-{build_kind}",
                 [str(DV), str(TESTS)], modules, testcases, extra)


def unit_model(name, build_kind, selection):
    """A unit folder holds files.f (design and wrapper, first line '// top: NAME') and test_*.py."""
    folder = UNITS / name
    listing = folder / "files.f"
    top = f"ndp_{name}"
    if listing.exists():
        first = listing.read_text().splitlines()[:1]
        if first and first[0].startswith("// top:"):
            top = first[0].split(":", 1)[1].strip()
    modules, testcases = select(selection, sorted(path.stem for path in folder.glob("test_*.py")))
    return Model(name, build_kind, listing, top, ROOT / "build" / f"sim-{name}-{build_kind}",
                 [str(DV), str(folder), str(UNITS)], modules, testcases)


# SCHEDULER

class Jobserver:
    """Tokens of the make jobserver, so tests share the cores with the other make targets."""

    def __init__(self):
        self.read_fd = self.write_fd = None
        for flag in os.environ.get("MAKEFLAGS", "").split():
            if flag.startswith(("--jobserver-auth=", "--jobserver-fds=")):
                value = flag.split("=", 1)[1]
                try:
                    if value.startswith("fifo:"):
                        self.read_fd = self.write_fd = os.open(value[5:],
                                                               os.O_RDWR | os.O_NONBLOCK)
                    else:
                        self.read_fd, self.write_fd = (int(fd) for fd in value.split(","))
                        os.fstat(self.read_fd)
                        os.fstat(self.write_fd)
                except (OSError, ValueError):
                    self.read_fd = self.write_fd = None

    def __bool__(self):
        return self.read_fd is not None

    def create(self, total):
        """A jobserver of this process for its builds' make and its own scheduler."""
        folder = tempfile.mkdtemp(prefix="ndp-jobs-")
        atexit.register(shutil.rmtree, folder, True)
        path = os.path.join(folder, "fifo")
        os.mkfifo(path)
        self.read_fd = self.write_fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        os.write(self.write_fd, b"+" * (total - 1))
        os.environ["MAKEFLAGS"] = f"-j{total} --jobserver-auth=fifo:{path}"

    def acquire(self, timeout):
        """A token, or None when none came within the timeout."""
        readable, _, _ = io_select.select([self.read_fd], [], [], timeout)
        if not readable:
            return None
        try:
            return os.read(self.read_fd, 1) or None
        except (BlockingIOError, InterruptedError):
            return None

    def release(self, token):
        os.write(self.write_fd, token)


class Scheduler:
    """Starts jobs by priority while their slots are free.

    Under make, every slot past the one make gave this process is a jobserver
    token, returned as soon as it is idle.
    """

    def __init__(self, total, implicit=True):
        self.total = total
        self.jobserver = Jobserver()
        if not self.jobserver and total > 1:
            self.jobserver.create(total)
            implicit = True
        self.tokens = []
        self.own = (1 if implicit else 0) if self.jobserver else total
        self.used = 0
        self.waiting = []
        self.running = 0
        self.order = 0
        self.condition = threading.Condition()

    def held(self):
        return self.own + len(self.tokens)

    def submit(self, priority, slots, function, *arguments):
        with self.condition:
            self.order += 1
            heapq.heappush(self.waiting, (priority, self.order, min(slots, self.total), function,
                                          arguments))
            self.condition.notify_all()

    def _run(self, slots, function, arguments):
        try:
            function(*arguments)
        finally:
            with self.condition:
                self.used -= slots
                self.running -= 1
                while self.tokens and self.held() > self.used:
                    self.jobserver.release(self.tokens.pop())
                self.condition.notify_all()

    def wait(self):
        with self.condition:
            while self.waiting or self.running:
                slots = self.waiting[0][2] if self.waiting else 0
                if self.waiting and slots <= self.held() - self.used:
                    _, _, slots, function, arguments = heapq.heappop(self.waiting)
                    self.used += slots
                    self.running += 1
                    threading.Thread(target=self._run, args=(slots, function, arguments),
                                     daemon=True).start()
                elif self.waiting and self.jobserver and self.held() < self.total:
                    # Poll for a token, so a job that ends meanwhile frees its
                    # slot for the next one. Waiting on the token alone deadlocks
                    # when every token is held by make targets that wait in turn.
                    self.condition.release()
                    try:
                        token = self.jobserver.acquire(0.5)
                    finally:
                        self.condition.acquire()
                    if token:
                        self.tokens.append(token)
                else:
                    self.condition.wait()
            while self.tokens:
                self.jobserver.release(self.tokens.pop())


def run_all(models, jobs, seed, timeout, implicit=True):
    scheduler = Scheduler(jobs, implicit)
    lock = threading.Lock()
    results, figures, build_failed = [], [], []
    # The last run's times order the tests, longest first; a fresh clone takes
    # the committed times of an earlier full run.
    durations = {}
    processor = {}
    measured = set()
    for source in (SEED_TIMES, TIMES):
        try:
            durations.update(json.loads(source.read_text()) if source.exists() else {})
        except ValueError:
            pass
    started = time.monotonic()

    def log(text):
        with lock:
            print(text, flush=True)

    def test_job(model, module, name):
        label = f"{module}.{name}" if name else module
        key = f"{model.build_kind}:{label}"
        begin = time.monotonic()
        try:
            found, seen, note, cpu = model.run_test(module, name, seed, timeout)
        except Exception as error:
            found, seen, note, cpu = [(label, False)], [], f"runner error: {error!r}", None
        spent = time.monotonic() - begin

        # Processor time orders the next run, because it does not depend on the
        # load or the core count as wall time does.
        with lock:
            durations[key] = round(cpu if cpu is not None else spent, 1)
            measured.add(key)
            results.extend((f"{model.build_kind}:{test}", passed) for test, passed in found)
            figures.extend(f"{model.build_kind}:{label} {figure}" for figure in seen)
            if cpu is not None:
                processor[key] = cpu
        state = "pass" if all(passed for _, passed in found) else "FAIL"
        log(f"[{time.monotonic() - started:5.0f} s] {state} {key} ({spent:.0f} s, "
            + (f"{cpu:.0f} s CPU)" if cpu is not None else "CPU time unknown)")
            + (f" {note}" if note else ""))

    def build_job(model):
        begin = time.monotonic()
        try:
            built = model.build(log)
        except Exception as error:
            log(f"BUILD FAILED: {model.name} {model.build_kind}: {error!r}")
            built = False
        if not built:
            with lock:
                build_failed.append(model)
            return
        log(f"[{time.monotonic() - started:5.0f} s] built {model.name} {model.build_kind} "
            f"({time.monotonic() - begin:.0f} s)")

        # longest first, by the times of the last run
        for module, name in model.tests():
            label = f"{module}.{name}" if name else module
            expected = durations.get(f"{model.build_kind}:{label}", 1000)
            scheduler.submit(-expected, 1, test_job, model, module, name)

    # builds first, large before small
    for index, model in enumerate(models):
        scheduler.submit(float("-inf") if index == 0 else -1e9 + index, 1, build_job,
                         model)
    scheduler.wait()

    # another run may have written the file since this one started
    recorded = {}
    try:
        recorded = json.loads(TIMES.read_text()) if TIMES.exists() else {}
    except ValueError:
        pass
    recorded.update((key, durations[key]) for key in measured)
    TIMES.parent.mkdir(parents=True, exist_ok=True)
    TIMES.write_text(json.dumps(recorded, indent=1, sort_keys=True))
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    own = resource.getrusage(resource.RUSAGE_SELF)
    tests = sum(processor.values())
    total = usage.ru_utime + usage.ru_stime + own.ru_utime + own.ru_stime
    log(f"processor time: {tests:.0f} s in {len(processor)} tests, {total - tests:.0f} s in "
        f"builds and the runner, {time.monotonic() - started:.0f} s of wall time")
    return results, figures, bool(build_failed)


def main():
    parser = argparse.ArgumentParser(description="Build with Verilator and run the cocotb tests.")
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--test", help="MODULE[,MODULE] or MODULE.TestName of dv/tests")
    parser.add_argument("--unit", help="run the unit testbench dv/unit/NAME instead")
    parser.add_argument("--all", action="store_true", help="both builds, top-level tests and units")
    parser.add_argument("--skip-regress", action="store_true",
                        help="leave out the tests of dv/tests/regress_only.txt")
    parser.add_argument("--regress", action="store_true",
                        help="only the tests of dv/tests/regress_only.txt, each on its build")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--filelist", help="design file list in place of rtl/<build>.f")
    parser.add_argument("--jobs", "-j", type=int, default=int(os.environ.get("NDP_JOBS", 0)),
                        help="processes at once (default: the core count)")
    parser.add_argument("--timeout", type=float, default=None,
                        help="wall-clock seconds a test may run before it fails")
    parser.add_argument("--quick", action="store_true",
                        help="build the model without C++ optimization")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point counters; each test writes "
                             "build/coverage/MODEL/TEST.dat")
    parser.add_argument("--no-own-slot", action="store_true",
                        help="under make, take every slot from the jobserver")
    parser.add_argument("--build-only", action="store_true", help="build the models, run no test")
    parser.add_argument("--child", help=argparse.SUPPRESS)
    parser.add_argument("--keep-times", help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.child:
        return child(json.loads(args.child))
    if args.keep_times:
        return keep_unchanged_times(args.keep_times)
    # the cores this process may use, which under taskset are fewer than the machine's
    jobs = args.jobs or len(os.sched_getaffinity(0)) or 1
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, stop_children)

    models = []
    regress = regress_only()
    if args.regress:
        for build_kind in ("large", "small"):
            labels = [label for kind, label in regress if kind == build_kind]
            if labels:
                models.append(top_model(build_kind, ",".join(labels), None))
        if models:
            models[0].build_jobs = jobs
    elif args.all:
        for build_kind in ("large", "small"):
            models.append(top_model(build_kind, None, None))
            for unit in sorted(path.name for path in UNITS.glob("*") if (path / "files.f").exists()):
                models.append(unit_model(unit, build_kind, None))

        # The large top-level model and its tests set the run's length. Its
        # make takes its own compile jobs beside the jobserver, because from a
        # shared jobserver it got one job most of the time while the other
        # builds, the tests and the mutants held the tokens.
        models[0].build_jobs = jobs
        if args.skip_regress:
            for model in models:
                if model.name == "ndp_top":
                    model.skipped = {label for kind, label in regress if kind == model.build_kind}
    elif args.unit:
        models.append(unit_model(args.unit, args.build, args.test))
    else:
        models.append(top_model(args.build, args.test, args.filelist))

    # Unoptimized C++ builds faster but can run several times slower, which
    # suits only a model that runs one short test.
    # Coverage models have their own folders, so switching between the two
    # kinds does not rebuild either.
    if args.coverage and args.all and COVERAGE.exists():
        shutil.rmtree(COVERAGE)
    for model in models:
        model.quick = args.quick
        if args.coverage:
            model.coverage = True
            model.build_dir = model.build_dir.with_name(model.build_dir.name + "-cov")
        if args.build_only:
            model.modules = []

    results, figures, build_failed = run_all(models, jobs, args.seed, args.timeout,
                                                  not args.no_own_slot)

    known = known_failures()
    for figure in figures:
        print(figure)
    passed = sum(1 for _, ok in results if ok)
    failed = len(results) - passed
    unexpected = []
    for name, ok in sorted(results):
        short = name.split(":", 1)[1]
        status = "PASS" if ok else ("FAIL (known: " + known[short] + ")" if short in known else "FAIL")
        print(f"{status:6} {name}")
        if not ok and short not in known:
            unexpected.append(name)
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or build_failed else 0


if __name__ == "__main__":
    sys.exit(main())
