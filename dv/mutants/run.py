#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.dont_write_bytecode = True
from draw import UNITS, block_of, build_of, counted, read_table, share_lines, write_table  # noqa: E402

COPIED = ("rtl", "dv", "tools")
IGNORED = shutil.ignore_patterns("__pycache__", "*.pyc", "mutants.tsv")


def copy_tree(target, rtl):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for folder in COPIED:
        source = rtl if folder == "rtl" else ROOT / folder
        shutil.copytree(source, target / folder, ignore=IGNORED)


def apply(row, tree):
    """Change the row's line in the copy; return an error text or None."""
    path = tree / row["file"]
    if not path.exists():
        return f"{row['file']} does not exist"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not 0 < number <= len(lines) or lines[number - 1].strip() != row["old"]:
        found = lines[number - 1].strip() if 0 < number <= len(lines) else "past the end"
        return f"line {number} of {row['file']} is '{found}', not '{row['old']}'"
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    ending = "\n" if original.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return None


TEST_LISTS = (ROOT / "dv" / "tests.txt", ROOT / "dv" / "axi" / "tests.txt")


def test_lines():
    lines = {}
    for raw in "\n".join(path.read_text() for path in TEST_LISTS if path.exists()).splitlines():
        words = shlex.split(raw, comments=True)
        if words:
            lines[words[0]] = words
    return lines


def one_test_list(words, timeout, path):
    # Keep a known-issue mark, which excuses only a missed figure, and let the runner time the test
    kept = [word for word in words if not word.startswith("timeout=")]
    kept.append(f"timeout={timeout:.0f}")
    path.write_text(" ".join(shlex.quote(word) for word in kept) + "\n")


def run_command(command, cwd, log_path, timeout):
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
    return status


def builds(tree, file_name, log_path):
    top, lists = build_of(file_name)
    command = ["bash", "tools/sim.sh", "--build", str(tree / "build" / "elab"), "--top", top,
               "--lint-only"]
    for name in lists:
        command += ["-F", f"rtl/{name}"]
    return run_command(command, tree, log_path, 600) == 0


