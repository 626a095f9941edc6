#!/usr/bin/env python3
"""Line, branch and cover point coverage in Verilator"""

import argparse
import collections
import concurrent.futures
import os
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(HERE))
import run_tests  # noqa: E402

RTL_PREFIX = "rtl/"
MESH_LIST = "rtl/bk_noc.f"
AXI_LIST = "rtl/bk_axi_noc.f"
AXI_TOP = "tb_axi_noc"
TOP_FILES = ("bk_axi_noc.sv", "bk_axi_pkg.sv")
GROUPS = ("mesh", "network interface", "AXI top")
BIND_FILE = os.path.join(HERE, "cover_bind.sv")
NI_BIND_FILE = os.path.join(HERE, "cover_bind_ni.sv")
WAIVER_FILE = os.path.join(HERE, "tool_waivers.txt")
PAST_PROBE = os.path.join(HERE, "past_in_generate.sv")
CONFIG_FILE = os.path.join(HERE, "coverage.vlt")
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # Leave out the data-flow optimizer, which stops with an internal error on some mesh sizes
    "-fno-dfg",
]
# The generated C++ is large (about 70 MB for a 4x4 mesh, and the testbench is one
# coroutine of 100,000 lines), so it is compiled without optimization: a model then
# builds in a fraction of the time, and the tests are short.
OPT_MAKEFILE = """OPT_FAST = -O0
OPT_SLOW = -O0
OPT_GLOBAL = -O0
"""
LINE_PAGE = "v_line"
BRANCH_PAGE = "v_branch"
USER_PAGE = "v_user"


class Failure(Exception):
    pass


# Builds: one Verilator model per top, file lists and parameters

def build_key(test):
    return (test.top, tuple(test.files), tuple(sorted(test.params.items())))


def build_label(key):
    top, _, params = key
    words = [top] + [f"{name}{value}" for name, value in params]
    return "-".join(words)


def flavour_of(test):
    """The product build that a test exercises."""
    if test.top == AXI_TOP:
        return "axi-top"
    if test.params.get("BEAD_MIGRATION") == "0":
        return "static-bead"
    if test.params.get("RUNTIME_RETIRE") == "0":
        return "no-retire"
    return "default"


def reads_list(file_lists, wanted):
    """True when one of the file lists reads the file list wanted, at any depth."""
    pending = [os.path.join(ROOT, name) for name in file_lists]
    seen = set()
    while pending:
        path = os.path.normpath(pending.pop())
        if path in seen:
            continue
        seen.add(path)
        if path == os.path.normpath(os.path.join(ROOT, wanted)):
            return True
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split("//")[0].split()
                if len(words) == 2 and words[0] in ("-F", "-f"):
                    pending.append(os.path.join(os.path.dirname(path), words[1]))
    return False


def compile_model(key, build, jobs):
    top, files, params = key
    folder = os.path.join(build, "models", build_label(key))
    os.makedirs(folder, exist_ok=True)
    objects = os.path.join(folder, "obj")
    command = ["verilator"] + VERILATOR_FLAGS + [
        "--top-module", top, "--Mdir", objects,
        "-o", "sim", CONFIG_FILE, "-F", os.path.join(ROOT, run_tests.RTL_LIST)]
    for name, value in params:
        command.append(f"-G{name}={value}")
    for file_list in files:
        command += ["-F", os.path.join(ROOT, file_list)]
    command.append(BIND_FILE)
    if reads_list(files, AXI_LIST):
        command.append(NI_BIND_FILE)
    prefix = f"V{top}"
    options = os.path.join(folder, "options.mk")
    with open(options, "w", encoding="utf-8") as handle:
        handle.write(OPT_MAKEFILE)
    make = ["make", "-C", objects, "-f", f"{prefix}.mk", "-f", options, "-j", str(jobs)]
    log_path = os.path.join(folder, "build.log")
    started = time.monotonic()
    status = 0
    with open(log_path, "w", encoding="utf-8") as log:
        for step in (command, make):
            log.write(" ".join(shlex.quote(word) for word in step) + "\n")
            log.flush()
            try:
                status = subprocess.run(step, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=3600).returncode
            except (OSError, subprocess.TimeoutExpired) as error:
                return None, f"cannot build: {error}", time.monotonic() - started
            if status != 0:
                break
    binary = os.path.join(objects, "sim")
    if status != 0 or not os.path.isfile(binary):
        return None, f"build failed with status {status}, log {log_path}", \
            time.monotonic() - started
    return binary, "", time.monotonic() - started


