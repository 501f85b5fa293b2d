#!/usr/bin/env python3
import re
import sys
from pathlib import Path

FIELDS = [("cells", "standard cells"), ("macros", "macros"), ("area um2", "design area (um2)"),
          ("util %", "utilization (%)"), ("WC setup", "WC setup wns (ps)"), ("WC hold", "WC hold wns (ps)"),
          ("BC setup", "BC setup wns (ps)"), ("BC hold", "BC hold wns (ps)"),
          ("DRC", "router DRC violations"), ("unrouted", "unrouted nets")]
SLACKS = ("WC setup", "WC hold", "BC setup", "BC hold")

USAGE = "usage: pnr_table.py REPORT_DIR TOP [TOP ...]"
NUMBER = re.compile(r"^-?[0-9]+(\.[0-9]+)?$")


def read_summary(path):
    values = {}
    for words in (line.split() for line in path.read_text().splitlines()):
        if words[:1] == ["result"]:
            values["result"] = " ".join(words[1:])
        elif words[:3] == ["port", "delay", "reference"]:
            values["reference"] = " ".join(words[3:])
        elif len(words) >= 2:
            values[" ".join(words[:-1])] = words[-1]
    return values


def figures_of(row):
    return dict(zip([name for name, _ in FIELDS], row[1:]))


def commit_of(folder):
    path = folder / "commit.txt"
    return " ".join(path.read_text().split()[:2]) if path.is_file() else "-"


def table_row(folder, label):
    summary = folder / "summary.txt"
    if not summary.is_file():
        note = folder / "note.txt"
        reason = "no sign-off summary" + (": " + " ".join(note.read_text().split()) if note.is_file() else "")
        return [label] + ["-"] * len(FIELDS) + [commit_of(folder), f"FAIL ({reason})"]
    values = read_summary(summary)
    row = [label] + [values.get(key, "") for _, key in FIELDS]
    missing = [key for (_, key), value in zip(FIELDS, row[1:]) if not NUMBER.match(value)]
    row = [value if NUMBER.match(value) or index == 0 else "missing" for index, value in enumerate(row)]
    figures = figures_of(row)
    result = values.get("result")
    if missing:
        result = "FAIL (no " + ", ".join(missing) + ")"
    elif result is None:
        result = "FAIL (no result line)"
    elif not values.get("reference"):
        result = "FAIL (no port delay reference line)"
    elif result == "PASS" and (min(float(figures[name]) for name in SLACKS) < 0
                               or int(figures["DRC"]) or int(figures["unrouted"])):
        result = "FAIL (figures disagree with the summary result)"
    return row + [commit_of(folder), result]


def worst_setup(row):
    try:
        return min(float(figures_of(row)["WC setup"]), float(figures_of(row)["BC setup"]))
    except ValueError:
        return None


def top_rows(report_dir, top):
    # An earlier attempt is kept beside its top as <top>.attempt<N>, and a top
    # that fails again after a failed attempt is a MISS
    earlier = sorted((path for path in report_dir.glob(f"{top}.attempt*")
                      if re.fullmatch(re.escape(top) + r"\.attempt[0-9]+", path.name)),
                     key=lambda path: int(path.name.rsplit("attempt", 1)[1]))
    rows = [table_row(path, f"{top} (attempt {path.name.rsplit('attempt', 1)[1]})") for path in earlier]
    latest = report_dir / top

    # An attempt is kept before the next layout of its top replaces the folder
    def text(folder, name):
        return (folder / name).read_text() if (folder / name).is_file() else None
    rerun = latest.is_dir() and not (earlier and (earlier[-1] / "summary.txt").is_file() and all(
        text(earlier[-1], name) == text(latest, name) for name in ("summary.txt", "commit.txt")))
    if not rerun and not rows:
        return [[top] + ["-"] * len(FIELDS) + ["-", "FAIL (not laid out)"]], False
    if rerun:
        rows.append(table_row(latest, top if not rows else f"{top} (attempt {len(rows) + 1})"))
    passed = rows[-1][-1].startswith("PASS")
    if not passed and len(rows) > 1:
        slacks = [(slack, row[0]) for row in rows if (slack := worst_setup(row)) is not None]
        best = f", best setup slack {max(slacks)[0]:.1f} ps in {max(slacks)[1]}" if slacks else ""
        rows.append([top] + [""] * (len(FIELDS) + 1) + [f"MISS ({len(rows)} attempts failed{best})"])
    return rows, passed


def main():
    args = sys.argv[1:]
    if len(args) < 2:
        sys.exit(USAGE)
    rows, failed = [], []
    for top in args[1:]:
        top_table, passed = top_rows(Path(args[0]), top)
        rows += top_table
        failed += [] if passed else [top]
    header = ["unit"] + [name for name, _ in FIELDS] + ["commit", "result"]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header) - 1)]
    for row in [header] + rows:
        cells = [str(cell).rjust(width) if 0 < i < len(FIELDS) + 1 else str(cell).ljust(width)
                 for i, (cell, width) in enumerate(zip(row, widths))]
        print("  ".join(cells + [row[-1]]))
    tops = len(args) - 1
    print(f"{tops - len(failed)} of {tops} layout tops pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
