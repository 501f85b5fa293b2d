#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

from port_budget import PERIOD, TOP_INPUT_DELAY, TOP_OUTPUT_DELAY, NOT_BUDGETED, read_ports, \
    read_unit_budgets, split_bit


def read_part_budgets(sdc_text, part):
    # (bus, bit) to (direction, delay), or None when the SDC has no block for the part
    match = re.search(r"^dict set part_port_budgets " + re.escape(part) + r" \{\n(.*?)^\}", sdc_text,
                      re.S | re.M)
    if not match:
        return None
    budgets = {}
    for direction, delay, bus, bits in re.findall(r"\{(input|output) (\d+) (\w+) \{([^}]*)\}\}",
                                                  match.group(1)):
        if not bits:
            budgets[(bus, None)] = (direction, float(delay))
        for run in bits.split():
            first, _, last = run.partition("-")
            for bit in range(int(first), int(last or first) + 1):
                budgets[(bus, bit)] = (direction, float(delay))
    return budgets


def main():
    parser = argparse.ArgumentParser(
        description="time that the SDC port budgets leave inside a unit or part, from its port timing")
    parser.add_argument("ports_dir", type=Path, help="folder of <top>/ports.tsv from make budget-unit-<top>")
    parser.add_argument("sdc", type=Path)
    parser.add_argument("top")
    parser.add_argument("--limit", type=float, default=150.0, help="list paths with less than this, ps")
    args = parser.parse_args()

    sdc_text = args.sdc.read_text()
    budgets = read_part_budgets(sdc_text, args.top)
    source = "part"
    if budgets is None:
        budgets = read_unit_budgets(sdc_text, args.top)
        source = "unit"
    inputs, outputs, through = read_ports(args.ports_dir / args.top / "ports.tsv")

    # A port with no budget of its own keeps the slice port budget
    unbudgeted = set()

    def budget(name, direction):
        bus, bit = split_bit(name)
        entry = budgets.get((bus, bit)) or budgets.get((bus, None))
        if entry is None:
            unbudgeted.add(name)
            return TOP_INPUT_DELAY if direction == "input" else TOP_OUTPUT_DELAY
        if entry[0] != direction:
            sys.exit(f"ERROR: {name} is an {direction} of {args.top} but budgeted as an {entry[0]}")
        return entry[1]

    # Time left: the period less the outside budgets and the part's own delay
    paths = []
    for name, delay in inputs.items():
        if name not in NOT_BUDGETED and delay is not None:
            paths.append((PERIOD - budget(name, "input") - delay, "input", name, "-"))
    for name, delay in outputs.items():
        if delay is not None:
            paths.append((PERIOD - budget(name, "output") - delay, "output", name, "-"))
    for name, ends in through.items():
        if name in NOT_BUDGETED:
            continue
        for end, delay in ends.items():
            if delay is not None:
                paths.append((PERIOD - budget(name, "input") - budget(end, "output") - delay, "through", name, end))
    if not paths:
        sys.exit(f"ERROR: no timed port path in {args.ports_dir / args.top / 'ports.tsv'}")
    paths.sort()

    print(f"{args.top} ({source} budgets): {len(inputs)} inputs, {len(outputs)} outputs, "
          f"{sum(len(ends) for ends in through.values())} paths through, "
          f"{len(unbudgeted)} ports at the slice port budget")
    left, kind, start, end = paths[0]
    print(f"tightest: {left:.1f} ps, {kind} {start}" + (f" to {end}" if end != "-" else ""))
    short = defaultdict(list)
    for path in paths:
        if path[0] >= args.limit:
            break
        short[(path[1], split_bit(path[2])[0], split_bit(path[3])[0])].append(path)
    print(f"buses with less than {args.limit:.0f} ps:")
    for (kind, start, end), group in sorted(short.items(), key=lambda item: item[1][0][0]):
        print(f"  {group[0][0]:7.1f}  {kind:7}  {start}" + (f" to {end}" if end != "-" else "")
              + f"  ({len(group)} bit paths)")


if __name__ == "__main__":
    main()
