#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "coverage"
POINTS = ROOT / "build" / "coverage"
EXCLUSIONS = HERE / "exclusions.txt"
KNOWN_MISSES = HERE / "known_misses.txt"
TARGET = 90.0
UNITS = ("parse", "pbuf", "flow", "tcp", "disp", "scan", "act", "regs", "common/top")


# INPUT FILES

def read_listing(path):
    """Lines of a listing without comments and blank lines."""
    if not path.exists():
        return []
    entries = []
    for text in path.read_text().splitlines():
        text = text.strip()
        if text and not text.startswith("#"):
            entries.append(text)
    return entries


def read_exclusions(problems):
    """FILE:FIRST[-LAST] REASON, one a line; returns {file: [(first, last, reason)]}."""
    excluded = collections.defaultdict(list)
    for entry in read_listing(EXCLUSIONS):
        place, _, reason = entry.partition(" ")
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", place)
        if not match or not reason.strip():
            problems.append(f"exclusion without a place or a reason: {entry}")
            continue
        name, first, last = match.group(1), int(match.group(2)), int(match.group(3) or match.group(2))
        path = ROOT / name
        if not path.exists() or last > len(path.read_text().splitlines()) or last < first:
            problems.append(f"exclusion past its file: {entry}")
            continue
        excluded[name].append((first, last, reason.strip()))
    return excluded


def read_known_misses(problems):
    """UNIT LINES BRANCHES REASON for a unit below the target, or cover FILE:LINE REASON."""
    units, covers = {}, {}
    for entry in read_listing(KNOWN_MISSES):
        words = entry.split(None, 3)
        if words[0] == "cover" and len(words) >= 3:
            covers[words[1]] = " ".join(words[2:])
        elif len(words) == 4 and (words[0] in UNITS or words[0] == "all"):
            units[words[0]] = (words[1], words[2], words[3])
        else:
            problems.append(f"known miss not understood: {entry}")
    return units, covers


# POINTS

def merge(files, merged):
    """Merges the tests' point files with the simulator's coverage tool."""
    tool = shutil.which("verilator_coverage")
    if not tool:
        return "verilator_coverage is not on PATH"
    listing = merged.with_suffix(".list")
    result = subprocess.run([tool, "--write", str(merged)] + [str(path) for path in files],
                            capture_output=True, text=True)
    listing.write_text("\n".join(str(path) for path in files) + "\n")
    if result.returncode != 0 or not merged.exists():
        return f"verilator_coverage failed: {(result.stdout + result.stderr).strip()[-400:]}"
    subprocess.run([tool, "--annotate", str(merged.parent / "annotated"), "--annotate-min", "1",
                    str(merged)], capture_output=True, text=True)
    return None


def parse_points(merged, problems):
    """Each point as (file, key fields, hits), the file relative to the repository."""
    points = []
    for number, text in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C '"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            problems.append(f"point file line {number} not understood")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        name = fields.get("f", "")
        try:
            name = str(pathlib.Path(name).resolve().relative_to(ROOT))
        except ValueError:
            pass
        points.append((name, fields, int(match.group(2))))
    return points


def unit_of(name):
    parts = name.split("/")
    if parts[0] != "rtl" or len(parts) < 2 or parts[1] == "chk":
        return None
    return parts[1] if parts[1] in UNITS else "common/top"


def span(fields):
    lines = []
    for item in (fields.get("S") or fields.get("l", "0")).split(","):
        first, _, last = item.partition("-")
        if first.isdigit():
            lines.extend(range(int(first), int(last or first) + 1))
    return lines


def inside(excluded, name, line):
    return any(first <= line <= last for first, last, _ in excluded.get(name, ()))


# FIGURES

