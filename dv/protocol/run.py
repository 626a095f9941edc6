#!/usr/bin/env python3
"""Run the Murphi protocol models of dv/protocol"""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TIME_LIMIT_S = 300

# Name, model file, constants to override, and the error that a model
# expected to fail must report. Files of dv/protocol that no entry names run
# once with their own constants.
MODELS = [
    ("ni_message_refusals", "ni_message.m", {"UNDECODED": "false"}, None),
    ("ni_message_local", "ni_message.m", {"FAULTS": "false"}, None),
    ("ni_message_target", "ni_message.m",
     {"INIT_TIMEOUT": "false", "TGT_TIMEOUT": "true", "TGT_TABLE": "true",
      "UNDECODED": "false", "READ_CHUNKS": "1"}, None),
    ("ni_message_order", "ni_message.m",
     {"SLOTS": "3", "MAX_TXN": "4", "INIT_TIMEOUT": "false",
      "FAULTS": "false"}, None),
    ("ni_message_ingress", "ni_message.m",
     {"UNDECODED": "false", "INGRESS": "2", "READ_CHUNKS": "1"}, None),
    ("ni_message_ce4", "ni_message.m",
     {"UNDECODED": "false", "INGRESS": "2", "READ_CHUNKS": "1",
      "BUSY": "false"},
     "late completion with nothing owed"),
    ("ni_message_n5", "ni_message.m", {"WITNESS": "true"},
     'invariant "N5 late completion after two timeouts, slot reused" failed'),
    ("ni_pick", "ni_pick.m", {}, None),
    ("ni_pick_head", "ni_pick.m", {"COMPLETE_AT_TAIL": "false"},
     "R beat read before its data flit was written"),
    ("ni_pick_tag", "ni_pick.m", {"OWN_NEEDS_LIVE": "false"},
     "late completion taken as the slot's own"),
    ("ni_pick_rtl", "ni_pick.m", {"RTL_PICK": "true"}, None),
    ("ni_pick_rtl_nomask", "ni_pick.m",
     {"RTL_PICK": "true", "PICK_MASK": "false"}, "slot picked twice"),
    ("ni_retire", "ni_retire.m", {}, None),
]


class Result:
    def __init__(self, verdict, states="-", seconds=0.0, detail=""):
        self.verdict = verdict
        self.states = states
        self.seconds = seconds
        self.detail = detail


def selected_models(names):
    listed = {entry[1] for entry in MODELS}
    models = list(MODELS)
    for path in sorted(glob.glob(os.path.join(HERE, "*.m"))):
        base = os.path.basename(path)
        if base not in listed:
            models.append((os.path.splitext(base)[0], base, {}, None))
    if not names:
        return models
    picked = []
    for name in names:
        match = [m for m in models
                 if name in (m[0], m[1], os.path.splitext(m[1])[0])]
        if not match:
            sys.exit(f"run: no model named {name}")
        picked += [m for m in match if m not in picked]
    return picked


def write_variant(source, overrides, path):
    """Copy a model with some of its constants replaced"""
    with open(source, encoding="utf-8") as handle:
        text = handle.read()
    for name, value in overrides.items():
        text, count = re.subn(rf"(?m)^(\s*{name}\s*:\s*)[^;]+;",
                              rf"\g<1>{value};", text, count=1)
        if count != 1:
            raise ValueError(f"constant {name} not found in {source}")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)


def parse(log):
    states = re.search(r"(\d+) states, \d+ rules fired in", log)
    states = f"{int(states.group(1)):,}" if states else "-"
    error = re.search(r"error trace for the error:\s*\n\s*\n\s*(.+)", log)
    if not error:
        error = re.search(r"error: (.+)", log)
    clean = "No error found" in log
    return states, (error.group(1).strip() if error else ""), clean


def run_model(entry, build):
    name, filename, overrides, expected = entry
    source = os.path.join(HERE, filename)
    model = os.path.join(build, name + ".m")
    verifier = os.path.join(build, name)
    log_path = os.path.join(build, name + ".log")

    # Generate and compile the verifier
    try:
        write_variant(source, overrides, model)
    except (OSError, ValueError) as exc:
        return Result("ERROR", detail=str(exc))
    steps = [
        ["rumur", "--quiet", "--threads", "1", "--deadlock-detection",
         "stuck", "--output", verifier + ".c", model],
        ["cc", "-O2", "-mcx16", "-o", verifier, verifier + ".c",
         "-lpthread"],
    ]
    for step in steps:
        done = subprocess.run(step, capture_output=True, text=True,
                              check=False)
        if done.returncode != 0:
            lines = (done.stderr or done.stdout).strip().splitlines()
            return Result("ERROR", detail=lines[0] if lines else step[0])

    # Check the model under the time limit
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            done = subprocess.run([verifier], stdout=log,
                                  stderr=subprocess.STDOUT,
                                  timeout=TIME_LIMIT_S, check=False)
        except subprocess.TimeoutExpired:
            return Result("TIMEOUT", seconds=time.monotonic() - start,
                          detail=log_path)
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        states, error, clean = parse(handle.read())

    if expected is None:
        if done.returncode == 0 and clean:
            return Result("PASS", states, seconds)
        return Result("FAIL", states, seconds,
                      f"{error or 'no verdict'} ({log_path})")
    if done.returncode != 0 and error == expected:
        return Result("PASS", states, seconds, "fails as expected")
    return Result("FAIL", states, seconds,
                  f"expected {expected}, got {error or 'no error'} "
                  f"({log_path})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build",
                                                        "model"))
    parser.add_argument("models", nargs="*", metavar="MODEL")
    args = parser.parse_args()

    missing = [tool for tool in ("rumur", "cc") if not shutil.which(tool)]
    if missing:
        print(f"run: missing {', '.join(missing)}")
        return 1
    os.makedirs(args.build, exist_ok=True)

    failed = 0
    for entry in selected_models(args.models):
        print(f"run: {entry[0]}", flush=True)
        result = run_model(entry, args.build)
        note = f"  {result.detail}" if result.detail else ""
        print(f"{result.verdict:7} {entry[0]:24} {result.states:>12} states"
              f" {result.seconds:7.1f} s{note}", flush=True)
        if result.verdict != "PASS":
            failed += 1
    print(f"{failed} failed" if failed else "all models pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
