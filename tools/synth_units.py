#!/usr/bin/env python3
"""Worst path of each unit from the log of tools/synth.tcl."""
import re
import sys

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)")
PATH_LINE = re.compile(r"^\s+[\d.]+\s+[\d.]+ [v^]\s+\d+")
SUMMARY = re.compile(r"^(cells|registers|area|worst slack|total negative slack) (.*)$")


def unit_of(pin):
    head = re.split(r"[./]", pin, maxsplit=1)
    return head[0] if len(head) > 1 and head[0].startswith("u_") else "(top)"


def main(log_path):
    worst, misses, depth, summary, loop_slack = {}, {}, {}, {}, {}
    current = None
    with open(log_path) as log:
        for line in log:
            match = ENDPOINT.match(line)
            if match:
                end, slack, start = match.group(1), float(match.group(2)), match.group(3)
                unit = unit_of(end)
                if unit not in worst or slack < worst[unit][0]:
                    worst[unit] = (slack, start, end)
                misses[unit] = misses.get(unit, 0) + (slack < 0)
                continue
            if line.startswith("Loop "):
                current = "loop " + line.split()[1]
                depth[current] = 0
                continue
            if current and current.startswith("loop") and re.match(r"^\s+-?[\d.]+\s+slack", line):
                loop_slack[current] = float(line.split()[0])
            if line.startswith("Unit "):
                current = line.split()[1]
                depth[current] = 0
                continue
            if current and PATH_LINE.match(line):
                depth[current] += 1
            match = SUMMARY.match(line)
            if match and match.group(1) not in summary:
                summary[match.group(1)] = match.group(2)
    for key, value in summary.items():
        print(f"{key}: {value}")
    print()
    print(f"{'unit':<10} {'slack ps':>9} {'misses':>7} {'depth':>5}  start -> end")
    for unit in sorted(worst, key=lambda name: worst[name][0]):
        slack, start, end = worst[unit]
        print(f"{unit:<10} {slack:>9.1f} {misses[unit]:>7} {depth.get(unit, ''):>5}  "
              f"{start} -> {end}")
    for loop, slack in loop_slack.items():
        print(f"{loop}: slack {slack:.1f} ps, {depth[loop]} cells deep")


if __name__ == "__main__":
    main(sys.argv[1])
