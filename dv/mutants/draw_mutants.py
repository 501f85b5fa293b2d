#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Candidate lines are the lines of the unit RTL on which one of the fixed
operators applies. The lines are shuffled once with shuf, seeded from a fixed
string, and half of the draw is taken from control logic. The rows are
appended to the table; rows already there are kept as they are.
"""

import argparse
import csv
import os
import re
import subprocess
import sys

# Fixed operator list: name, pattern, replacement.
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=!])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![->=])>(?![>=])", ">="),
    ("ge_to_gt", r">=", ">"),
    ("plus_to_minus", r"(?<!\+)\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-\[])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("band_to_bor", r"(?<![&])&(?![&])", "|"),
    ("bor_to_band", r"(?<![|])\|(?![|])", "&"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|busy|retry|stall|grant|free|hold|credit|"
    r"claim|pending|done|full|empty|hit|match|wait|enable|en|req|ack)\w*",
    re.IGNORECASE,
)

SKIP = re.compile(r"^\s*(//|import|module|endmodule|package|endpackage|`|assert|assume|cover|"
                  r"property|sequence|localparam|parameter|typedef)")

FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]


def strip_comment(text):
    return text.split("//", 1)[0]


def candidates(files):
    rows = []
    for path in files:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, start=1):
            code = strip_comment(text)
            if not code.strip() or SKIP.match(code):
                continue
            for name, pattern, replacement in OPERATORS:
                match = re.search(pattern, code)
                if not match:
                    continue
                new = code[: match.start()] + replacement + code[match.end():]
                if new == code:
                    continue
                # nonblocking assignment is no comparison
                if name in ("lt_to_le",) and "<=" in code[match.start():match.start() + 2]:
                    continue
                rows.append((path, number, name, text, new + text[len(code):]))
                break
    return rows


def shuffled(items, seed):
    """Shuffle with shuf and a deterministic random source."""
    source = os.path.join(os.environ.get("TMPDIR", "/tmp"), "sfl_mutant_seed.bin")
    with open(source, "wb") as handle:
        block = seed.encode()
        handle.write((block * (1 << 16))[: 1 << 20])
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "--random-source=" + source], input=lines, text=True,
                         capture_output=True, check=True).stdout.split()
    return [items[int(index)] for index in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="sfl-mutants-1")
    parser.add_argument("--unit", action="append", required=True,
                        help="unit=test_target=file[,file...]")
    args = parser.parse_args()

    units = {}
    for spec in args.unit:
        name, test, files = spec.split("=", 2)
        units[name] = (test, files.split(","))

    existing = []
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            existing = [row for row in csv.DictReader(
                (line for line in handle if not line.startswith("#")), delimiter="\t")]
    taken = {(row["file"], row["line"]) for row in existing}

    pool = []
    for name, (test, files) in units.items():
        for path, number, operator, old, new in candidates(files):
            if (path, str(number)) in taken:
                continue
            kind = "control" if CONTROL_WORDS.search(strip_comment(old)) else "data"
            pool.append(dict(unit=name, file=path, line=str(number), operator=operator,
                             old=old.strip(), new=new.strip(), test=test, **{"class": kind}))

    pool = shuffled(pool, args.seed)
    want_control = args.count // 2
    picked = [row for row in pool if row["class"] == "control"][:want_control]
    picked += [row for row in pool if row["class"] == "data"][: args.count - len(picked)]
    if len(picked) < args.count:
        sys.exit("not enough candidate lines for %d mutants" % args.count)

    start = len(existing)
    for offset, row in enumerate(picked):
        row["id"] = "M%02d" % (start + offset + 1)

    with open(args.table, "w", encoding="utf-8", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL,\n")
        handle.write("# never to the product. Drawn by dv/mutants/draw_mutants.py.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in existing + picked:
            writer.writerow({key: row[key] for key in FIELDS})
    print("table has %d rows, %d new" % (len(existing) + len(picked), len(picked)))


if __name__ == "__main__":
    main()
