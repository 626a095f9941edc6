#!/usr/bin/env python3
"""Run the formal proofs of dv/formal"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
STRIP = os.path.join(HERE, "strip_sva.py")
FAULTS = os.path.join(HERE, "gen_delivery_faults.py")
# Wall-clock margin over the timeout that each .sby file sets for its engines
MARGIN_S = 60


class Proof:
    def __init__(self, sby, task):
        self.sby = sby
        self.task = task
        self.options = read_options(sby, task)
        self.engine = read_engine(sby, task)

    @property
    def name(self):
        base = os.path.splitext(os.path.basename(self.sby))[0]
        return f"{base}_{self.task}" if self.task else base

    @property
    def depth(self):
        if self.options.get("mode") == "bmc" or "bmc" in self.engine:
            return f"depth {self.options.get('depth', '20')}"
        if self.engine.startswith("abc pdr"):
            return "unbounded"
        return f"k-induction, depth {self.options.get('depth', '20')}"

    @property
    def long(self):
        return bool(self.task) and self.task.endswith("_long")

    @property
    def timeout(self):
        return int(self.options.get("timeout", "600"))


def sections(path):
    """Return each [section] of a .sby file as a list of lines"""
    result = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            header = re.fullmatch(r"\[(\w+)(?: .*)?\]", line.strip())
            if header:
                current = header.group(1)
                result.setdefault(current, [])
            elif current and line.strip() and not line.lstrip().startswith("#"):
                result[current].append(line.strip())
    return result


def for_task(lines, task, tasks=()):
    """Keep the lines that apply to a task and drop their task prefix"""
    kept = []
    for line in lines:
        match = re.match(r"([\w ]+):\s*(.*)", line)
        if match and not match.group(2).startswith(":"):
            names = match.group(1).split()
            if len(names) == 1 or all(name in tasks for name in names):
                if task in names:
                    kept.append(match.group(2))
                continue
        kept.append(line)
    return kept


def read_tasks(path):
    return sections(path).get("tasks", [])


def read_options(path, task):
    options = {}
    for line in for_task(sections(path).get("options", []), task, read_tasks(path)):
        key, _, value = line.partition(" ")
        options[key] = value.strip()
    return options


def read_engine(path, task):
    engines = for_task(sections(path).get("engines", []), task, read_tasks(path))
    if len(engines) != 1:
        sys.exit(f"formal: {path} must name exactly one engine")
    return engines[0]


def prepare(build):
    """Lay out the stripped RTL, the wrappers and the .sby files in the build folder"""
    rtl = os.path.join(build, "rtl")
    if os.path.isdir(rtl):
        shutil.rmtree(rtl)
    sources = sorted(glob.glob(os.path.join(ROOT, "rtl", "*.sv")))
    if not sources:
        sys.exit("formal: no RTL found")
    subprocess.run([sys.executable, STRIP, "--out", rtl] + sources, check=True,
                   stdout=subprocess.DEVNULL)
    for path in glob.glob(os.path.join(HERE, "*.sv")):
        shutil.copy(path, rtl)
    subprocess.run([sys.executable, FAULTS, "--out", os.path.join(rtl, "fv_delivery_faults.svh")],
                   check=True)
    # Start each .sby file with a fresh status database, which its tasks share
    for path in glob.glob(os.path.join(HERE, "*.sby")):
        shutil.copy(path, build)
        status = os.path.join(build, os.path.splitext(os.path.basename(path))[0])
        if os.path.isdir(status):
            shutil.rmtree(status)


def run(proof, build):
    """Run one proof and return its status and elapsed seconds"""
    sby = os.path.basename(proof.sby)
    # Give each task its own copy of its .sby file, and so its own status
    # database, because tasks that start together on one database can fail
    # with an SQLite I/O error
    if proof.task:
        copy = f"{proof.name}.sby"
        shutil.copy(os.path.join(build, sby), os.path.join(build, copy))
        status = os.path.join(build, proof.name)
        if os.path.isdir(status):
            shutil.rmtree(status)
        sby = copy
    command = ["sby", "-f", sby] + ([proof.task] if proof.task else [])
    log_path = os.path.join(build, proof.name + ".log")
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            done = subprocess.run(command, cwd=build, stdout=log, stderr=subprocess.STDOUT,
                                  env=env, timeout=proof.timeout + MARGIN_S,
                                  start_new_session=True)
        except subprocess.TimeoutExpired:
            return "TIMEOUT", time.monotonic() - start
        except OSError as error:
            return f"ERROR ({error})", time.monotonic() - start
    elapsed = time.monotonic() - start
    with open(log_path, encoding="utf-8") as log:
        text = log.read()
    match = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    if not match:
        return f"ERROR (no result, exit {done.returncode})", elapsed
    status = match.group(1)
    if status == "PASS" and done.returncode != 0:
        return f"ERROR (exit {done.returncode})", elapsed
    if status == "FAIL":
        failed = re.findall(r"failed assertion (\S+).* step (\d+)", text)
        if failed:
            status += " " + ", ".join(f"{name} at step {step}" for name, step in failed[:3])
    return status, elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--long", action="store_true",
                        help="run the deeper proofs that are kept out of make formal")
    parser.add_argument("names", nargs="*", help="proofs to run, all when empty")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        sys.exit("formal: sby is not installed")
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    prepare(build)

    proofs = []
    for path in sorted(glob.glob(os.path.join(HERE, "*.sby"))):
        for task in read_tasks(path) or [None]:
            proofs.append(Proof(os.path.join(build, os.path.basename(path)), task))
    if args.names:
        unknown = set(args.names) - {proof.name for proof in proofs}
        if unknown:
            sys.exit(f"formal: unknown proofs {' '.join(sorted(unknown))}")
        proofs = [proof for proof in proofs if proof.name in args.names]
    else:
        proofs = [proof for proof in proofs if proof.long == args.long]
    if not proofs:
        sys.exit("formal: no proofs found")

    # Start the longest proofs first
    proofs.sort(key=lambda proof: -proof.timeout)
    print(f"formal: {len(proofs)} proofs, {args.jobs} at a time, logs in {build}", flush=True)
    passed = failed = 0
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run, proof, build): proof for proof in proofs}
        for future in concurrent.futures.as_completed(futures):
            proof = futures[future]
            status, elapsed = future.result()
            if status == "PASS":
                passed += 1
            else:
                failed += 1
            print(f"formal: {proof.name:<20} {status} ({proof.engine}, {proof.depth}, "
                  f"{elapsed:.0f} s)", flush=True)
    print(f"{passed} passed, {failed} failed in {time.monotonic() - started:.0f} s")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
