#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test.

The rows are deliberate test bugs. Each one is applied to its own copy of the
repository under BUILD, never to the product. Only rows of the units named
in active_units.txt run. A mutant is killed when its test fails, including by
the testbench's cycle watchdog. A build error, a wall-clock time-out or a run
ended by SIGKILL (the machine out of memory) is no kill and fails the run, as
does a row whose line no longer holds its old text or whose test fails on the
unchanged RTL.
A survivor fails the run unless equivalent.txt names it and its eqy proof
passes again here, or waivers.txt names it with a reason (at most two).

A test is dv/unit/<folder>/<name>.f, written <folder>/<name>, or a top-level
case, written top/<case>, built from the copy as dv/top/top.mk builds it.
"""

import argparse
import concurrent.futures
import csv
import fnmatch
import heapq
import os
import select
import shlex
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
ACTIVE = os.path.join(HERE, "active_units.txt")
WAIVERS = os.path.join(HERE, "waivers.txt")
EQUIVALENT = os.path.join(HERE, "equivalent.txt")
RUN_TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "900"))
BUILD_TIMEOUT = int(os.environ.get("MUTANT_BUILD_TIMEOUT", "1800"))
VERILATOR = os.environ.get("VERILATOR", "verilator")
SEED = os.environ.get("SEED", "1")
MAX_WAIVERS = 2
COPIED = ("rtl", "dv", "sw", "Makefile")

# GCC's precompiled headers differ from one build to the next, so every file
# compiled with one misses the compiler cache. Mutant builds include the header
# as text instead, and the files a mutant leaves unchanged come from the cache.
NO_PCH = "VK_PCH_I_FAST= VK_PCH_I_SLOW="

# Verilator runs its own make with -j. This wrapper drops the -j under make's
# jobserver, so the C++ compiles of a build share the run's job limit.
JOB_MAKE = os.path.join(ROOT, "dv", "jobserver_make.sh")


class JobSlots:
    """Job slots shared with make through its jobserver.

    The runner owns one slot, as every client of the jobserver does, and takes
    a token from the jobserver for every further build, run or proof. Without
    a jobserver (the script run by hand) it runs at most local_jobs at once.
    """

    def __init__(self, local_jobs):
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = None
        self.write_fd = None
        self.pass_fds = ()
        self.local = None
        auth = None
        for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
            for prefix in ("--jobserver-auth=", "--jobserver-fds="):
                if flag.startswith(prefix):
                    auth = flag[len(prefix):]
        if auth and auth.startswith("fifo:"):
            self.read_fd = os.open(auth[len("fifo:"):], os.O_RDONLY | os.O_NONBLOCK)
            self.write_fd = os.open(auth[len("fifo:"):], os.O_WRONLY)
        elif auth:
            try:
                read_fd, write_fd = (int(fd) for fd in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
                self.pass_fds = (read_fd, write_fd)
            except (ValueError, OSError):
                print("mutants: make's jobserver is not open here")
        if self.read_fd is None:
            self.local = threading.Semaphore(local_jobs)

    def acquire(self):
        """Return a token to give back to release().

        The wait polls, because the runner's own slot can come free while a
        worker waits on the jobserver, and a worker blocked in read() would
        leave it idle until another target ended.
        """
        if self.local is not None:
            self.local.acquire()
            return None
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return "own"
            readable, _, _ = select.select([self.read_fd], [], [], 0.5)
            if not readable:
                continue
            try:
                token = os.read(self.read_fd, 1)
            except (BlockingIOError, InterruptedError):
                continue
            if token:
                return token

    def release(self, token):
        if self.local is not None:
            self.local.release()
        elif token == "own":
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)


SLOTS = None


def read_list(path):
    """First word and the rest of every line: name and reason."""
    entries = {}
    if not os.path.exists(path):
        return entries
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit("%s: %s has no reason" % (os.path.basename(path), name))
                entries[name] = reason.strip()
    return entries


def read_table():
    with open(TABLE, encoding="utf-8") as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


def make_value(target, *variables):
    out = subprocess.run(["make", "-s", "-C", ROOT, target] + list(variables),
                         capture_output=True, text=True, check=True)
    return shlex.split(out.stdout.strip())


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(dest, name),
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif os.path.exists(source):
            shutil.copy2(source, os.path.join(dest, name))


def apply_mutant(tree, row):
    """Mutate the copy; return the line used, or 0 when the old text is gone.

    A line moved by later edits is followed when its old text occurs exactly
    once in the file.
    """
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return 0
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return 0
        index = found[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


def run_command(command, cwd, timeout, log, environment=None):
    """Return code of command, or None after a wall-clock time-out.

    The limit is kept by timeout(1), as in the Makefile, because it stops the
    whole process group. Killing only the direct child would leave a build's
    compiles or a proof's solvers running outside the job limit, writing into
    a folder that is pruned once the verdict is known.
    """
    start = time.time()
    with open(log, "w", encoding="utf-8") as handle:
        code = subprocess.run(["timeout", "-k", "10", str(timeout)] + command, cwd=cwd,
                              stdin=subprocess.DEVNULL, stdout=handle, stderr=subprocess.STDOUT,
                              env=environment,
                              pass_fds=SLOTS.pass_fds if SLOTS else ()).returncode
    # 124 after TERM. When KILL is needed, timeout(1) dies of it too.
    if code in (124, -9, 137) and time.time() - start >= timeout:
        return None
    return code


def tail(path, size=1500):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()[-size:]


def build_unit(tree, test, work, flags):
    arg_file = os.path.join("dv", "unit", test + ".f")
    if not os.path.exists(os.path.join(tree, arg_file)):
        return "nobuild", "test argument file %s is missing" % arg_file
    log = os.path.join(work, "build.log")
    code = run_command([VERILATOR] + flags + ["-MAKEFLAGS", NO_PCH, "-f", arg_file, "--Mdir", work,
                                               "-o", "sim"],
                       tree, BUILD_TIMEOUT, log, dict(os.environ, MAKE=JOB_MAKE))
    if code is None:
        return "timeout", "no model after %d s" % BUILD_TIMEOUT
    if code != 0:
        return "nobuild", tail(log)
    return "built", [os.path.join(work, "sim")]


def build_top(tree, case, work, jobs):
    """Build the top from the copy with the flags and file lists of dv/top/top.mk."""
    status = os.path.join(work, "build.status")
    log = os.path.join(work, "make.log")
    code = run_command(["make", "--no-print-directory", "-f", "dv/top/top.mk", "BUILD=" + work,
                        "JOBS=%d" % jobs, "VERILATOR=" + VERILATOR,
                        "TOP_EXTRA_FLAGS=-MAKEFLAGS '%s'" % NO_PCH, status],
                       tree, BUILD_TIMEOUT, log)
    if code is None:
        return "timeout", "no model after %d s" % BUILD_TIMEOUT
    if code != 0 or not os.path.exists(status) or open(status).read().strip() != "PASS":
        detail = os.path.join(work, "build.log")
        return "nobuild", tail(detail if os.path.exists(detail) else log)
    return "built", [os.path.join(work, "obj", "sfl_top"), "--case", case, "--seed", SEED]


def build_test(tree, test, work, flags, plusargs, jobs):
    """Return ('built', command) or ('nobuild' | 'timeout', detail)."""
    os.makedirs(work, exist_ok=True)
    if test.startswith("top/"):
        return build_top(tree, test[len("top/"):], work, jobs)
    verdict, command = build_unit(tree, test, work, flags)
    return verdict, command + plusargs if verdict == "built" else command


def run_test(tree, test, work, command):
    """Return ('pass' | 'fail' | 'timeout' | 'error', detail)."""
    log = os.path.join(work, test.replace("/", "_") + ".log")
    code = run_command(command, tree, RUN_TIMEOUT, log)
    if code is None:
        return "timeout", "no result after %d s" % RUN_TIMEOUT
    # A test never sends itself SIGKILL. The machine does, when memory runs
    # out, and that is no verdict on the mutant.
    if code in (-9, 137):
        return "error", "ended by SIGKILL, most likely for lack of memory"
    with open(log, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().split("\n")
    if test.startswith("top/"):
        passed = code == 0 and "PASS " + test[len("top/"):] in lines
    else:
        passed = code == 0 and any(line.startswith("PASS") for line in lines)
    return ("pass" if passed else "fail"), tail(log, 600)


def build_and_run(tree, test, work, flags, plusargs, jobs):
    """Return ('pass' | 'fail' | 'nobuild' | 'timeout' | 'error', detail)."""
    verdict, command = build_test(tree, test, work, flags, plusargs, jobs)
    if verdict != "built":
        return verdict, command
    return run_test(tree, test, work, command)


def run_baseline(tree, tests, work, flags, plusargs, jobs):
    """Build once and run every test of the group on the unchanged copy.

    A group is one unit test, or every top-level case, which share one build.
    Returns {test: (verdict, detail)}.
    """
    verdict, command = build_test(tree, tests[0], work, flags, plusargs, jobs)
    if verdict != "built":
        outcome = {test: (verdict, command) for test in tests}
    else:
        outcome = {}
        for test in tests:
            if test.startswith("top/"):
                command = command[:1] + ["--case", test[len("top/"):], "--seed", SEED]
            outcome[test] = run_test(tree, test, work, command)
    # The rows find the baseline's objects in the compiler cache, not here
    prune_logs_only(work)
    return outcome


def expand_list(tree, listing):
    """Absolute paths of the files of a .f list, following nested lists."""
    files = []
    with open(os.path.join(tree, listing), encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                files += expand_list(tree, line[3:].strip())
            elif line:
                files.append(os.path.join(tree, line))
    return files


def prove_equivalent(gold_tree, tree, row, top, work):
    """Run eqy on the unit's own file list, unchanged copy against mutated copy."""
    listing = "rtl/common.f" if row["unit"] == "common" else "rtl/sfl_%s.f" % row["unit"]
    os.makedirs(work, exist_ok=True)
    config = os.path.join(work, "proof.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        for side, source in (("gold", gold_tree), ("gate", tree)):
            handle.write("[%s]\nread_slang %s --top %s\nprep -top %s\nmemory\nopt_clean\n\n"
                         % (side, " ".join(expand_list(source, listing)), top, top))
        handle.write("[strategy sat]\nuse sat\ndepth 5\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n")
    log = os.path.join(work, "eqy.log")
    # eqy runs its partitions with make, which joins the jobserver when no -j is given
    jobs = [] if SLOTS.read_fd is not None else ["-j", "2"]
    code = run_command(["eqy", "-f"] + jobs + ["-d", os.path.join(work, "eqy"), config], work,
                       BUILD_TIMEOUT, log)
    return code == 0, tail(log, 800)


def run_row(row, base, flags, plusargs, jobs, equivalent):
    start = time.time()
    tree = os.path.join(base, row["id"], "src")
    copy_tree(tree)
    gold_tree = os.path.join(base, row["id"], "gold")
    if row["id"] in equivalent:
        if os.path.exists(gold_tree):
            shutil.rmtree(gold_tree)
        shutil.copytree(os.path.join(tree, "rtl"), os.path.join(gold_tree, "rtl"))
    line = apply_mutant(tree, row)
    if not line:
        return row, "gone", "%s no longer holds exactly one line reading: %s" % (row["file"],
                                                                                 row["old"]), 0.0
    if line != int(row["line"]):
        row = dict(row, line="%s (now %d)" % (row["line"], line))
    verdict, detail = build_and_run(tree, row["test"], os.path.join(base, row["id"], "obj"),
                                    flags, plusargs, jobs)
    outcome = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
    prune_logs_only(os.path.join(base, row["id"], "obj"))
    if outcome == "survived" and row["id"] in equivalent:
        top = equivalent[row["id"]].split()[0]
        proved, proof = prove_equivalent(gold_tree, tree, row, top,
                                         os.path.join(base, row["id"], "eqy"))
        outcome = "equivalent" if proved else "survived"
        detail = proof
        prune_logs_only(os.path.join(base, row["id"], "eqy"))
    # The row is known from the table, so its copies of the tree go too
    for copy in (tree, gold_tree):
        if os.path.isdir(copy):
            shutil.rmtree(copy)
    return row, outcome, detail, time.time() - start


def prune_logs_only(work):
    """Keep only the logs of a finished mutant's folder.

    A mutant's model or proof is never used again once its verdict is known,
    and 32 of them would fill several gigabytes of a CI disk.
    """
    if not os.path.isdir(work):
        return
    for name in os.listdir(work):
        path = os.path.join(work, name)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path)
        elif not name.endswith(".log") and not name.endswith(".status"):
            os.remove(path)


