#!/usr/bin/env python3
import argparse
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
RUN_TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "900"))
BUILD_TIMEOUT = int(os.environ.get("MUTANT_BUILD_TIMEOUT", "1800"))
VERILATOR = os.environ.get("VERILATOR", "verilator")
SEED = os.environ.get("SEED", "1")
MAX_WAIVERS = 2
COPIED = ("rtl", "dv", "sw", "Makefile")
JOB_MAKE = os.path.join(ROOT, "dv", "jobserver_make.sh")
SIM_PASSED = os.path.join(ROOT, "dv", "sim_passed.sh")

# GCC's precompiled headers differ from one build to the next and always miss
# the compiler cache, so mutant builds include the header as text instead.
NO_PCH = "VK_PCH_I_FAST= VK_PCH_I_SLOW="


# The runner's own slot plus tokens from make's jobserver, if there is one
class JobSlots:
    def __init__(self, local_jobs):
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = self.local = None
        self.pass_fds = ()
        auth = None
        for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
            for prefix in ("--jobserver-auth=", "--jobserver-fds="):
                if flag.startswith(prefix):
                    auth = flag[len(prefix):]
        if auth and auth.startswith("fifo:"):
            self.read_fd = os.open(auth[5:], os.O_RDONLY | os.O_NONBLOCK)
            self.write_fd = os.open(auth[5:], os.O_WRONLY)
        elif auth:
            try:
                self.pass_fds = tuple(int(fd) for fd in auth.split(","))
                for fd in self.pass_fds:
                    os.fstat(fd)
                self.read_fd, self.write_fd = self.pass_fds
            except (ValueError, OSError):
                self.pass_fds = ()
                print("mutants: make's jobserver is not open here")
        if self.read_fd is None:
            self.local = threading.Semaphore(local_jobs)

    def acquire(self):
        # Poll rather than block in read(), because the own slot can come free
        # while a worker waits on the jobserver.
        if self.local is not None:
            self.local.acquire()
            return None
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return "own"
            if select.select([self.read_fd], [], [], 0.5)[0]:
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


def read_list(name):
    entries = {}
    path = os.path.join(HERE, name)
    if os.path.exists(path):
        for line in open(path, encoding="utf-8"):
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit("%s: %s has no reason" % (name, key))
                entries[key] = reason.strip()
    return entries


def make_value(target, *variables):
    out = subprocess.run(["make", "-s", "-C", ROOT, target] + list(variables),
                         capture_output=True, text=True, check=True)
    return shlex.split(out.stdout.strip())


def tail(path, size=1500):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()[-size:]


def copy_tree(dest):
    shutil.rmtree(dest, ignore_errors=True)
    os.makedirs(dest)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(dest, name),
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif os.path.exists(source):
            shutil.copy2(source, os.path.join(dest, name))


# Only the logs are kept, because 32 models and proofs fill several GB
def prune(work):
    if os.path.isdir(work):
        for name in os.listdir(work):
            path = os.path.join(work, name)
            if os.path.isdir(path) and not os.path.islink(path):
                shutil.rmtree(path)
            elif not name.endswith((".log", ".status")):
                os.remove(path)


# A moved line is followed when its old text occurs exactly once in the file
def apply_mutant(tree, row):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return 0
    lines = open(path, encoding="utf-8").read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return 0
        index = found[0]
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


# timeout(1) stops the whole process group, so no compile or solver is left
# running outside the job limit
def run(command, cwd, limit, log, environment=None):
    start = time.time()
    with open(log, "w", encoding="utf-8") as handle:
        code = subprocess.run(["timeout", "-k", "10", str(limit)] + command, cwd=cwd,
                              stdin=subprocess.DEVNULL, stdout=handle, stderr=subprocess.STDOUT,
                              env=environment, pass_fds=SLOTS.pass_fds).returncode
    if code in (124, -9, 137) and time.time() - start >= limit:
        return None
    return code


def build(tree, test, work, flags):
    os.makedirs(work, exist_ok=True)
    log = os.path.join(work, "build.log")
    if test.startswith("top/"):
        status = os.path.join(work, "build.status")
        make_log = os.path.join(work, "make.log")
        code = run(["make", "--no-print-directory", "-f", "dv/top/top.mk", "BUILD=" + work,
                    "JOBS=2", "VERILATOR=" + VERILATOR,
                    "TOP_EXTRA_FLAGS=-MAKEFLAGS '%s'" % NO_PCH, status], tree, BUILD_TIMEOUT,
                   make_log)
        built = code == 0 and os.path.exists(status) and open(status).read().strip() == "PASS"
        executable = os.path.join(work, "obj", "sfl_top")
        if not os.path.exists(log):
            log = make_log
    else:
        arg_file = os.path.join("dv", "unit", test + ".f")
        if not os.path.exists(os.path.join(tree, arg_file)):
            return "nobuild", "test argument file %s is missing" % arg_file
        code = run([VERILATOR] + flags + ["-MAKEFLAGS", NO_PCH, "-f", arg_file, "--Mdir", work,
                                          "-o", "sim"],
                   tree, BUILD_TIMEOUT, log, dict(os.environ, MAKE=JOB_MAKE))
        built = code == 0
        executable = os.path.join(work, "sim")
    if code is None:
        return "timeout", "no model after %d s" % BUILD_TIMEOUT
    if not built:
        return "nobuild", tail(log)
    return "built", executable