def figures(points, excluded):
    """Line and branch hits per file, with points of every model and build added up."""
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for name, fields, hits in points:
        kind = fields.get("t")
        if kind == "user":
            covers[(name, int(fields.get("l", 0)))] += hits
            continue
        if unit_of(name) is None or kind not in ("line", "branch"):
            continue
        if inside(excluded, name, int(fields.get("l", 0))):
            continue
        for line in span(fields):
            if not inside(excluded, name, line):
                line_hits[(name, line)] += hits
        if kind == "branch":
            branch_hits[(name, fields.get("l"), fields.get("n"), fields.get("o"))] += hits
    return line_hits, branch_hits, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point figures of the "
                                     "coverage test run.")
    parser.add_argument("--files", type=int, default=10,
                        help="list this many files with the most lines not hit")
    args = parser.parse_args()
    problems = []
    excluded = read_exclusions(problems)
    known_units, known_covers = read_known_misses(problems)

    files = sorted(POINTS.glob("*/*.dat"))
    if not files:
        print("coverage: no point files under build/coverage; run the tests with --coverage")
        print("0 passed, 1 failed")
        return 1
    merged = POINTS / "merged.dat"
    problem = merge(files, merged)
    if problem:
        print(f"coverage: {problem}")
        print("0 passed, 1 failed")
        return 1
    points = parse_points(merged, problems)
    line_hits, branch_hits, covers = figures(points, excluded)
    models = sorted({path.parent.name for path in files})
    print(f"coverage: {len(files)} test runs of {len(models)} models ({', '.join(models)}), "
          f"{sum(len(ranges) for ranges in excluded.values())} exclusions")

    # UNITS
    table = collections.OrderedDict((unit, [0, 0, 0, 0]) for unit in UNITS + ("all",))
    for (name, _), hits in line_hits.items():
        for unit in (unit_of(name), "all"):
            table[unit][0] += hits > 0
            table[unit][1] += 1
    for (name, *_), hits in branch_hits.items():
        for unit in (unit_of(name), "all"):
            table[unit][2] += hits > 0
            table[unit][3] += 1
    passed, failed = 0, 0
    print(f"{'unit':12} {'lines':>17} {'branches':>17}  result")
    for unit, (lines_hit, lines, branches_hit, branches) in table.items():
        line_figure = percent(lines_hit, lines)
        branch_figure = percent(branches_hit, branches)
        if not lines:
            result = "FAIL (no lines counted)"
        elif line_figure >= TARGET and branch_figure >= TARGET:
            result = "ok" + (" (listed as a known miss)" if unit in known_units else "")
        elif unit in known_units:
            listed = known_units[unit]
            result = f"known miss (listed at {listed[0]}% and {listed[1]}%: {listed[2]})"
        else:
            result = f"FAIL (below {TARGET:.0f}%)"
        good = not result.startswith("FAIL")
        passed += good
        failed += not good
        print(f"{unit:12} {line_figure:5.1f}% {lines_hit:5}/{lines:<5} "
              f"{branch_figure:5.1f}% {branches_hit:5}/{branches:<5}  {result}")

    # COVER POINTS
    for (name, line), hits in sorted(covers.items()):
        place = f"{name}:{line}"
        source = ROOT / name
        text = ""
        if source.exists() and 0 < line <= len(source.read_text().splitlines()):
            text = source.read_text().splitlines()[line - 1].strip()
        if hits:
            result = "ok"
        elif place in known_covers:
            result = f"known miss ({known_covers[place]})"
        else:
            result = "FAIL (never hit)"
        good = not result.startswith("FAIL")
        passed += good
        failed += not good
        print(f"cover {place:40} {hits:9}  {result}  {text}")
    if not covers:
        problems.append("no cover point in the point files")

    # LARGEST GAPS
    missing = collections.Counter(name for (name, _), hits in line_hits.items() if not hits)
    if args.files and missing:
        print(f"files with the most lines not hit (annotated sources in build/coverage/annotated):")
        for name, count in missing.most_common(args.files):
            print(f"  {count:5} {name}")

    for problem in problems:
        print(f"coverage: {problem}")
    failed += len(problems)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
