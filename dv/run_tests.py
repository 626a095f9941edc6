#!/usr/bin/env python3
"""Test runner"""

import argparse
import collections
import concurrent.futures
import hashlib
import math
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SIM = os.path.join(ROOT, "tools", "sim.sh")
MODEL = os.path.join(ROOT, "dv", "model", "gen_tables.py")
REGION_MODEL = os.path.join(ROOT, "dv", "model", "gen_region_tables.py")
WINDOW_MODEL = os.path.join(ROOT, "dv", "model", "gen_window_tables.py")
SETS_MODEL = os.path.join(ROOT, "dv", "model", "gen_disabled_sets.py")
REGION_TOPS = ("tb_region",)
AXI_TOP = "tb_axi_noc"
SETS_TOPS = (AXI_TOP,)
RTL_LIST = "rtl/bk_noc.f"
DEFAULT_FILES = ["dv/tb/tb_noc.f"]
DEFAULT_TOP = "tb_noc"
DEFAULT_SIZE = (4, 4)
FLAGS = ("random-init",)
SHORTFALL = re.compile(r"SHORTFALL (\S+) (\S+) measured (\S+) target (\S+)")
MESSAGE_PREFIXES = ("ERROR", "FATAL", "%Error", "%Fatal")
COMPILE_ERROR = re.compile(r"\S+: error: ")


class Test:
    def __init__(self, name, line_number):
        self.name = name
        self.line_number = line_number
        self.params = {}
        self.plusargs = []
        self.top = DEFAULT_TOP
        self.files = []
        self.timeout = None
        self.random_init = False
        self.known_issue = None
        self.pattern = None
        self.scenario = None
        self.history = None
        self.tables = True
        self.seed = seed_of(name)

    @property
    def test_plusarg(self):
        for plusarg in self.plusargs:
            if plusarg.startswith("+TEST="):
                return plusarg[len("+TEST="):]
        return self.name

    @property
    def size(self):
        return (int(self.params.get("COLS", DEFAULT_SIZE[0])),
                int(self.params.get("ROWS", DEFAULT_SIZE[1])))

    @property
    def table_key(self):
        return self.size + (self.pattern,)

    @property
    def epochs_key(self):
        """(cols, rows, history) of the epoch tables, None for a test without retirements."""
        history = self.history or self.scenario
        return self.size + (history,) if history else None

    @property
    def weight(self):
        """Rough cost, used to start the longest tests first: a stated time limit, or else the
        number of tiles, twice for the AXI top's two meshes."""
        if self.timeout:
            return self.timeout
        tiles = self.size[0] * self.size[1]
        return tiles * (2 if self.top == AXI_TOP else 1)

    @property
    def sets_key(self):
        """(cols, rows, options) of the disabled-set tables, None for a test that reads none."""
        if self.top not in SETS_TOPS:
            return None
        options = ()
        for name in ("HARVEST", "RETIRE"):
            for plusarg in self.plusargs:
                if plusarg.startswith(f"+{name}="):
                    options += (f"--{name.lower()}", plusarg.partition("=")[2])
        return self.size + (options,)

    @property
    def needs_regions(self):
        return self.top in REGION_TOPS or self.pattern is not None


def seed_of(name):
    """First 31 bits of the name's SHA-256, never zero."""
    seed = int(hashlib.sha256(name.encode()).hexdigest()[:8], 16) & 0x7FFFFFFF
    return seed or 1