def dry_run():
    """True under make -n, -q or -t, whose flag letters lead MAKEFLAGS."""
    flags = os.environ.get("MAKEFLAGS", "").split()
    return bool(flags) and not flags[0].startswith("-") and any(
        letter in flags[0] for letter in "nqt")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rows", help="comma-separated ids to run (default: every active row)")
    args = parser.parse_args()

    # make runs this recipe under -n, -q and -t too, because it is marked as
    # a sub-make to reach the jobserver, so such a run must stop here
    if dry_run():
        print("mutants: make -n, -q or -t, nothing built or run")
        return

    start = time.time()
    build = os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build")))
    base = os.path.join(build, "mutants")
    jobs = int(os.environ.get("JOBS") or os.cpu_count() or 2)
    active = read_list(ACTIVE)
    waivers = read_list(WAIVERS)
    equivalent = read_list(EQUIVALENT)
    if len(waivers) > MAX_WAIVERS:
        sys.exit("more than %d waived mutants" % MAX_WAIVERS)
    table = read_table()
    rows = []
    for row in table:
        if row["unit"] in active:
            rows.append(row)
        else:
            print("SKIP %s: unit %s is not listed in active_units.txt" % (row["id"], row["unit"]))
    if args.rows:
        wanted = set(args.rows.split(","))
        unknown = sorted(wanted - {row["id"] for row in table})
        if unknown:
            sys.exit("unknown row %s" % ", ".join(unknown))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        sys.exit("no mutant of an active unit in the table")
    plusargs = make_value("print-sim-plusargs")
    # Without a jobserver every build runs its own two compile jobs
    global SLOTS
    SLOTS = JobSlots(max(1, jobs // 2))
    workers = jobs if SLOTS.local is None else max(1, jobs // 2)

    # BASELINE AND MUTANTS
    # Every test used must pass on the unchanged RTL. The baselines and the
    # rows share one pool, and a row starts once its test has passed there, so
    # its build finds the baseline's objects in the compiler cache. The top
    # level is built once for every case. Work is taken longest chain first:
    # a ready row goes ahead of a baseline, a row with an equivalence proof
    # ahead of the others, and the baselines go in the order of their groups.
    # The top level, the groups with a proof, the slowest unit builds
    # (MUTANT_FIRST) and the tests with the most rows come first.
    tests = sorted({row["test"] for row in rows})
    groups = {}
    for test in tests:
        groups.setdefault("top" if test.startswith("top/") else test, []).append(test)
    rows_of = {group: [row for row in rows if row["test"] in tests_of]
               for group, tests_of in groups.items()}
    # Each unit test is built with the flags make test gives it
    flags = {test: make_value("print-sim-flags", "SIM_TEST=" + test) for test in tests
             if not test.startswith("top/")}
    first = os.environ.get("MUTANT_FIRST", "").split()
    order = sorted(groups, key=lambda group: (
        group != "top", not any(row["id"] in equivalent for row in rows_of[group]),
        not any(fnmatch.fnmatch(group, pattern) for pattern in first),
        -len(rows_of[group]), group))
    rank = {group: index for index, group in enumerate(order)}
    baseline_tree = os.path.join(base, "baseline", "src")
    copy_tree(baseline_tree)
    baseline = {}
    outcomes = {}
    ready = []
    for group in order:
        work = os.path.join(base, "baseline", group.replace("/", "_"))
        heapq.heappush(ready, ((1, rank[group], group), "baseline", group,
                               (run_baseline, baseline_tree, groups[group], work,
                                flags.get(group), plusargs, 2)))
    # A worker takes a job slot first and only then the most urgent ready job.
    # Were the job chosen first, a baseline waiting for a slot from another
    # target would keep its place while the next jobs went ahead on the
    # runner's own slot, and the longest chain would end the run. A finished
    # baseline queues its rows before its slot is given back.
    lock = threading.Lock()
    popped = [0]

    def settle(kind, name, result):
        if kind == "row":
            outcomes[name] = result
            return
        baseline.update(result)
        for row in rows_of[name]:
            if baseline[row["test"]][0] == "pass":
                key = (0, row["id"] not in equivalent, rank[name], row["id"])
                heapq.heappush(ready, (key, "row", row["id"],
                                       (run_row, row, base, flags.get(row["test"]), plusargs,
                                        2, equivalent)))
            else:
                outcomes[row["id"]] = (row, "untested", "its test fails on the unchanged RTL",
                                       0.0)

    def run_most_urgent():
        token = SLOTS.acquire()
        try:
            with lock:
                _, kind, name, call = heapq.heappop(ready)
                popped[0] += 1
            result = call[0](*call[1:])
            with lock:
                settle(kind, name, result)
        finally:
            SLOTS.release(token)

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        pending = set()
        submitted = 0
        while True:
            # Every worker not yet holding a job pops exactly one, so there are
            # never more of them than ready jobs.
            with lock:
                while len(pending) < workers and len(ready) > submitted - popped[0]:
                    pending.add(pool.submit(run_most_urgent))
                    submitted += 1
            if not pending:
                break
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                future.result()

    shutil.rmtree(baseline_tree)

    broken = [test for test in tests if baseline[test][0] != "pass"]
    for test in broken:
        verdict, detail = baseline[test]
        print("BASELINE %s: %s\n  %s" % (test, verdict, detail.strip().replace("\n", "\n  ")))
    print("baseline: %d of %d tests pass on the unchanged RTL" % (len(tests) - len(broken),
                                                                  len(tests)))

    failures = 0
    killed = 0
    results = []
    for source in rows:
        row, outcome, detail, seconds = outcomes[source["id"]]
        label = "%s %s %s:%s %s" % (row["id"], row["unit"], row["file"], row["line"],
                                     row["operator"])
        if outcome == "killed":
            killed += 1
            print("KILLED     %s by %s" % (label, row["test"]))
        elif outcome == "equivalent":
            print("EQUIVALENT %s: %s" % (label, equivalent[row["id"]]))
        elif outcome == "survived" and row["id"] in waivers:
            outcome = "waived"
            print("WAIVED     %s: %s" % (label, waivers[row["id"]]))
        else:
            failures += 1
            print("%s %s (test %s)" % (outcome.upper().ljust(10), label, row["test"]))
            if outcome != "survived" or row["id"] in equivalent:
                print("  " + detail.strip().replace("\n", "\n  "))
        results.append((row["id"], row["unit"], outcome, "%.0f" % seconds))

    with open(os.path.join(base, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("id\tunit\tresult\tseconds\n")
        for result in results:
            handle.write("\t".join(result) + "\n")
    print("mutants: %d of %d killed in units %s" % (killed, len(rows), " ".join(sorted(active))))
    print("mutants: %.0f s wall time with JOBS=%d" % (time.time() - start, jobs))
    print("%d passed, %d failed" % (len(rows) - failures, failures))
    sys.exit(1 if failures or broken else 0)


if __name__ == "__main__":
    main()
