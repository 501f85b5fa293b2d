#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test.

Only rows of the units named in active_units.txt run. A mutant is killed when
its test fails, including by the testbench's cycle watchdog. A build error or
a wall-clock time-out is no kill and fails the run, as does a row whose line
no longer holds its old text. A survivor fails the run unless waivers.txt
names it with a reason (at most two).
"""

import concurrent.futures
import csv
import os
import shlex
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
ACTIVE = os.path.join(HERE, "active_units.txt")
WAIVERS = os.path.join(HERE, "waivers.txt")
RUN_TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "600"))
MAX_WAIVERS = 2


def read_list(path):
    entries = {}
    if not os.path.exists(path):
        return entries
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                entries[name] = reason.strip()
    return entries


def read_table():
    with open(TABLE, encoding="utf-8") as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))
    return rows


def make_value(target):
    out = subprocess.run(["make", "-s", "-C", ROOT, target], capture_output=True, text=True,
                         check=True)
    return shlex.split(out.stdout.strip())


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for name in ("rtl", "dv", "Makefile"):
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(dest, name),
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        else:
            shutil.copy2(source, os.path.join(dest, name))


def apply_mutant(tree, row):
    path = os.path.join(tree, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return True


def build_and_run(tree, test, work, flags, plusargs):
    """Return 'pass', 'fail', 'nobuild' or 'timeout'."""
    arg_file = os.path.join("dv", "unit", test + ".f")
    if not os.path.exists(os.path.join(tree, arg_file)):
        return "nobuild", "test argument file %s is missing" % arg_file
    os.makedirs(work, exist_ok=True)
    build = subprocess.run(["verilator"] + flags + ["-f", arg_file, "--Mdir", work, "-o", "sim"],
                           cwd=tree, capture_output=True, text=True)
    if build.returncode != 0:
        return "nobuild", build.stderr[-2000:]
    try:
        run = subprocess.run([os.path.join(work, "sim")] + plusargs, cwd=tree,
                             capture_output=True, text=True, timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout", "no result after %d s" % RUN_TIMEOUT
    passed = run.returncode == 0 and any(line.startswith("PASS")
                                         for line in run.stdout.split("\n"))
    return ("pass" if passed else "fail"), run.stdout[-1000:]


def run_row(row, base, flags, plusargs):
    tree = os.path.join(base, row["id"], "src")
    copy_tree(tree)
    if not apply_mutant(tree, row):
        return row, "gone", "line %s of %s no longer reads: %s" % (row["line"], row["file"], row["old"])
    verdict, detail = build_and_run(tree, row["test"], os.path.join(base, row["id"], "obj"),
                                    flags, plusargs)
    outcome = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
    return row, outcome, detail


def main():
    build = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
    base = os.path.join(build, "mutants")
    jobs = int(os.environ.get("JOBS", str(os.cpu_count() or 2)))
    active = read_list(ACTIVE)
    waivers = read_list(WAIVERS)
    if len(waivers) > MAX_WAIVERS:
        sys.exit("more than %d waived mutants" % MAX_WAIVERS)
    rows = [row for row in read_table() if row["unit"] in active]
    if not rows:
        sys.exit("no mutant of an active unit in the table")
    flags = make_value("print-sim-flags")
    plusargs = make_value("print-sim-plusargs")

    # baseline: every test used must pass on the unchanged RTL
    tests = sorted({row["test"] for row in rows})
    baseline_tree = os.path.join(base, "baseline", "src")
    copy_tree(baseline_tree)
    for test in tests:
        verdict, detail = build_and_run(baseline_tree, test,
                                        os.path.join(base, "baseline", test.replace("/", "_")),
                                        flags, plusargs)
        if verdict != "pass":
            print(detail)
            sys.exit("baseline test %s does not pass (%s)" % (test, verdict))

    failures = 0
    killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs // 2)) as pool:
        futures = [pool.submit(run_row, row, base, flags, plusargs) for row in rows]
        for future in futures:
            row, outcome, detail = future.result()
            label = "%s %s:%s %s" % (row["id"], row["file"], row["line"], row["operator"])
            if outcome == "killed":
                killed += 1
                print("KILLED   " + label + " by " + row["test"])
            elif outcome == "survived" and row["id"] in waivers:
                print("WAIVED   " + label + ": " + waivers[row["id"]])
            else:
                failures += 1
                print(outcome.upper().ljust(8) + " " + label)
                if outcome != "survived":
                    print("  " + detail.strip().replace("\n", "\n  "))
    print("mutants: %d of %d killed in units %s" % (killed, len(rows), " ".join(sorted(active))))
    print("%d passed, %d failed" % (killed + (len(rows) - killed - failures), failures))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