def parse_list(path):
    tests = []
    names = set()
    with open(path, encoding="utf-8") as handle:
        for line_number, line in enumerate(handle, 1):
            words = shlex.split(line, comments=True)
            if not words:
                continue
            test = Test(words[0], line_number)
            if test.name in names:
                raise ValueError(f"{path}:{line_number}: test {test.name} listed twice")
            names.add(test.name)
            for word in words[1:]:
                key, _, value = word.partition("=")
                if word.startswith("+"):
                    test.plusargs.append(word)
                elif word in FLAGS:
                    test.random_init = True
                elif word == "no-tables":
                    test.tables = False
                elif key == "top" and value:
                    test.top = value
                elif key == "files" and value:
                    test.files.append(value)
                elif key == "timeout" and value:
                    test.timeout = float(value)
                elif key == "known-issue" and value:
                    test.known_issue = value
                elif key == "pattern" and value:
                    test.pattern = value
                    test.plusargs.append(f"+PATTERN={value}")
                elif key == "scenario" and value:
                    test.scenario = value
                    test.plusargs.append(f"+SCENARIO={value}")
                elif key == "epochs" and value:
                    test.history = value
                elif key.isupper() and value:
                    test.params[key] = value
                else:
                    raise ValueError(f"{path}:{line_number}: cannot read '{word}'")
            if not test.files:
                test.files = list(DEFAULT_FILES)
            if not any(plusarg.startswith("+TEST=") for plusarg in test.plusargs):
                test.plusargs.append(f"+TEST={test.name}")
            tests.append(test)
    return tests


def generate_tables(keys, build, script=MODEL, folder="tables", product="legal.hex", jobs=1,
                    option="--pattern"):
    """Run a model generator once per mesh size and fault pattern (or other option value, or a
    tuple of option words); return the path of its product for each (cols, rows) or
    (cols, rows, value) key."""

    def generate(key):
        cols, rows = key[:2]
        pattern = key[2] if len(key) > 2 else None
        if isinstance(pattern, tuple):
            words, suffix = list(pattern), "".join(f"-{word.lstrip('-')}" for word in pattern)
        else:
            words, suffix = ([option, pattern], f"-{pattern}") if pattern else ([], "")
        label = f"{cols}x{rows}{suffix}"
        out = os.path.join(build, folder, label)
        command = [sys.executable, script, "--cols", str(cols), "--rows", str(rows), "--out", out]
        command += words
        try:
            result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=600)
        except (OSError, subprocess.TimeoutExpired) as error:
            return key, None, [f"model {folder} for {label}: {' '.join(command)}",
                               f"  model failed: {error}"]
        lines = [f"model {folder} for {label}: {' '.join(command)}"]
        path = os.path.join(out, product)
        if result.returncode != 0 or not os.path.exists(path):
            lines.append(f"  model failed with exit status {result.returncode}")
            lines += [f"  {line}" for line in (result.stdout + result.stderr).splitlines()[-10:]]
            return key, None, lines
        return key, path, lines

    # Run the generators side by side and print each one's lines together
    tables = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for key, path, lines in pool.map(generate, sorted(keys, key=str)):
            print("\n".join(lines), flush=True)
            if path:
                tables[key] = path
    return tables


def model_tables(tests, build, jobs=1):
    """Run each reference-model generator once for every key that the tests read; return, for
    each plusarg name, the product path by key."""
    return {
        "LEGAL": generate_tables({test.table_key for test in tests if test.tables}, build,
                                 jobs=jobs),
        "REGIONS": generate_tables({test.size for test in tests if test.needs_regions}, build,
                                   REGION_MODEL, "regions", "summary.hex", jobs),
        "WINDOWS": generate_tables({test.size for test in tests if test.scenario}, build,
                                   WINDOW_MODEL, "windows", "summary.hex", jobs),
        "EPOCHS": generate_tables({test.epochs_key for test in tests if test.epochs_key}, build,
                                  MODEL, "epochs", "epochs.txt", jobs, "--epochs"),
        "SETS": generate_tables({test.sets_key for test in tests if test.sets_key}, build,
                                SETS_MODEL, "sets", "sets.hex", jobs),
    }


def model_plusargs(test, products):
    """Plusargs that give one test the model products it reads. A product whose generator
    failed is left out, so the test fails on its missing table."""
    words = []
    legal = products["LEGAL"].get(test.table_key) if test.tables else None
    if legal:
        words.append(f"+LEGAL={legal}")
    folders = (("REGIONS", test.size if test.needs_regions else None),
               ("WINDOWS", test.size if test.scenario else None),
               ("EPOCHS", test.epochs_key),
               ("SETS", test.sets_key))
    for name, key in folders:
        path = products[name].get(key) if key else None
        if path:
            words.append(f"+{name}={os.path.dirname(path)}")
    return words


