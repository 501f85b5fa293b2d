#!/usr/bin/env python3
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
POINT = re.compile(r"^C '(.*)' (\d+)$")


def list_sources(path, seen):
    if path in seen:
        return []
    seen.add(path)
    tokens = open(path, encoding="utf-8").read().split()
    sources = []
    for index, token in enumerate(tokens):
        if token == "-f" and index + 1 < len(tokens):
            sources += list_sources(tokens[index + 1], seen)
        elif token.endswith((".sv", ".v")) and tokens[index - 1:index] != ["-f"]:
            sources.append(token)
    return sources


# Cover-point modules whose bound module the argument file compiles
def binds(args):
    compiled = {os.path.basename(source) for source in list_sources(args.list, set())}
    print(" ".join(bind for bind in args.bind_files
                   if os.path.basename(bind)[:-len("_cov.sv")] + ".sv" in compiled))


def read_lines(path):
    lines = [line.strip() for line in open(path, encoding="utf-8")] if os.path.exists(path) else []
    return [line for line in lines if line and not line.startswith("#")]


def load_exclusions(path):
    exclusions = []
    for line in read_lines(path):
        fields = line.split(None, 2)
        if len(fields) < 3 or len(fields[2].split()) < 3:
            sys.exit("%s: an exclusion needs a file, lines and a reason: %s" % (path, line))
        first, _, last = fields[1].partition("-")
        exclusions.append({"file": fields[0], "first": int(first), "last": int(last or first),
                           "reason": fields[2], "points": 0})
    return exclusions


# Unit tests with an argument file and top-level cases are coverage runs
def collect_runs(results, data_dir, known):
    runs = []
    for result in sorted(glob.glob(os.path.join(results, "unit", "*", "*.result"))):
        test = os.path.relpath(result, os.path.join(results, "unit"))[:-len(".result")]
        if os.path.exists(os.path.join("dv", "unit", test + ".f")):
            runs.append(("unit/" + test, result, [os.path.join(data_dir, "unit", test + ".dat")]))
    for result in sorted(glob.glob(os.path.join(results, "top", "*.result"))):
        case = os.path.basename(result)[:-len(".result")]
        runs.append(("top/" + case, result,
                     sorted(glob.glob(os.path.join(data_dir, "top", case + ".dat"))
                            + glob.glob(os.path.join(data_dir, "top", case + ".*.dat")))))
    counted, failed, missing = [], [], []
    for name, result, data in runs:
        present = [path for path in data if os.path.exists(path)]
        if open(result, encoding="utf-8").read().strip() != "PASS" and name not in known:
            failed.append(name)
        elif present:
            counted.append((name, present))
        else:
            missing.append(name)
    return counted, failed, missing


def unit_of(path):
    parts = path.split("/")
    if len(parts) == 2:
        return "slice"
    if parts[1] == "repl":
        return os.path.splitext(parts[2])[0][len("sfl_"):]
    return parts[1]


# A source point counts once, however many instances, parameter sets and runs
# compile it, and it is covered when any of them reached it.
def summarize(merged, exclusions, root):
    points = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for line in open(merged, encoding="utf-8", errors="replace"):
        match = POINT.match(line.rstrip("\n"))
        if not match:
            continue
        keys = dict(field.partition("\x02")[::2] for field in match.group(1).split("\x01")[1:])
        kind = keys.get("t", "")
        path = os.path.relpath(os.path.abspath(os.path.join(root, keys.get("f", ""))), root)
        if kind == "user":
            user[keys.get("o", "")] += int(match.group(2))
        elif (kind in ("line", "branch") and path.startswith("rtl/")
              and not path.startswith("rtl/chk/")):
            points[(path, int(keys.get("l", 0)), keys.get("n", ""), kind,
                    keys.get("o", ""))] += int(match.group(2))
    totals = collections.defaultdict(lambda: [0, 0])
    for (path, line, _, kind, _), count in points.items():
        exclusion = next((item for item in exclusions
                          if item["file"] == path and item["first"] <= line <= item["last"]), None)
        if exclusion:
            exclusion["points"] += 1
            continue
        for unit in (unit_of(path), "total"):
            totals[(unit, kind)][0] += 1
            totals[(unit, kind)][1] += count > 0
    return totals, user


