#!/usr/bin/env python3
"""Bind lists and the coverage report for make coverage.

binds:  prints the cover-point modules whose bound module is compiled by a
        Verilator argument file.
report: merges the data files that make test wrote for every counted run with
        verilator_coverage, then sums line and branch points of rtl/
        (checkers excluded) per unit, applies the written exclusions, checks
        the cover points and compares with the targets. A miss fails unless
        dv/known_issues.txt lists it.
"""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET_PERCENT = 90.0
KNOWN_LINES = "coverage/lines"
KNOWN_COVER_POINTS = "coverage/cover_points"
TOP_UNCOVERED = 10


# ARGUMENT FILES
def list_sources(path, seen=None):
    seen = set() if seen is None else seen
    if path in seen:
        return []
    seen.add(path)
    sources = []
    with open(path, encoding="utf-8") as handle:
        tokens = handle.read().split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "-f" and index + 1 < len(tokens):
            sources += list_sources(tokens[index + 1], seen)
            index += 2
            continue
        if token.endswith((".sv", ".v")):
            sources.append(token)
        index += 1
    return sources


def binds(args):
    compiled = {os.path.basename(source) for source in list_sources(args.list)}
    chosen = []
    for bind_file in args.bind_files:
        target = os.path.basename(bind_file)[: -len("_cov.sv")] + ".sv"
        if target in compiled:
            chosen.append(bind_file)
    print(" ".join(chosen))


# KNOWN ISSUES AND EXCLUSIONS
def load_known(path):
    known = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def load_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or len(fields[2].split()) < 3:
                sys.exit("%s:%d: an exclusion needs a file, lines and a reason" % (path, number))
            first, _, last = fields[1].partition("-")
            exclusions.append({"file": fields[0], "first": int(first), "last": int(last or first),
                               "reason": fields[2], "points": 0})
    return exclusions


def load_cover_points(path):
    with open(path, encoding="utf-8") as handle:
        return [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]


# RUNS
def collect_runs(results, data_dir, known):
    # Unit tests with an argument file and top-level cases are coverage runs.
    # Results of a folder's own test.mk and of the model self-test are not.
    counted, failed, missing = [], [], []
    for result in sorted(glob.glob(os.path.join(results, "unit", "*", "*.result"))):
        test = os.path.relpath(result, os.path.join(results, "unit"))[: -len(".result")]
        if not os.path.exists(os.path.join("dv", "unit", test + ".f")):
            continue
        data = [os.path.join(data_dir, "unit", test + ".dat")]
        counted, failed, missing = sort_run("unit/" + test, result, data, known, counted, failed,
                                            missing)
    for result in sorted(glob.glob(os.path.join(results, "top", "*.result"))):
        case = os.path.basename(result)[: -len(".result")]
        data = sorted(glob.glob(os.path.join(data_dir, "top", case + ".dat"))
                      + glob.glob(os.path.join(data_dir, "top", case + ".*.dat")))
        counted, failed, missing = sort_run("top/" + case, result, data, known, counted, failed,
                                            missing)
    return counted, failed, missing


def sort_run(name, result, data, known, counted, failed, missing):
    with open(result, encoding="utf-8") as handle:
        passed = handle.read().strip() == "PASS"
    if not passed and name not in known:
        failed.append(name)
        return counted, failed, missing
    present = [path for path in data if os.path.exists(path)]
    if not present:
        missing.append(name)
    else:
        counted.append((name, present))
    return counted, failed, missing


# DATA FILES
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = POINT.match(line.rstrip("\n"))
            if not match:
                continue
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                key, _, value = field.partition("\x02")
                keys[key] = value
            points.append((keys, int(match.group(2))))
    return points


def unit_of(path):
    parts = path.split("/")
    if len(parts) == 2:
        return "slice"
    if parts[1] == "repl":
        return os.path.splitext(parts[2])[0][len("sfl_"):]
    return parts[1]


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/")


def excluded_by(path, line, exclusions):
    for exclusion in exclusions:
        if exclusion["file"] == path and exclusion["first"] <= line <= exclusion["last"]:
            return exclusion
    return None


def summarize(points, exclusions, root):
    # A source point counts once, however many instances, parameter sets and
    # runs compile it, and it is covered when any of them reached it.
    merged = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for keys, count in points:
        kind = keys.get("t", "")
        path = os.path.relpath(os.path.abspath(os.path.join(root, keys.get("f", ""))), root)
        if kind == "user":
            user[keys.get("o", "")] += count
            continue
        if kind not in ("line", "branch") or not is_rtl(path):
            continue
        key = (path, int(keys.get("l", 0)), keys.get("n", ""), kind, keys.get("o", ""))
        merged[key] += count
    totals = collections.defaultdict(lambda: [0, 0])
    uncovered = collections.defaultdict(list)
    for (path, line, _, kind, what), count in merged.items():
        exclusion = excluded_by(path, line, exclusions)
        if exclusion:
            exclusion["points"] += 1
            continue
        for unit in (unit_of(path), "total"):
            totals[(unit, kind)][0] += 1
            totals[(unit, kind)][1] += count > 0
        if count == 0:
            uncovered[unit_of(path)].append((path, line, kind, what))
    return totals, uncovered, user


def percent(total, hit):
    return 100.0 * hit / total if total else 0.0


def clusters(points):
    # Neighbouring uncovered lines (within 3) form one area, largest first
    areas = []
    for path, line, kind, what in sorted(points):
        if areas and areas[-1]["path"] == path and line - areas[-1]["last"] <= 3:
            areas[-1]["last"] = line
            areas[-1]["points"] += 1
        else:
            areas.append({"path": path, "first": line, "last": line, "points": 1})
    return sorted(areas, key=lambda area: (-area["points"], area["path"], area["first"]))


