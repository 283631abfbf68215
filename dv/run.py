#!/usr/bin/env python3
import argparse
import os
import re
import pathlib
import sys
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[1]
DV = ROOT / "dv"
TESTS = DV / "tests"
UNITS = DV / "unit"
KNOWN_FAILURES = TESTS / "known_failures.txt"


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


def parse_results(path, module):
    results = []
    if not path.exists():
        return results
    for case in ElementTree.parse(path).iter("testcase"):
        name = case.get("name")
        failed = case.find("failure") is not None or case.find("error") is not None
        results.append((f"{module}.{name}", not failed))
    return results


def build(runner, name, build_kind, sources, includes, top, build_dir, extra_defines=None):
    defines = {"NDP_SMALL": 1} if build_kind == "small" else {}
    defines.update(extra_defines or {})
    arguments = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                 "--x-initial", "unique", "-CFLAGS", "-O1"]
    try:
        runner.build(sources=[str(source) for source in sources],
                     includes=[str(folder) for folder in includes], defines=defines,
                     hdl_toplevel=top, build_args=arguments, build_dir=str(build_dir),
                     timescale=("1ns", "1ps"), always=False,
                     log_file=str(build_dir / "build.log"))
    except Exception as error:
        print(f"BUILD FAILED: {name} {build_kind}: {error}")
        return False
    return True


def discover(module, python_path):
    """Test names of a module, so each can run in its own simulator process."""
    for folder in python_path:
        path = pathlib.Path(folder) / f"{module}.py"
        if path.exists():
            return re.findall(r"@(?:pyuvm|cocotb)\.test\([^)]*\)\s*\n(?:class|async def) (\w+)",
                              path.read_text())
    return []


def run_modules(runner, modules, top, build_kind, build_dir, test_dir, testcases, seed, python_path):
    results = []
    for folder in reversed(python_path):
        if folder not in sys.path:
            sys.path.insert(0, folder)
    os.environ["PYTHONPATH"] = os.pathsep.join(python_path + [os.environ.get("PYTHONPATH", "")])
    environment = {"NDP_BUILD": build_kind, "COCOTB_REDUCED_LOG_FMT": "1"}
    # one simulator process a test, so an assertion that stops the simulation costs one test
    for module in modules:
        names = testcases.get(module) or discover(module, python_path) or [None]
        for name in names:
            label = f"{module}.{name}" if name else module
            results_xml = test_dir / f"results-{label}.xml"
            if results_xml.exists():
                results_xml.unlink()
            try:
                runner.test(test_module=module, hdl_toplevel=top, build_dir=str(build_dir),
                            test_dir=str(test_dir), results_xml=str(results_xml),
                            testcase=[name] if name else None, seed=seed, extra_env=environment,
                            plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
                            log_file=str(test_dir / f"{label}.log"))
            except Exception as error:
                print(f"{label}: simulator run failed: {error}")
            log = test_dir / f"{label}.log"
            if log.exists():
                for figure in re.findall(r"latency: \d+ cycles", log.read_text(errors="replace")):
                    print(f"{build_kind}:{label} {figure}")
            found = parse_results(results_xml, module)
            results += found or [(label, False)]
    return results


def top_modules(selection):
    modules, testcases = [], {}
    if selection:
        for entry in selection.split(","):
            module, _, testcase = entry.partition(".")
            if module not in modules:
                modules.append(module)
            if testcase:
                testcases.setdefault(module, []).append(testcase)
    else:
        modules = sorted(path.stem for path in TESTS.glob("test_*.py"))
    return modules, testcases


def run_top(runner_factory, build_kind, selection, seed, filelist):
    design = pathlib.Path(filelist) if filelist else ROOT / "rtl" / f"{build_kind}.f"
    if not design.exists():
        print(f"BUILD FAILED: {design.relative_to(ROOT)} does not exist yet")
        return None
    defines = {}
    sources, includes = read_filelist(design, defines=defines)
    checkers = ROOT / "rtl" / "chk.f"
    if checkers.exists() and not filelist:
        more_sources, more_includes = read_filelist(checkers, defines=defines)
        sources += more_sources
        includes += more_includes
    build_dir = ROOT / "build" / f"sim-{build_kind}"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = runner_factory()
    if not build(runner, "ndp_top", build_kind, sources, includes, "ndp_top", build_dir, defines):
        return None
    modules, testcases = top_modules(selection)
    return run_modules(runner, modules, "ndp_top", build_kind, build_dir, build_dir, testcases,
                       seed, [str(DV), str(TESTS)])


def run_unit(runner_factory, name, build_kind, seed, selection=None):
    """A unit folder holds files.f (design and wrapper, first line '// top: NAME') and test_*.py."""
    folder = UNITS / name
    listing = folder / "files.f"
    if not listing.exists():
        print(f"BUILD FAILED: {listing.relative_to(ROOT)} does not exist")
        return None
    top = f"ndp_{name}"
    first = listing.read_text().splitlines()[:1]
    if first and first[0].startswith("// top:"):
        top = first[0].split(":", 1)[1].strip()
    defines = {}
    sources, includes = read_filelist(listing, defines=defines)
    build_dir = ROOT / "build" / f"sim-{name}-{build_kind}"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = runner_factory()
    if not build(runner, name, build_kind, sources, includes, top, build_dir, defines):
        return None
    modules, testcases = top_modules(selection)
    if not selection:
        modules = sorted(path.stem for path in folder.glob("test_*.py"))
    return run_modules(runner, modules, top, build_kind, build_dir, build_dir, testcases, seed,
                       [str(DV), str(folder), str(UNITS)])


def main():
    parser = argparse.ArgumentParser(description="Build with Verilator and run the cocotb tests.")
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--test", help="MODULE[,MODULE] or MODULE.TestName of dv/tests")
    parser.add_argument("--unit", help="run the unit testbench dv/unit/NAME instead")
    parser.add_argument("--all", action="store_true", help="both builds, top-level tests and units")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--filelist", help="design file list in place of rtl/<build>.f")
    args = parser.parse_args()

    from cocotb_tools.runner import get_runner

    def runner_factory():
        return get_runner("verilator")

    runs = []
    if args.all:
        for build_kind in ("large", "small"):
            runs.append(("top", build_kind, None))
            for unit in sorted(path.name for path in UNITS.glob("*") if (path / "files.f").exists()):
                runs.append(("unit", build_kind, unit))
    elif args.unit:
        runs.append(("unit", args.build, args.unit))
    else:
        runs.append(("top", args.build, None))

    results = []
    build_failed = False
    for scope, build_kind, unit in runs:
        if scope == "top":
            outcome = run_top(runner_factory, build_kind, args.test, args.seed, args.filelist)
        else:
            outcome = run_unit(runner_factory, unit, build_kind, args.seed,
                               None if args.all else args.test)
        if outcome is None:
            build_failed = True
            continue
        results += [(f"{build_kind}:{name}", passed) for name, passed in outcome]

    known = known_failures()
    passed = sum(1 for _, ok in results if ok)
    failed = len(results) - passed
    unexpected = []
    for name, ok in results:
        short = name.split(":", 1)[1]
        status = "PASS" if ok else ("FAIL (known: " + known[short] + ")" if short in known else "FAIL")
        print(f"{status:6} {name}")
        if not ok and short not in known:
            unexpected.append(name)
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or build_failed else 0


if __name__ == "__main__":
    sys.exit(main())