def run_test(tree, test, work, executable, plusargs):
    case = test[4:] if test.startswith("top/") else None
    command = [executable, "--case", case, "--seed", SEED] if case else [executable] + plusargs
    log = os.path.join(work, test.replace("/", "_") + ".log")
    code = run(command, tree, RUN_TIMEOUT, log)
    if code is None:
        return "timeout", "no result after %d s" % RUN_TIMEOUT
    # A test never sends itself SIGKILL. The kernel does when memory runs out,
    # and that is no verdict on the mutant.
    if code in (-9, 137):
        return "error", "ended by SIGKILL, most likely for lack of memory"
    if case:
        passed = "PASS " + case in tail(log, 1 << 30).split("\n")
    else:
        passed = subprocess.run([SIM_PASSED, log, os.path.join("dv", "unit", test + ".f")],
                                cwd=tree, stdin=subprocess.DEVNULL).returncode == 0
    return ("pass" if code == 0 and passed else "fail"), tail(log, 600)


def run_baseline(tree, tests, work, flags, plusargs):
    verdict, executable = build(tree, tests[0], work, flags)
    if verdict == "built":
        outcome = {test: run_test(tree, test, work, executable, plusargs) for test in tests}
    else:
        outcome = {test: (verdict, executable) for test in tests}
    prune(work)
    return outcome


def expand_list(tree, listing):
    files = []
    for line in open(os.path.join(tree, listing), encoding="utf-8"):
        line = line.strip()
        if line.startswith("-f "):
            files += expand_list(tree, line[3:].strip())
        elif line:
            files.append(os.path.join(tree, line))
    return files


def prove_equivalent(gold_tree, tree, row, top, work):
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
    # Without -j the make inside eqy joins the jobserver
    jobs = [] if SLOTS.read_fd is not None else ["-j", "2"]
    code = run(["eqy", "-f"] + jobs + ["-d", os.path.join(work, "eqy"), config], work,
               BUILD_TIMEOUT, log)
    return code == 0, tail(log, 800)


def run_row(row, base, flags, plusargs, equivalent):
    start = time.time()
    tree = os.path.join(base, row["id"], "src")
    gold_tree = os.path.join(base, row["id"], "gold")
    copy_tree(tree)
    if row["id"] in equivalent:
        shutil.rmtree(gold_tree, ignore_errors=True)
        shutil.copytree(os.path.join(tree, "rtl"), os.path.join(gold_tree, "rtl"))
    line = apply_mutant(tree, row)
    if not line:
        return row, "gone", "%s no longer holds exactly one line reading: %s" % (
            row["file"], row["old"]), 0.0
    if line != int(row["line"]):
        row = dict(row, line="%s (now %d)" % (row["line"], line))

    work = os.path.join(base, row["id"], "obj")
    verdict, detail = build(tree, row["test"], work, flags)
    if verdict == "built":
        verdict, detail = run_test(tree, row["test"], work, detail, plusargs)
    outcome = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
    prune(work)

    if outcome == "survived" and row["id"] in equivalent:
        work = os.path.join(base, row["id"], "eqy")
        proved, detail = prove_equivalent(gold_tree, tree, row, equivalent[row["id"]].split()[0],
                                          work)
        outcome = "equivalent" if proved else "survived"
        prune(work)
    for copy in (tree, gold_tree):
        shutil.rmtree(copy, ignore_errors=True)
    return row, outcome, detail, time.time() - start


