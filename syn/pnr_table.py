#!/usr/bin/env python3
"""Collect the sign-off summaries of make pnr into one table.

Usage: pnr_table.py REPORT_DIR TOP [TOP ...]

REPORT_DIR holds one folder per layout top with the summary.txt that
syn/pnr_check.tcl writes. A top without a summary, or a summary that lacks a
field, is a FAIL row. The exit status is 1 when any row fails.
"""

import re
import sys
from pathlib import Path

# Summary line prefix of every column taken from it
FIELDS = [
    ("cells", "standard cells"),
    ("macros", "macros"),
    ("area um2", "design area (um2)"),
    ("util %", "utilization (%)"),
    ("WC setup", "WC setup wns (ps)"),
    ("WC hold", "WC hold wns (ps)"),
    ("BC setup", "BC setup wns (ps)"),
    ("BC hold", "BC hold wns (ps)"),
    ("DRC", "router DRC violations"),
    ("unrouted", "unrouted nets"),
]

NUMBER = re.compile(r"^-?[0-9]+(\.[0-9]+)?$")


def read_summary(path):
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) < 2:
            continue
        if words[0] == "result":
            values["result"] = " ".join(words[1:])
        else:
            values[" ".join(words[:-1])] = words[-1]
    return values


def figures_pass(figures):
    slacks = [float(figures[name]) for name in ("WC setup", "WC hold", "BC setup", "BC hold")]
    return min(slacks) >= 0 and int(figures["DRC"]) == 0 and int(figures["unrouted"]) == 0


def table_row(report_dir, top):
    summary = report_dir / top / "summary.txt"
    if not summary.is_file():
        return [top] + ["-"] * len(FIELDS) + ["FAIL (no sign-off summary)"]
    values = read_summary(summary)
    row = [top]
    missing = []
    for _, key in FIELDS:
        value = values.get(key)
        if value is None or not NUMBER.match(value):
            missing.append(key)
            row.append("missing")
        else:
            row.append(value)
    result = values.get("result")
    if missing:
        result = "FAIL (no " + ", ".join(missing) + ")"
    elif result is None:
        result = "FAIL (no result line)"
    elif result == "PASS" and not figures_pass(dict(zip([name for name, _ in FIELDS], row[1:]))):
        result = "FAIL (figures disagree with the summary result)"
    row.append(result)
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    report_dir = Path(sys.argv[1])
    rows = [table_row(report_dir, top) for top in sys.argv[2:]]
    header = ["unit"] + [name for name, _ in FIELDS] + ["result"]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header) - 1)]
    for row in [header] + rows:
        cells = [str(cell).rjust(width) if i else str(cell).ljust(width)
                 for i, (cell, width) in enumerate(zip(row, widths))]
        print("  ".join(cells + [row[-1]]))
    failed = [row[0] for row in rows if not row[-1].startswith("PASS")]
    print(f"{len(rows) - len(failed)} of {len(rows)} layouts pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