# REPORT
def report(args):
    root = os.getcwd()
    known = load_known(args.known_issues)
    exclusions = load_exclusions(args.exclusions)
    cover_points = load_cover_points(args.cover_points)
    counted, failed, missing = collect_runs(args.results, args.data, known)
    out = []

    data_files = [path for _, paths in counted for path in paths]
    if not data_files:
        print("FAIL coverage: no coverage data was written")
        return 1
    merged = os.path.join(args.cov_dir, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + data_files,
                    ["verilator_coverage", "--write-info", os.path.join(args.cov_dir, "merged.info"),
                     merged],
                    ["verilator_coverage", "--annotate", os.path.join(args.cov_dir, "annotate"),
                     "--annotate-min", "1", merged]):
        done = subprocess.run(command, capture_output=True, text=True)
        if done.returncode:
            print("FAIL coverage: %s failed\n%s" % (command[0], done.stderr))
            return 1

    totals, uncovered, user = summarize(read_points(merged), exclusions, root)

    out.append("coverage runs counted: %d (%d unit tests, %d top-level cases)" % (
        len(counted), sum(name.startswith("unit/") for name, _ in counted),
        sum(name.startswith("top/") for name, _ in counted)))
    for name in failed:
        out.append("FAILED RUN %s (not counted)" % name)
    for name in missing:
        out.append("MISSING DATA %s" % name)

    out.append("")
    out.append("%-16s %8s %8s %8s %8s" % ("unit", "lines", "line %", "branches", "branch %"))
    units = sorted({unit for unit, _ in totals if unit != "total"}) + ["total"]
    for unit in units:
        line_total, line_hit = totals[(unit, "line")]
        branch_total, branch_hit = totals[(unit, "branch")]
        out.append("%-16s %8s %8.1f %8s %8.1f" % (
            unit, "%d/%d" % (line_hit, line_total), percent(line_total, line_hit),
            "%d/%d" % (branch_hit, branch_total), percent(branch_total, branch_hit)))
    for exclusion in exclusions:
        out.append("excluded %s %d-%d: %d points (%s)" % (
            exclusion["file"], exclusion["first"], exclusion["last"], exclusion["points"],
            exclusion["reason"]))
        if not exclusion["points"]:
            out.append("  stale exclusion, it matches no point")

    out.append("")
    out.append("uncovered areas, largest %d per unit (points in the area)" % TOP_UNCOVERED)
    with open(os.path.join(args.cov_dir, "uncovered.txt"), "w", encoding="utf-8") as handle:
        for unit in sorted(uncovered):
            for path, line, kind, what in sorted(uncovered[unit]):
                handle.write("%s:%d %s %s\n" % (path, line, kind, what))
            out.append("  %s" % unit)
            for area in clusters(uncovered[unit])[:TOP_UNCOVERED]:
                out.append("    %s:%d-%d (%d)" % (area["path"], area["first"], area["last"],
                                                  area["points"]))

    out.append("")
    missed_points = []
    for name in cover_points:
        hits = user.get(name)
        state = "MISSED" if not hits else "hit"
        if not hits:
            missed_points.append(name)
        out.append("cover %-40s %s (%s)" % (name, state, "not built" if hits is None else hits))
    for name in sorted(set(user) - set(cover_points)):
        out.append("cover %-40s not in the cover-point list (%d)" % (name, user[name]))

    line_total, line_hit = totals[("total", "line")]
    branch_total, branch_hit = totals[("total", "branch")]
    line_ok = percent(line_total, line_hit) >= TARGET_PERCENT
    branch_ok = percent(branch_total, branch_hit) >= TARGET_PERCENT
    status = 0
    out.append("")
    out.append("SUMMARY")
    for label, ok, total, hit in (("lines", line_ok, line_total, line_hit),
                                  ("branches", branch_ok, branch_total, branch_hit)):
        verdict = "PASS" if ok else ("KNOWN ISSUE" if KNOWN_LINES in known else "FAIL")
        out.append("%s coverage/%s %.1f%% (target %.0f%%)" % (verdict, label,
                                                             percent(total, hit), TARGET_PERCENT))
        if not ok and KNOWN_LINES not in known:
            status = 1
    verdict = "PASS" if not missed_points else (
        "KNOWN ISSUE" if KNOWN_COVER_POINTS in known else "FAIL")
    out.append("%s coverage/cover_points %d of %d hit" % (
        verdict, len(cover_points) - len(missed_points), len(cover_points)))
    if missed_points and KNOWN_COVER_POINTS not in known:
        status = 1
    if failed or missing:
        out.append("FAIL coverage/runs %d failed, %d without data" % (len(failed), len(missing)))
        status = 1

    text = "\n".join(out)
    print(text)
    with open(os.path.join(args.cov_dir, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text + "\n")
    return status


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    bind_parser = commands.add_parser("binds")
    bind_parser.add_argument("list")
    bind_parser.add_argument("bind_files", nargs="*")
    report_parser = commands.add_parser("report")
    report_parser.add_argument("cov_dir")
    report_parser.add_argument("--results", required=True)
    report_parser.add_argument("--data", required=True)
    report_parser.add_argument("--exclusions", required=True)
    report_parser.add_argument("--cover-points", required=True)
    report_parser.add_argument("--known-issues", required=True)
    args = parser.parse_args()
    if args.command == "binds":
        binds(args)
        return 0
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