def report(args):
    known = dict(line.partition(" ")[::2] for line in read_lines(args.known_issues))
    exclusions = load_exclusions(args.exclusions)
    cover_points = [line.split()[0] for line in read_lines(args.cover_points)]
    counted, failed, missing = collect_runs(args.results, args.data, known)

    # MERGE
    data_files = [path for _, paths in counted for path in paths]
    if not data_files:
        print("FAIL coverage: no coverage data was written")
        return 1
    merged = os.path.join(args.cov_dir, "merged.dat")
    for command in (["--write", merged] + data_files,
                    ["--write-info", os.path.join(args.cov_dir, "merged.info"), merged],
                    ["--annotate", os.path.join(args.cov_dir, "annotate"), "--annotate-min", "1",
                     merged]):
        done = subprocess.run(["verilator_coverage"] + command, capture_output=True, text=True)
        if done.returncode:
            print("FAIL coverage: verilator_coverage failed\n%s" % done.stderr)
            return 1
    totals, user = summarize(merged, exclusions, os.getcwd())

    # UNITS
    out = ["coverage runs counted: %d (%d unit tests, %d top-level cases)" % (
        len(counted), sum(name.startswith("unit/") for name, _ in counted),
        sum(name.startswith("top/") for name, _ in counted))]
    out += ["FAILED RUN %s (not counted)" % name for name in failed]
    out += ["MISSING DATA %s" % name for name in missing]
    out += ["", "%-16s %8s %8s %8s %8s" % ("unit", "lines", "line %", "branches", "branch %")]
    for unit in sorted({unit for unit, _ in totals if unit != "total"}) + ["total"]:
        row = []
        for kind in ("line", "branch"):
            total, hit = totals[(unit, kind)]
            row += ["%d/%d" % (hit, total), 100.0 * hit / total if total else 0.0]
        out.append("%-16s %8s %8.1f %8s %8.1f" % tuple([unit] + row))
    for exclusion in exclusions:
        out.append("excluded %s %d-%d: %d points (%s)" % (
            exclusion["file"], exclusion["first"], exclusion["last"], exclusion["points"],
            exclusion["reason"]))
        if not exclusion["points"]:
            out.append("  stale exclusion, it matches no point")
    out += ["", "uncovered lines are marked %%00 in %s" % os.path.join(args.cov_dir, "annotate"), ""]

    # COVER POINTS
    missed = [name for name in cover_points if not user.get(name)]
    for name in cover_points:
        hits = user.get(name)
        out.append("cover %-40s %s (%s)" % (name, "hit" if hits else "MISSED",
                                            "not built" if hits is None else hits))
    for name in sorted(set(user) - set(cover_points)):
        out.append("cover %-40s not in the cover-point list (%d)" % (name, user[name]))

    # TARGETS
    def verdict(met, name):
        return "PASS" if met else "KNOWN ISSUE" if name in known else "FAIL"

    out += ["", "SUMMARY"]
    for label, kind in (("lines", "line"), ("branches", "branch")):
        total, hit = totals[("total", kind)]
        figure = 100.0 * hit / total if total else 0.0
        out.append("%s coverage/%s %.1f%% (target %.0f%%)" % (
            verdict(figure >= TARGET_PERCENT, KNOWN_LINES), label, figure, TARGET_PERCENT))
    out.append("%s coverage/cover_points %d of %d hit" % (
        verdict(not missed, KNOWN_COVER_POINTS), len(cover_points) - len(missed), len(cover_points)))
    status = int(any(line.startswith("FAIL coverage/") for line in out))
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
    for option in ("--results", "--data", "--exclusions", "--cover-points", "--known-issues"):
        report_parser.add_argument(option, required=True)
    args = parser.parse_args()
    return binds(args) if args.command == "binds" else report(args)


if __name__ == "__main__":
    sys.exit(main())