def run_one_test(tree, words, timeout, log_path):
    """Run one test in a tree through the test runner.

    Return passed, known (a marked test that missed only its figure), timeout or failed.
    """
    name = words[0]
    list_path = tree / f"list_{name}.txt"
    one_test_list(words, timeout, list_path)
    command = [sys.executable, "dv/run_tests.py", "--build", str(tree / "build" / "tests"),
               "--list", str(list_path), "-j", "1"]
    status = run_command(command, tree, log_path, timeout + 600)
    text = log_path.read_text(errors="replace")
    if status is None or "time-out after" in text:
        return "timeout"
    verdicts = re.findall(rf"^\[\d+/\d+\] (PASS|KNOWN|FAIL) {re.escape(name)}\s", text,
                          re.MULTILINE)
    if status == 0 and verdicts == ["PASS"]:
        return "passed"
    if status == 0 and verdicts == ["KNOWN"]:
        return "known"
    return "failed"


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test.")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--test", nargs="*", default=[],
                        help="tests for rows with an empty caught-by column, tried in order")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"), help="RTL folder to mutate")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=float,
                        help="wall-clock limit of one test in seconds (default five times the "
                             "unchanged run, at least 120)")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--record", action="store_true",
                        help="write the killing test into empty caught-by cells")
    args = parser.parse_args()

    table = Path(args.table)
    if not table.exists():
        print(f"run: no mutant table {table}")
        return 1
    rows, dropped = read_table(table)
    units = {unit for unit, _, _, _ in UNITS}
    for unit in args.units or []:
        if unit not in units:
            print(f"run: unknown unit {unit}")
            return 1
    selected = [row for row in rows
                if (not args.units or row["unit"] in args.units)
                and (not args.ids or row["id"] in args.ids)]
    if not selected:
        print("run: no rows selected")
        return 1

    tests = test_lines()
    rtl = Path(args.rtl).resolve()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    waived = [row for row in rows if row["caught_by"].startswith("waived:")]
    if len(waived) > 2:
        print(f"run: {len(waived)} rows are waived, at most 2 may be")
        return 1
    # A row marked "survives: TESTS: reason" is a listed survivor, run and reported
    listed = {row["id"]: row["caught_by"].split(":", 2)
              for row in rows if row["caught_by"].startswith("survives:")}
    # A row marked "equivalent: reason" is proven equivalent by equiv.py instead of a test
    equivalent = {row["id"] for row in rows if row["caught_by"].startswith("equivalent:")}
    plan = {}
    for row in selected:
        if row in waived or row["id"] in equivalent:
            plan[row["id"]] = ([], [])
            continue
        if row["id"] in listed:
            names = [name.strip() for name in listed[row["id"]][1].split(",") if name.strip()]
        else:
            names = [name for name in row["caught_by"].split(",") if name] or args.test
        missing = [name for name in names if name not in tests]
        plan[row["id"]] = (names, missing)
    needed = sorted({name for names, missing in plan.values() for name in names if name in tests})
    print(f"run: {len(selected)} mutants, tests {' '.join(needed) or 'none'}, "
          f"{args.jobs} in parallel, build folder {build}", flush=True)

    # Run every test on the unchanged RTL first, so a failure can be laid to the mutant
    baseline = build / "baseline"
    copy_tree(baseline, rtl)
    limits = {}
    broken = set()
    for name in needed:
        started = time.monotonic()
        outcome = run_one_test(baseline, tests[name], args.timeout or 3600,
                               baseline / f"{name}.log")
        seconds = time.monotonic() - started
        limits[name] = args.timeout or max(120.0, 5 * seconds)
        print(f"run: unchanged RTL, {name} {outcome} in {seconds:.0f} s", flush=True)
        if outcome not in ("passed", "known"):
            broken.add(name)

    results = {}
    lock = threading.Lock()

    def job(row):
        names, missing = plan[row["id"]]
        tree = build / row["id"]
        started = time.monotonic()
        if row in waived:
            outcome = ("waived", row["caught_by"][len("waived:"):].strip())
        elif row["id"] in equivalent:
            tree.mkdir(parents=True, exist_ok=True)
            proof = [sys.executable, str(HERE / "equiv.py"), "--table", str(table), "--build",
                     str(build / "equiv"), row["id"]]
            result = run_command(proof, ROOT, tree / "equiv.log", 1800)
            outcome = (("equivalent", "proven by equiv.py") if result == 0
                       else ("survived", f"equivalence not proven, see {tree / 'equiv.log'}"))
        elif missing:
            outcome = ("no test", f"unknown test {' '.join(missing)}")
        elif not names:
            outcome = ("no test", "caught-by is empty and no --test was given")
        elif any(name in broken for name in names):
            outcome = ("no test", "a test fails on the unchanged RTL")
        else:
            copy_tree(tree, rtl)
            error = apply(row, tree)
            if error:
                outcome = ("stale", error)
            elif not builds(tree, row["file"], tree / "elab.log"):
                outcome = ("build error", f"see {tree / 'elab.log'}")
            else:
                outcome = ("survived", " ".join(names))
                if row["id"] in listed:
                    outcome = ("known survivor", listed[row["id"]][2].strip())
                for name in names:
                    result = run_one_test(tree, tests[name], limits[name], tree / f"{name}.log")
                    if result == "failed":
                        outcome = ("killed", name)
                        break
                    if result == "timeout":
                        outcome = ("timeout", f"{name} ran past {limits[name]:.0f} s")
                        break
        with lock:
            results[row["id"]] = outcome
            print(f"{row['id']} {row['unit']} {row['class']} {row['file']}:{row['line']} "
                  f"{row['operator']}: {outcome[0]} ({outcome[1]}) "
                  f"{time.monotonic() - started:.0f} s{'' if counted(row) else ', not counted'}",
                  flush=True)
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(job, selected))

    # Summary
    counts = {}
    for state, _ in results.values():
        counts[state] = counts.get(state, 0) + 1
    print("run: " + ", ".join(f"{count} {state}" for state, count in sorted(counts.items())))
    if args.record:
        for row in selected:
            state, detail = results[row["id"]]
            if state == "killed" and (not row["caught_by"] or row["id"] in listed):
                row["caught_by"] = detail
        write_table(table, rows, dropped)
        print(f"run: recorded the killing tests in {table}")
    passed = counts.get("killed", 0) + counts.get("waived", 0) + counts.get("equivalent", 0)
    known = counts.get("known survivor", 0)

    # Shares of the whole table, and the rows of this run that count toward them
    for line in share_lines(rows):
        print(f"run: table, {line}")
    good = ("killed", "waived", "equivalent")
    for block in ("mesh", "interface"):
        mine = [row for row in selected if counted(row) and block_of(row["unit"]) == block]
        if mine:
            print(f"run: {block}, {sum(results[row['id']][0] in good for row in mine)} of the "
                  f"{len(mine)} counted rows run here passed, "
                  f"{sum(results[row['id']][0] in good and row['class'] == 'control' for row in mine)} "
                  f"of them control")
    uncounted = [row["id"] for row in selected if not counted(row)]
    if uncounted:
        print(f"run: not counted toward a share: {' '.join(uncounted)}")
    if known:
        print("run: listed survivors (known issues):")
        for row in selected:
            if results[row["id"]][0] == "known survivor":
                print(f"  {row['id']}: {results[row['id']][1]}")
    print(f"{passed} passed, {len(selected) - passed - known} failed")
    return 0 if passed + known == len(selected) else 1


if __name__ == "__main__":
    sys.exit(main())
