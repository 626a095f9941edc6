#!/usr/bin/env python3
"""Simulator arguments of one test of a list, for a gate-level run"""

import argparse
import contextlib
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import model_plusargs, model_tables, parse_list  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True)
    parser.add_argument("--params", default="", help="NAME=VALUE words of the netlist's build")
    parser.add_argument("--pass-word", action="store_true", help="print the test's PASS line instead")
    parser.add_argument("--tables", help="folder for the reference model's tables that the test reads")
    parser.add_argument("test")
    args = parser.parse_args()

    tests = {test.name: test for test in parse_list(args.list)}
    if args.test not in tests:
        print(f"no test {args.test} in {args.list}")
        return 1
    test = tests[args.test]
    if args.pass_word:
        print(f"PASS {test.test_plusarg}")
        return 0

    # Refuse a test whose size differs from the netlist's
    built = dict(word.split("=", 1) for word in args.params.split())
    for name, value in test.params.items():
        if name in built and built[name] != value:
            print(f"{args.test} sets {name}={value}, the netlist has {built[name]}")
            return 1
    words = ["--seed", str(test.seed)]
    words += [f"-G {name}={value}" for name, value in test.params.items()]
    words += test.plusargs

    # Generate the model's tables, with the generators' progress on stderr
    if args.tables:
        with contextlib.redirect_stdout(sys.stderr):
            words += model_plusargs(test, model_tables([test], os.path.abspath(args.tables)))
    print(" ".join(words))
    return 0


if __name__ == "__main__":
    sys.exit(main())