def command_of(test, build_dir, products):
    command = [SIM, "--build", build_dir, "--top", test.top, "--seed", str(test.seed)]
    if test.random_init:
        command += ["--random-init", "bk_noc"]
    for key, value in test.params.items():
        command += ["-G", f"{key}={value}"]
    command += ["-F", os.path.join(ROOT, RTL_LIST)]
    for file_list in test.files:
        command += ["-F", os.path.join(ROOT, file_list)]
    command += test.plusargs
    command += model_plusargs(test, products)
    return command


def run_test(test, build, products, default_timeout):
    """Run one test; return (outcome, reason, seconds, log path).

    The outcome is "pass", "shortfall" for a clean run whose only fault is a figure below its
    target, or "fail". A known-issue mark excuses only "shortfall".
    """
    build_dir = os.path.join(build, test.name)
    os.makedirs(build_dir, exist_ok=True)
    log_path = os.path.join(build_dir, "sim.log")
    command = command_of(test, build_dir, products)
    timeout = test.timeout or default_timeout
    started = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(f"test {test.name} seed {test.seed}\n")
        log.write(" ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            return "fail", f"cannot start the simulator: {error}", 0.0, log_path
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "fail", f"time-out after {timeout:.0f} s", time.monotonic() - started, log_path
    seconds = time.monotonic() - started

    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = [line.rstrip("\n") for line in log]
    outcome, reason = verdict_of(test, status, lines)
    return outcome, reason, seconds, log_path


def verdict_of(test, status, lines):
    """Classify a finished run from its exit status and log; return (outcome, reason)."""
    name = test.test_plusarg
    stripped = [line.strip() for line in lines[2:]]
    compile_errors = [line for line in stripped if COMPILE_ERROR.match(line)]
    messages = [line for line in stripped if line.startswith(MESSAGE_PREFIXES)]
    shortfalls = [line for line in stripped if SHORTFALL.fullmatch(line)]
    passed = f"PASS {name}" in stripped
    missed = any(line == f"MISSED {name}" or line.startswith(f"MISSED {name} (")
                 for line in stripped)

    # Anything but a clean run fails, marked or not
    if status < 0:
        return "fail", f"crashed with signal {-status}"
    if compile_errors:
        return "fail", f"did not compile: {compile_errors[0][:200]}"
    if status != 0:
        return "fail", f"exit status {status}: {first_error(lines)}"
    if messages:
        return "fail", f"{len(messages)} error messages, first: {messages[0][:200]}"
    if passed and missed:
        return "fail", f"both PASS and MISSED verdicts for {name}"

    # Sort a clean run by its verdict and shortfall lines
    if passed and not shortfalls:
        return "pass", ""
    if passed:
        return "fail", f"PASS verdict with a shortfall line: {shortfalls[0][:200]}"
    unmeasured = [line for line in shortfalls if not finite_figures(line)]
    if unmeasured:
        return "fail", f"shortfall without a measured figure: {unmeasured[0][:200]}"
    if missed and shortfalls:
        figures = ", ".join(shortfall_text(line) for line in shortfalls)
        return "shortfall", f"below target: {figures}"
    if missed:
        return "fail", f"MISSED verdict without a shortfall line for {name}"
    return "fail", f"no PASS line: {first_error(lines)}"


def finite_figures(line):
    try:
        return all(math.isfinite(float(word)) for word in SHORTFALL.fullmatch(line).groups()[2:])
    except ValueError:
        return False


def shortfall_text(line):
    _, figure, measured, target = SHORTFALL.fullmatch(line).groups()
    return f"{figure} {measured} (target {target})"


def first_error(lines):
    for line in lines:
        if line.startswith(MESSAGE_PREFIXES + ("FAIL", "Error")) or ": error" in line.lower():
            return line.strip()[:200]
    return lines[-1].strip()[:200] if lines else "empty log"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Build and run the tests of dv/tests.txt.")
    parser.add_argument("names", nargs="*", help="tests to run (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default=os.path.join("build", "tests"))
    parser.add_argument("--list", action="append",
                        help="test list, given once or more (default: dv/tests.txt)")
    parser.add_argument("--seed", type=int, help="override the seed of every selected test")
    parser.add_argument("--timeout", type=float, default=900.0)
    parser.add_argument("--keep-cache", action="store_true",
                        help="keep each test's compiled simulation (about 150 MB a test)")
    args = parser.parse_args(argv)

    tests = []
    try:
        for path in args.list or [os.path.join(ROOT, "dv", "tests.txt")]:
            tests += parse_list(path)
    except (OSError, ValueError) as error:
        print(f"run_tests: {error}")
        print("0 passed, 1 failed")
        return 1
    twice = sorted(name for name, count in collections.Counter(t.name for t in tests).items()
                   if count > 1)
    if twice:
        print(f"run_tests: tests listed in more than one list: {' '.join(twice)}")
        print("0 passed, 1 failed")
        return 1
    if args.names:
        unknown = set(args.names) - {test.name for test in tests}
        if unknown:
            print(f"run_tests: unknown tests: {' '.join(sorted(unknown))}")
            print("0 passed, 1 failed")
            return 1
        tests = [test for test in tests if test.name in args.names]
    if args.seed is not None:
        for test in tests:
            test.seed = args.seed

    build = os.path.abspath(os.path.join(ROOT, args.build) if not os.path.isabs(args.build)
                            else args.build)
    os.makedirs(build, exist_ok=True)
    print(f"run_tests: {len(tests)} tests, {args.jobs} in parallel, build folder {build}",
          flush=True)
    for test in tests:
        if not os.path.isfile(os.path.join(ROOT, test.files[0])):
            print(f"run_tests: {test.name}: missing file list {test.files[0]}")

    products = model_tables(tests, build, args.jobs)

    results = {}
    done = [0]
    lock = threading.Lock()

    def job(test):
        outcome = run_test(test, build, products, args.timeout)
        # Drop the compiled simulation, because a full run would otherwise fill tens of GB
        if not args.keep_cache:
            shutil.rmtree(os.path.join(build, test.name, "cache"), ignore_errors=True)
        with lock:
            done[0] += 1
            result, reason, seconds, log_path = outcome
            if result == "shortfall" and test.known_issue:
                word = "KNOWN"
            else:
                word = "PASS" if result == "pass" else "FAIL"
            print(f"[{done[0]}/{len(tests)}] {word} {test.name}  {seconds:.1f} s  seed {test.seed}",
                  flush=True)
            if result == "pass" and test.known_issue:
                print("    met its figure, the known-issue mark can go", flush=True)
            elif word == "FAIL" and test.known_issue:
                print(f"    the mark excuses only a missed figure: {reason}", flush=True)
            elif result != "pass":
                print(f"    {reason}", flush=True)
            if result != "pass":
                print(f"    log: {os.path.relpath(log_path, ROOT)}", flush=True)
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # Start the longest tests first, so that none of them runs alone at the end
        futures = {pool.submit(job, test): test
                   for test in sorted(tests, key=lambda test: -test.weight)}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future].name] = future.result()

    passed = failed = known = 0
    marked = [test for test in tests if test.known_issue]
    for test in tests:
        result = results[test.name][0]
        if result == "pass":
            passed += 1
        elif result == "shortfall" and test.known_issue:
            known += 1
        else:
            failed += 1
    if marked:
        print("known issues:")
        for test in marked:
            result, reason = results[test.name][:2]
            if result == "pass":
                state = "passed, the mark can go"
            elif result == "shortfall":
                state = f"known, {reason}"
            else:
                state = "FAILED beyond its mark"
            print(f"  {test.name}: {state} ({test.known_issue})")
    print(f"{known} known issues, counted neither as passed nor as failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
