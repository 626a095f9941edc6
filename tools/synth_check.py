#!/usr/bin/env python3
"""Synthesis timing check"""

import argparse
import os
import re
import sys

# The estimate of the layout that gatesyn gives for the whole design, as its
# note FLOW-040 states it in the log
NUMBER = r"([0-9]+(?:\.[0-9]+)?)"
ESTIMATE = re.compile(rf"\[FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area {NUMBER}; "
                      rf"the clock of {NUMBER} ps is (met with {NUMBER} ps to spare|"
                      rf"missed by {NUMBER} ps), by an estimate of the layout \(")
CLOCK_FIGURE = re.compile(r"the clock of ")
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (.*?);")
NOT_KNOWN = "the slack of paths across borders of modules is not known"


# Exits 1 when the estimate misses the clock or the clock differs from the
# required period, and 2 when the log or its estimate line is missing or
# cannot be read, or when the estimate leaves paths across module borders
# untimed, so that it cannot decide
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="synthesis folder, such as build/synth/bk_noc-default")
    parser.add_argument("--period", type=float, required=True, help="required clock period in ps")
    args = parser.parse_args()
    name = os.path.basename(os.path.normpath(args.folder))
    log_path = os.path.join(args.folder, "synth.log")

    # Read the estimate
    if not os.path.isfile(log_path):
        print(f"synth_check: {name}: missing {log_path}")
        return 2
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    estimates = [line for line in lines if "[FLOW-040]" in line]
    if len(estimates) != 1:
        print(f"synth_check: {name}: expected one FLOW-040 line in {log_path}, found {len(estimates)}")
        return 2
    match = ESTIMATE.search(estimates[0])
    if not match or len(CLOCK_FIGURE.findall(estimates[0])) != 1:
        print(f"synth_check: {name}: cannot read '{estimates[0].strip()}'")
        return 2
    period = float(match.group(4))
    met = match.group(6) is not None
    slack = float(match.group(6)) if met else -float(match.group(7))
    latest = [LATEST.search(line) for line in lines if "[FLOW-046]" in line]
    latest_path = latest[0].group(1) if latest and latest[0] else "not named"

    # Print the figures
    print(f"synth_check: {name}")
    print(f"  cells {match.group(1)}, registers {match.group(2)}, area {match.group(3)} um2")
    print(f"  clock {period:g} ps, estimated slack {slack:g} ps")
    print(f"  latest path from {latest_path}")
    undecided = NOT_KNOWN in estimates[0]
    if undecided:
        print("  paths across the borders of kept modules are timed only by shares of the period")

    # Judge
    failures = []
    if abs(period - args.period) > 0.001:
        failures.append(f"clock of {period:g} ps, required {args.period:g} ps")
    if slack < 0:
        failures.append(f"clock missed by {-slack:g} ps")
    if undecided:
        failures.append("the estimate does not time the paths across module borders as whole paths")
    for failure in failures:
        print(f"synth_check: {name}: FAIL {failure}")
    if undecided:
        return 2
    if failures:
        return 1
    print(f"synth_check: {name}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
