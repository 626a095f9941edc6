#!/usr/bin/env python3
"""eqcheck job for a routed netlist"""

import argparse
import re
import sys

# Findings under which an x of the reference stands for a don't-care value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}

# Findings that the check cannot proceed under. A finding of kind memory only
# reserves the name of an array, which the reference still writes as
# registers, so the reference itself is searched for memory cells instead.
REFUSED_KINDS = {"stop", "latch"}

# Word-level memory cells, which eqcheck would have to take as a whole
MEMORY_CELL = re.compile(r"^\s*\\\$mem\w*\s")


def read_findings(path):
    kinds = {}
    with open(path, encoding="utf-8") as findings:
        for line in findings:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            kind = line.split()[0]
            kinds.setdefault(kind, []).append(line)
    return kinds


def memory_cells(path):
    count = 0
    with open(path, encoding="utf-8") as reference:
        for line in reference:
            if MEMORY_CELL.match(line):
                count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--clock", required=True)
    parser.add_argument("--libs", required=True, help="Liberty files, separated by blanks")
    parser.add_argument("--findings", required=True)
    parser.add_argument("--ref", required=True, help="the reference netlist")
    parser.add_argument("--wall", type=int, required=True)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--control-rule", choices=("on", "off"), default="on",
                        help="off leaves glitches on clocks and clears unchecked")
    args = parser.parse_args()

    # Read what the reference left open
    kinds = read_findings(args.findings)
    for kind, lines in sorted(kinds.items()):
        print(f"eq_job: {len(lines)} findings of kind {kind}", file=sys.stderr)
    refused = REFUSED_KINDS & kinds.keys()
    if refused:
        for kind in sorted(refused):
            for line in kinds[kind]:
                print(f"eq_job: refused: {line}", file=sys.stderr)
        return 1
    memories = memory_cells(args.ref)
    if memories:
        print(f"eq_job: refused: {memories} memory cells in {args.ref}", file=sys.stderr)
        return 1
    golden_x = "dont_care" if DONT_CARE_KINDS & kinds.keys() else "free"

    # Write the job; the inputs lie one folder below the working folder
    libs = ", ".join(f"'{lib}'" for lib in args.libs.split())
    print("input_paths:")
    print("  - ['in/ref.v', 'in/ref.v.boxes']")
    print("  - ['in/net.v', 'in/ref.v.boxes']")
    print(f"verilog_design1_top: '{args.top}'")
    print(f"verilog_design2_top: '{args.top}'")
    print(f"liberty_files: [{libs}]")
    print("mode: replace")
    print(f"golden_x: {golden_x}")
    print("coarse_cells: true")
    print(f"clock: ['{args.clock}']")
    print("hints: ['in/stages']")
    print("report_json: 'report.json'")
    print(f"threads: {args.threads}")
    print(f"budget_wall_s: {args.wall}")
    if args.control_rule == "off":
        print("control_rule: off")
        print("eq_job: control rule off, glitches on clocks and clears go unchecked", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