# make -n, -q or -t, whose letters lead MAKEFLAGS
def dry_run():
    flags = os.environ.get("MAKEFLAGS", "").split()
    return bool(flags) and not flags[0].startswith("-") and any(
        letter in flags[0] for letter in "nqt")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rows", help="comma-separated ids to run (default: every active row)")
    args = parser.parse_args()

    # make runs this recipe even under -n, -q and -t, because it is marked as a
    # sub-make to reach the jobserver
    if dry_run():
        print("mutants: make -n, -q or -t, nothing built or run")
        return

    # ROWS
    start = time.time()
    base = os.path.join(os.path.abspath(os.environ.get("BUILD", os.path.join(ROOT, "build"))),
                        "mutants")
    jobs = int(os.environ.get("JOBS") or os.cpu_count() or 2)
    active = read_list("active_units.txt")
    waivers = read_list("waivers.txt")
    equivalent = read_list("equivalent.txt")
    if len(waivers) > MAX_WAIVERS:
        sys.exit("more than %d waived mutants" % MAX_WAIVERS)
    with open(os.path.join(HERE, "mutants.tsv"), encoding="utf-8") as handle:
        table = list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                    delimiter="\t"))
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

    global SLOTS
    SLOTS = JobSlots(max(1, jobs // 2))
    workers = jobs if SLOTS.local is None else max(1, jobs // 2)
    plusargs = make_value("print-sim-plusargs")
    tests = sorted({row["test"] for row in rows})
    flags = {test: make_value("print-sim-flags", "SIM_TEST=" + test) for test in tests
             if not test.startswith("top/")}

    # QUEUE
    # A group is one unit test, or every top-level case on one build. Its rows
    # are queued once its baseline passes, so their builds hit the compiler
    # cache. Longest chain first: rows before baselines, rows with a proof
    # before the others, and the top level, groups with a proof, MUTANT_FIRST
    # and the groups with most rows ahead.
    groups = {}
    for test in tests:
        groups.setdefault("top" if test.startswith("top/") else test, []).append(test)
    rows_of = {group: [row for row in rows if row["test"] in members]
               for group, members in groups.items()}
    first = os.environ.get("MUTANT_FIRST", "").split()
    order = sorted(groups, key=lambda group: (
        group != "top", not any(row["id"] in equivalent for row in rows_of[group]),
        not any(fnmatch.fnmatch(group, pattern) for pattern in first),
        -len(rows_of[group]), group))
    rank = {group: index for index, group in enumerate(order)}
    baseline_tree = os.path.join(base, "baseline", "src")
    copy_tree(baseline_tree)
    ready = [((1, rank[group], group), "baseline", group,
              (run_baseline, baseline_tree, groups[group],
               os.path.join(base, "baseline", group.replace("/", "_")), flags.get(group),
               plusargs)) for group in order]
    heapq.heapify(ready)
    baseline, outcomes, crashes = {}, {}, []
    state = {"claimed": 0, "running": 0}
    condition = threading.Condition()

    def settle(kind, name, result):
        if kind == "row":
            outcomes[name] = result
            return
        baseline.update(result)
        for row in rows_of[name]:
            if baseline[row["test"]][0] == "pass":
                heapq.heappush(ready, ((0, row["id"] not in equivalent, rank[name], row["id"]),
                                       "row", row["id"],
                                       (run_row, row, base, flags.get(row["test"]), plusargs,
                                        equivalent)))
            else:
                outcomes[row["id"]] = (row, "untested", "its test fails on the unchanged RTL",
                                       0.0)

    # A worker claims a queued job, then waits for a slot, and only then pops
    # the most urgent job, so a job waiting on another target never holds its
    # place while later ones run. Rows are queued before the slot goes back.
    def worker():
        while True:
            with condition:
                while len(ready) <= state["claimed"] and state["claimed"] + state["running"]:
                    condition.wait()
                if len(ready) <= state["claimed"]:
                    return
                state["claimed"] += 1
            token = SLOTS.acquire()
            with condition:
                state["claimed"] -= 1
                state["running"] += 1
                _, kind, name, call = heapq.heappop(ready)
            try:
                result = call[0](*call[1:])
                with condition:
                    settle(kind, name, result)
            except Exception as error:
                crashes.append("%s %s: %r" % (kind, name, error))
            finally:
                SLOTS.release(token)
                with condition:
                    state["running"] -= 1
                    condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(workers)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    shutil.rmtree(baseline_tree)
    if crashes:
        sys.exit("mutants: runner crashed\n  " + "\n  ".join(crashes))

    # REPORT
    broken = [test for test in tests if baseline[test][0] != "pass"]
    for test in broken:
        verdict, detail = baseline[test]
        print("BASELINE %s: %s\n  %s" % (test, verdict, detail.strip().replace("\n", "\n  ")))
    print("baseline: %d of %d tests pass on the unchanged RTL" % (len(tests) - len(broken),
                                                                  len(tests)))
    failures = killed = 0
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
        handle.writelines("\t".join(result) + "\n" for result in results)
    print("mutants: %d of %d killed in units %s" % (killed, len(rows), " ".join(sorted(active))))
    print("mutants: %.0f s wall time with JOBS=%d" % (time.time() - start, jobs))
    print("%d passed, %d failed" % (len(rows) - failures, failures))
    sys.exit(1 if failures or broken else 0)


if __name__ == "__main__":
    main()
