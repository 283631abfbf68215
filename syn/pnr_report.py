#!/usr/bin/env python3
"""Layout figures of each unit run, read from the flow's reports.

Exits with 1 when a report or a line of it is missing or unparsed, or when a
figure fails: negative slack, an unrouted net, a routing DRC or an
equivalence check that did not end with 0.
"""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
PATH_LINE = re.compile(
    r"^path (\S+) (WC|BC) (setup|hold) slack (-?[0-9.]+(?:e-?\d+)?) depth (\d+) from (\S+) to (\S+)$")
MISSING_LINE = re.compile(r"^path (\S+) (WC|BC) (setup|hold) missing$")
NETS_LINE = re.compile(r"^nets routed (\d+) unrouted (\d+)$")
NAMED_LINE = re.compile(r"^named (\S+) from (\d+) cells to (\d+) cells$")


class RunError(Exception):
    pass


def load_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise RunError(f"{path.name}: {error}")


def metric(data, key, source):
    if key not in data:
        raise RunError(f"{source}: no {key}")
    return data[key]


def read_post_route(path):
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        raise RunError(f"post-route report: {error}")
    paths, named, nets, problems = {}, {}, None, []
    ended = False
    for line in lines:
        match = PATH_LINE.match(line)
        if match:
            label, corner, check, slack, depth, start, end = match.groups()
            paths[(label, corner, check)] = (float(slack), int(depth), start, end)
            continue
        match = MISSING_LINE.match(line)
        if match:
            problems.append(f"path {match.group(1)} {match.group(2)} {match.group(3)} not found")
            continue
        match = NETS_LINE.match(line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        match = NAMED_LINE.match(line)
        if match:
            named[match.group(1)] = (int(match.group(2)), int(match.group(3)))
            continue
        if line == "end":
            ended = True
            continue
        raise RunError(f"post-route report: unparsed line: {line}")
    if not ended:
        problems.append("post-route report is cut short")
    if nets is None:
        problems.append("post-route report has no net count")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if ("worst", corner, check) not in paths:
                problems.append(f"no worst {check} path at {corner}")
    return paths, named, nets, problems


def read_run(home):
    unit = home.name
    build = home.parent.name
    flow = home / "flow"
    logs = flow / "logs" / "asap7" / unit / "base"
    reports = flow / "reports" / "asap7" / unit / "base"
    figures = {"unit": unit, "build": build}
    problems = []

    commit_file = home / "synth" / "commit.txt"
    figures["commit"] = commit_file.read_text().strip() if commit_file.exists() else None
    if figures["commit"] is None:
        problems.append("no commit recorded for the synthesized RTL")

    if not (logs / "6_report.json").exists():
        stages = sorted(path.stem for path in logs.glob("[0-9]*.log"))
        last = stages[-1] if stages else "none"
        drc = ""
        if (logs / "5_2_route.json").exists():
            route = load_json(logs / "5_2_route.json")
            drc = f", {metric(route, 'detailedroute__route__drc_errors', '5_2_route.json')} routing DRC violations"
        raise RunError(f"layout stopped before the final report (last log {last}{drc})")

    finish = load_json(logs / "6_report.json")
    figures["cells"] = metric(finish, "finish__design__instance__count__stdcell", "6_report.json")
    figures["macros"] = metric(finish, "finish__design__instance__count__macros", "6_report.json")
    figures["area"] = metric(finish, "finish__design__instance__area", "6_report.json")
    figures["utilization"] = metric(finish, "finish__design__instance__utilization", "6_report.json")

    route = load_json(logs / "5_2_route.json")
    figures["drc"] = metric(route, "detailedroute__route__drc_errors", "5_2_route.json")
    if figures["drc"] != 0:
        problems.append(f"{figures['drc']} routing DRC violations")

    paths, named, nets, post_problems = read_post_route(reports / "7_post_route.txt")
    problems += post_problems
    figures["paths"] = paths
    figures["named"] = named
    figures["nets"] = nets
    if nets and nets[1] != 0:
        problems.append(f"{nets[1]} unrouted nets")
    for (label, corner, check), (slack, depth, start, end) in sorted(paths.items()):
        if slack < 0:
            problems.append(f"{label} {check} at {corner}: {slack:.1f} ps, {depth} cells, {start} to {end}")

    status_file = home / "equivalence" / "status"
    if not status_file.exists():
        problems.append("equivalence was not run")
        figures["equivalence"] = None
    else:
        text = status_file.read_text().strip()
        if not text.isdigit():
            raise RunError(f"equivalence status: unparsed: {text}")
        figures["equivalence"] = int(text)
        if figures["equivalence"] != 0:
            problems.append(f"equivalence check ended with {text}")
    figures["problems"] = problems
    return figures


def slack_text(paths, label, corner, check):
    entry = paths.get((label, corner, check))
    return "missing" if entry is None else f"{entry[0]:.1f}"


def print_run(figures):
    paths = figures["paths"]
    print(f"== {figures['unit']} ({figures['build']} build, RTL {figures['commit']})")
    print(f"cells        {figures['cells']} and {figures['macros']} macros")
    print(f"area         {figures['area']:.1f} um2")
    print(f"utilization  {100 * figures['utilization']:.1f} %")
    for corner in CORNERS:
        print(f"{corner} slack     setup {slack_text(paths, 'worst', corner, 'setup')} ps, "
              f"hold {slack_text(paths, 'worst', corner, 'hold')} ps")
    routed, unrouted = figures["nets"] or ("missing", "missing")
    print(f"nets         {routed} routed, {unrouted} unrouted")
    print(f"DRC          {figures['drc']}")
    for label, (starts, ends) in sorted(figures["named"].items()):
        slacks = ", ".join(f"{corner} {slack_text(paths, label, corner, 'setup')} ps" for corner in CORNERS)
        depth = paths.get((label, "WC", "setup"), (0, "?"))[1]
        print(f"path         {label}: {slacks}, {depth} cells at WC ({starts} starts, {ends} ends)")
    verdict = figures["equivalence"]
    print(f"equivalence  {'not run' if verdict is None else ('proved' if verdict == 0 else f'exit {verdict}')}")
    for problem in figures["problems"]:
        print(f"FAIL         {problem}")
    print(f"result       {'FAIL' if figures['problems'] else 'pass'}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", help="unit folders under build/pnr/BUILD/")
    arguments = parser.parse_args()
    failed = 0
    for run in arguments.runs:
        home = pathlib.Path(run)
        try:
            figures = read_run(home)
        except RunError as error:
            print(f"== {home.name}\nFAIL         {error}\nresult       FAIL")
            failed += 1
            continue
        print_run(figures)
        failed += bool(figures["problems"])
    print(f"{len(arguments.runs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