# Tests

def run_one(test, binary, build, products, default_timeout, waivers):
    folder = os.path.join(build, "runs", test.name)
    os.makedirs(folder, exist_ok=True)
    data_path = os.path.join(folder, "coverage.dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    # Let a failed assertion run on to the end, so that the coverage of a failing test
    # is still written; the log decides the verdict
    command = [binary, f"+verilator+seed+{test.seed}", "+verilator+error+limit+1000",
               f"+verilator+coverage+file+{data_path}"] + test.plusargs
    command += run_tests.model_plusargs(test, products)
    log_path = os.path.join(folder, "sim.log")
    timeout = test.timeout or default_timeout
    started = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(f"test {test.name} seed {test.seed}\n")
        log.write(" ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, f"time-out after {timeout:.0f} s", time.monotonic() - started, None
    seconds = time.monotonic() - started
    with open(log_path, encoding="utf-8", errors="replace") as log:
        lines = [line.rstrip("\n") for line in log]
    errors = [line for line in lines if line.startswith("%Error") or "Assertion failed" in line]
    waived = [line for line in errors if waived_by(line, waivers)]
    errors = [line for line in errors if line not in waived]
    data = data_path if os.path.isfile(data_path) else None
    if status != 0:
        return False, f"exit status {status}: {run_tests.first_error(lines)}", seconds, data
    if errors:
        return False, f"{len(errors)} errors, first: {errors[0][:200]}", seconds, data
    if f"PASS {test.test_plusarg}" not in (line.strip() for line in lines):
        return False, f"no PASS line: {run_tests.first_error(lines)}", seconds, None
    if not data:
        return False, "no coverage data written", seconds, None
    return True, f"{len(waived)} waived assertion failures" if waived else "", seconds, data


def waived_by(line, waivers):
    """True for a failed assertion whose instance path ends in a waived suffix."""
    if "Assertion failed in " not in line:
        return False
    path = line.split("Assertion failed in ", 1)[1].split(":", 1)[0]
    return any(path.endswith(suffix) for suffix in waivers)


def read_waivers(path):
    rows = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = [word.strip() for word in line.rstrip("\n").split("|")]
            if len(words) != 2 or not all(words):
                raise Failure(f"{path}:{number}: expected 'INSTANCE SUFFIX | REASON'")
            rows[words[0]] = words[1]
    return rows


def probe_past(build, waivers):
    """Build the sampled-value probe and check that the simulator still shows the fault that
    the waivers stand for: a wrong $past in the second pass of a generate loop only."""
    folder = os.path.join(build, "probe")
    shutil.rmtree(folder, ignore_errors=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "--top-module", "past_in_generate", "--Mdir", folder, "-o", "sim", PAST_PROBE]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    binary = os.path.join(folder, "sim")
    if result.returncode != 0 or not os.path.isfile(binary):
        raise Failure(f"the sampled-value probe did not build: {result.stdout[-500:]}"
                      f"{result.stderr[-500:]}")
    result = subprocess.run([binary, "+verilator+error+limit+1000"], cwd=folder,
                            capture_output=True, text=True, timeout=60)
    lines = (result.stdout + result.stderr).splitlines()
    first = [line for line in lines if "g_copy[0]" in line and "Assertion failed" in line]
    second = [line for line in lines if "g_copy[1]" in line and "Assertion failed" in line]
    if "PASS past_in_generate" not in lines or first:
        raise Failure("the sampled-value probe gave an unexpected result")
    if waivers and not second:
        raise Failure(f"the simulator now samples $past right in a generate loop, so the "
                      f"entries of {os.path.relpath(WAIVER_FILE, ROOT)} must go")
    if second and not waivers:
        print("coverage: $past in a generate loop is wrong in this simulator and no "
              "assertion is waived", flush=True)
    print(f"coverage: sampled-value probe: {len(second)} false failures in the second "
          f"pass of a generate loop, {len(waivers)} assertions waived", flush=True)


# Coverage data

def parse_data(path):
    """Return {point key: count} of one coverage.dat, summed over instances."""
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            if not line.startswith("C '") or "' " not in line:
                raise Failure(f"{path}:{number}: unparsed record")
            text, _, count = line[3:].rpartition("' ")
            fields = {}
            for item in text.split("\x01"):
                if not item:
                    continue
                name, separator, value = item.partition("\x02")
                if not separator:
                    raise Failure(f"{path}:{number}: unparsed field '{item}'")
                fields[name] = value
            try:
                count = int(count)
                page = fields["page"].split("/")[0]
                key = (page, os.path.relpath(os.path.join(ROOT, fields["f"]), ROOT)
                       if not os.path.isabs(fields["f"]) else os.path.relpath(fields["f"], ROOT),
                       int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""),
                       fields.get("S", ""))
            except (KeyError, ValueError) as error:
                raise Failure(f"{path}:{number}: unparsed record ({error})") from error
            points[key] += count
    return points


def read_exclusions(path):
    """Return the exclusions as (file, text, reason, file line number)."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = [word.strip() for word in line.rstrip("\n").split("|")]
            if len(words) != 3 or not all(words):
                raise Failure(f"{path}:{number}: expected 'FILE | LINE TEXT | REASON'")
            rows.append((words[0], words[1], words[2], number))
    return rows


def resolve_exclusions(rows, path):
    """Map each exclusion to the source lines whose stripped text it matches."""
    excluded = {}
    stale = []
    cache = {}
    for file_name, text, reason, number in rows:
        if file_name not in cache:
            source = os.path.join(ROOT, file_name)
            if not os.path.isfile(source):
                stale.append(f"{path}:{number}: no file {file_name}")
                cache[file_name] = []
                continue
            with open(source, encoding="utf-8") as handle:
                cache[file_name] = [line.strip() for line in handle]
        hits = [index + 1 for index, line in enumerate(cache[file_name]) if line == text]
        if not hits:
            stale.append(f"{path}:{number}: no line '{text}' in {file_name}")
        for line in hits:
            excluded[(file_name, line)] = reason
    return excluded, stale


def read_known_misses(path):
    rows = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = [word.strip() for word in line.rstrip("\n").split("|")]
            if len(words) != 3 or not all(words):
                raise Failure(f"{path}:{number}: expected 'FILE | COVER NAME | REASON'")
            rows[(words[0], words[1])] = (words[2], number)
    return rows


def lines_of(key):
    """Source lines a line point stands for: its S list of lines and ranges, else its own
    line."""
    span = key[5]
    if not span:
        return [key[2]]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        try:
            lines += range(int(first), int(last or first) + 1)
        except ValueError as error:
            raise Failure(f"unparsed line list '{span}' in {key[1]}") from error
    return lines


def figures(points, excluded):
    """Per-file line and branch figures over the RTL: {file: [lines hit, lines, branches hit,
    branches]}, and the uncovered lines and branches."""
    line_state = {}
    branch_state = {}
    for key, count in points.items():
        page, file_name = key[0], key[1]
        if not file_name.startswith(RTL_PREFIX):
            continue
        if page == LINE_PAGE:
            for line in lines_of(key):
                if (file_name, line) in excluded:
                    continue
                spot = (file_name, line)
                line_state[spot] = line_state.get(spot, True) and count > 0
        elif page == BRANCH_PAGE:
            if (file_name, key[2]) in excluded:
                continue
            spot = key[1:5]
            branch_state[spot] = branch_state.get(spot, False) or count > 0
        elif page != USER_PAGE:
            raise Failure(f"unknown coverage page '{page}' at {file_name}:{key[2]}")
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (file_name, line), hit in line_state.items():
        table[file_name][0] += hit
        table[file_name][1] += 1
        if not hit:
            missed.append((file_name, line, "line"))
    for (file_name, line, column, comment), hit in branch_state.items():
        table[file_name][2] += hit
        table[file_name][3] += 1
        if not hit:
            missed.append((file_name, line, f"branch {comment} col {column}"))
    return table, sorted(set(missed))


def read_groups():
    """Unit group of each RTL file, from the mesh and AXI top file lists."""
    groups = {}
    for list_name, group in ((MESH_LIST, "mesh"), (AXI_LIST, "network interface")):
        with open(os.path.join(ROOT, list_name), encoding="utf-8") as handle:
            for line in handle:
                name = line.split("//")[0].strip()
                if not name or name.startswith(("-", "+")):
                    continue
                path = os.path.relpath(os.path.join(ROOT, os.path.dirname(list_name), name), ROOT)
                groups.setdefault(path, "AXI top" if os.path.basename(path) in TOP_FILES
                                  else group)
    return groups


def group_tables(table, groups):
    """Sum the per-file figures by unit group; files of no group are returned apart."""
    sums = {group: [0, 0, 0, 0] for group in GROUPS}
    strays = []
    for file_name, row in table.items():
        group = groups.get(file_name)
        if group is None:
            strays.append(file_name)
            continue
        for index in range(4):
            sums[group][index] += row[index]
    return sums, sorted(strays)


def total(table):
    sums = [sum(row[index] for row in table.values()) for index in range(4)]
    return sums


def percent(hit, count):
    return 100.0 * hit / count if count else 0.0


def cover_points(points):
    """Cover property points by (file, name): hit count."""
    found = collections.Counter()
    for key, count in points.items():
        if key[0] == USER_PAGE and key[1].startswith((RTL_PREFIX, "dv/coverage/")):
            found[(key[1], key[4])] += count
    return found


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run the coverage tests in Verilator.")
    parser.add_argument("names", nargs="*", help="tests to run (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default=os.path.join("build", "coverage"))
    parser.add_argument("--list", default=os.path.join(HERE, "tests.txt"))
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions.txt"))
    parser.add_argument("--known-misses", default=os.path.join(HERE, "known_misses.txt"))
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--timeout", type=float, default=900.0)
    parser.add_argument("--report-missed", type=int, default=40,
                        help="uncovered lines and branches to list")
    args = parser.parse_args(argv)
    started = time.monotonic()
    try:
        return run(args, started)
    except (Failure, OSError, ValueError) as error:
        print(f"coverage: {error}")
        print("coverage: FAIL")
        return 1


def run(args, started):
    if shutil.which("verilator") is None or shutil.which("verilator_coverage") is None:
        raise Failure("verilator and verilator_coverage must be on PATH")
    for path in (BIND_FILE, NI_BIND_FILE, CONFIG_FILE, WAIVER_FILE, PAST_PROBE, args.exclusions,
                 args.known_misses, args.list):
        if not os.path.isfile(path):
            raise Failure(f"missing file {path}")
    tests = run_tests.parse_list(args.list)
    if args.names:
        unknown = set(args.names) - {test.name for test in tests}
        if unknown:
            raise Failure(f"unknown tests: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test.name in args.names]
    if not tests:
        raise Failure("no tests selected")
    for test in tests:
        if test.random_init or test.known_issue:
            raise Failure(f"{test.name}: random-init and known-issue tests are not run here")
    excluded, stale = resolve_exclusions(read_exclusions(args.exclusions), args.exclusions)
    known_misses = read_known_misses(args.known_misses)
    waivers = read_waivers(WAIVER_FILE)
    for suffix in waivers:
        label = suffix.rsplit(".", 1)[-1]
        if not any(f"{label} :" in open(os.path.join(ROOT, RTL_PREFIX, name),
                                        encoding="utf-8").read()
                   for name in os.listdir(os.path.join(ROOT, RTL_PREFIX))
                   if name.endswith(".sv")):
            stale.append(f"{os.path.relpath(WAIVER_FILE, ROOT)}: no assertion {label} in the RTL")

    build = os.path.abspath(os.path.join(ROOT, args.build))
    os.makedirs(build, exist_ok=True)
    probe_past(build, waivers)
    keys = sorted({build_key(test) for test in tests})
    print(f"coverage: {len(tests)} tests on {len(keys)} models, {args.jobs} jobs, "
          f"build folder {build}", flush=True)

    # Compile the models and generate the model tables side by side. A test starts as
    # soon as its model is built. Every build holds its share of the job slots and every
    # test one slot, so that no more than --jobs processes run at a time.
    # The AXI top's model has the most C++ by far, so it starts first and takes half
    # of the slots for its compiler.
    build_workers = max(1, min(len(keys), args.jobs))
    jobs_each = max(1, args.jobs // build_workers)
    shares = {key: max(jobs_each, args.jobs // 2) if key[0] == AXI_TOP else jobs_each
              for key in keys}
    keys.sort(key=lambda key: -shares[key])
    slots = threading.Semaphore(args.jobs)
    taking = threading.Lock()
    lock = threading.Lock()
    failures = []
    results = {}
    done = [0]

    def build_job(key):
        with taking:
            for _ in range(shares[key]):
                slots.acquire()
        try:
            binary, reason, seconds = compile_model(key, build, shares[key])
        finally:
            for _ in range(shares[key]):
                slots.release()
        with lock:
            print(f"coverage: model {build_label(key)} {'built' if binary else 'FAILED'} in "
                  f"{seconds:.0f} s", flush=True)
            if not binary:
                failures.append(f"model {build_label(key)}: {reason}")
        return binary

    def test_job(test, compiles, products):
        binary = compiles[build_key(test)].result()
        if binary is None:
            outcome = (False, "its model did not build", 0.0, None)
        else:
            with slots:
                outcome = run_one(test, binary, build, products, args.timeout, waivers)
        with lock:
            done[0] += 1
            word = "PASS" if outcome[0] else "FAIL"
            print(f"[{done[0]}/{len(tests)}] {word} {test.name}  {outcome[2]:.1f} s  "
                  f"seed {test.seed}", flush=True)
            if outcome[1]:
                print(f"    {outcome[1]}", flush=True)
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=build_workers) as builds, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runs:
        compiles = {key: builds.submit(build_job, key) for key in keys}
        with slots:
            products = run_tests.model_tables(tests, build)
        futures = {runs.submit(test_job, test, compiles, products): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future].name] = future.result()
    for test in tests:
        if not results[test.name][0]:
            failures.append(f"test {test.name}: {results[test.name][1]}")

    # Merge per build and over all builds
    merged_dir = os.path.join(build, "merged")
    os.makedirs(merged_dir, exist_ok=True)
    per_flavour = collections.defaultdict(list)
    for test in tests:
        if results[test.name][3]:
            per_flavour[flavour_of(test)].append(results[test.name][3])
    all_points = collections.Counter()
    flavour_tables = {}
    for flavour in sorted(per_flavour):
        points = collections.Counter()
        for path in per_flavour[flavour]:
            points.update(parse_data(path))
        all_points.update(points)
        flavour_tables[flavour] = figures(points, excluded)[0]
    data_files = [path for paths in per_flavour.values() for path in paths]
    if data_files:
        merged = os.path.join(merged_dir, "coverage.dat")
        status = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                                capture_output=True, text=True)
        if status.returncode != 0:
            failures.append(f"verilator_coverage merge failed: {status.stdout}{status.stderr}")
        else:
            subprocess.run(["verilator_coverage", "--annotate",
                            os.path.join(merged_dir, "annotated"), merged],
                           capture_output=True, text=True)
    table, missed = figures(all_points, excluded)

    # Report
    print()
    print("coverage: per file, all builds merged")
    print(f"  {'file':28} {'lines':>16} {'branches':>16}")
    for file_name in sorted(table):
        row = table[file_name]
        print(f"  {file_name:28} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}%"
              f" {row[2]:4}/{row[3]:<4} {percent(row[2], row[3]):5.1f}%")
    for flavour, flavour_table in sorted(flavour_tables.items()):
        sums = total(flavour_table)
        print(f"coverage: build {flavour:12} lines {percent(sums[0], sums[1]):5.1f}% "
              f"({sums[0]}/{sums[1]}), branches {percent(sums[2], sums[3]):5.1f}% "
              f"({sums[2]}/{sums[3]}), {len(per_flavour[flavour])} tests")
    group_sums, strays = group_tables(table, read_groups())
    for group in GROUPS:
        row = group_sums[group]
        print(f"coverage: group {group:18} lines {percent(row[0], row[1]):5.1f}% "
              f"({row[0]}/{row[1]}), branches {percent(row[2], row[3]):5.1f}% "
              f"({row[2]}/{row[3]})")
    sums = total(table)
    line_figure = percent(sums[0], sums[1])
    branch_figure = percent(sums[2], sums[3])
    print(f"coverage: merged             lines {line_figure:5.1f}% ({sums[0]}/{sums[1]}), "
          f"branches {branch_figure:5.1f}% ({sums[2]}/{sums[3]})")
    print(f"coverage: {len(excluded)} lines excluded by {os.path.relpath(args.exclusions, ROOT)}")
    if missed:
        print(f"coverage: first {min(len(missed), args.report_missed)} of {len(missed)} "
              "uncovered lines and branches (annotated sources in "
              f"{os.path.relpath(os.path.join(merged_dir, 'annotated'), ROOT)})")
        for file_name, line, what in missed[:args.report_missed]:
            print(f"    {file_name}:{line} {what}")

    # Cover points of the RTL and of the bind file
    found = cover_points(all_points)
    hit = sum(1 for count in found.values() if count)
    print(f"coverage: cover points {hit} of {len(found)} hit")
    for (file_name, name), count in sorted(found.items()):
        known = known_misses.get((file_name, name))
        if count:
            state = "hit" if not known else "hit, the known-miss entry can go"
        else:
            state = f"MISSED (known: {known[0]})" if known else "MISSED"
            if not known:
                failures.append(f"cover point {name} in {file_name} missed")
        print(f"    {file_name} {name}: {count} {state}")
    for (file_name, name), (reason, number) in sorted(known_misses.items()):
        if (file_name, name) not in found:
            stale.append(f"{args.known_misses}:{number}: no cover point {name} in {file_name}")

    failures += stale
    if sums[1] == 0 or sums[3] == 0:
        failures.append("no line or branch points over the RTL")
    for file_name in strays:
        failures.append(f"{file_name} belongs to no unit group")
    for group in GROUPS:
        row = group_sums[group]
        if row[1] == 0 or row[3] == 0:
            if not args.names:
                failures.append(f"no line or branch points in the {group} group")
            continue
        if percent(row[0], row[1]) < args.minimum:
            failures.append(f"{group} line coverage {percent(row[0], row[1]):.1f}% below "
                            f"{args.minimum:.0f}%")
        if percent(row[2], row[3]) < args.minimum:
            failures.append(f"{group} branch coverage {percent(row[2], row[3]):.1f}% below "
                            f"{args.minimum:.0f}%")
    if line_figure < args.minimum:
        failures.append(f"line coverage {line_figure:.1f}% below {args.minimum:.0f}%")
    if branch_figure < args.minimum:
        failures.append(f"branch coverage {branch_figure:.1f}% below {args.minimum:.0f}%")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"coverage: {time.monotonic() - started:.0f} s in all, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s of processor time")
    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: FAIL" if failures else "coverage: PASS")
    passed = sum(1 for test in tests if results[test.name][0])
    print(f"{passed} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
