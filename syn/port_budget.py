#!/usr/bin/env python3
"""Split the clock period across every unit boundary of the slice.

Usage: port_budget.py PORTS_DIR SLICE_SV PKG_SV SDC [--route PS] [--table FILE]
       port_budget.py PORTS_DIR UNIT_SV PKG_SV SDC --parent UNIT --parts PART,... [--route PS] [--table FILE]

PORTS_DIR holds <unit>/ports.tsv as written by syn/port_timing.tcl: for
every port bit of a unit, the time the unit itself needs on its side of the
boundary (input to register with setup, register to output with clock to
output), and every input-to-output path through the unit. The instances of
SLICE_SV give the boundaries, and PKG_SV the error-source indices and the
field order of the wake-up struct that the slice assembles.

Every boundary bit is timed like a point on a path: its latest arrival at
the driver's pin and its earliest required time at the receivers' pins, over
all paths through it, with the route added at every boundary. The spare time
is shared equally among the units' parts of the path: a bit with at most U
parts before it and D after it (a unit's combinational path counts as a part
of its own) is split U / (U + D) of the way from its arrival to its required
time. Between two registers that is the middle, and a combinational part in
the middle of a chain gets its share rather than none. U grows and D falls
along any path, so along a path with spare time the splits grow by at least
the delay between them, and the driver's output delay, the route and the
receiver's input delay add up to the period, through a unit's combinational
paths as well. Budgets are rounded up to 5 ps, which only tightens them.

The budgets replace the block between the BEGIN and END lines of SDC. The
table lists every boundary bus, tightest first. The exit status is 1 when a
boundary does not fit the period or a unit has no port timing.

With --parent, UNIT_SV is a large unit and the tops are its parts, instances
of its own modules laid out one at a time. A port between two parts is split
from both parts' timing as above. A port wired straight to a port of the unit
takes the unit's own budget for that bit from the generated block of SDC, so
the parts meet the unit's neighbours as the unit does. A port that meets the
unit's logic between its parts, or a slice port, takes the budgets of the
slice's own ports, because that logic is not timed on its own. The parts'
budgets go into a block of their own in SDC, keyed on the unit.
A part with several instances (an instance array or two instances of one
module) is laid out once, so each of its ports takes the tightest budget over
its instances.
"""

import argparse
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

PERIOD = 1876.0
TOP_INPUT_DELAY = 560.0  # budgets of the slice's own ports
TOP_OUTPUT_DELAY = 560.0
ROUNDING = 5.0
NOT_BUDGETED = {"clk", "rst_n"}

BEGIN = "# BEGIN GENERATED BUDGETS"
END = "# END GENERATED BUDGETS"
PART_ANCHOR = "# END PART BUDGETS"


def split_bit(name):
    match = re.match(r"^(\w+)\[(\d+)\]$", name)
    return (match.group(1), int(match.group(2))) if match else (name, None)


def read_ports(path):
    inputs, outputs, through = {}, {}, defaultdict(dict)
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        kind, port, to, delay = line.split("\t")
        value = None if delay == "none" else float(delay)
        if kind == "input":
            inputs[port] = value
        elif kind == "output":
            outputs[port] = value
        elif kind == "through":
            through[port][to] = value
        else:
            raise ValueError(f"{path}: unknown line {line!r}")
    return inputs, outputs, through


def read_slice(path):
    """Instance connections of the slice, its struct field assigns and its ports."""
    text = re.sub(r"//.*", "", path.read_text())
    instances = []
    pattern = re.compile(r"\b(sfl_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+|g_\w+\s*\[[^\]]*\])\s*\((.*?)\);",
                         re.S)
    for match in pattern.finditer(text):
        connections = dict((port, expr.strip())
                           for port, expr in re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(3)))
        instances.append((match.group(1), connections))
    assigns = re.findall(r"assign\s+(\w+)\.(\w+)\s*=\s*(\w+)\s*;", text)
    top_ports = set(re.findall(r"^\s*(?:input|output)\s+[^;]*?(\w+)\s*,?\s*$", text, re.M))
    return instances, assigns, top_ports


def read_package(path):
    text = re.sub(r"//.*", "", path.read_text())
    constants = {name: int(value) for name, value in
                 re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", text)}
    structs = {}
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        structs[name] = [field for field in re.findall(r"(\w+)\s*;", body)]
    return constants, structs


def read_unit_budgets(sdc_text, unit):
    """(bus, bit) -> (direction, delay) of one unit in the generated block; bit None for a whole bus"""
    block = sdc_text.split(BEGIN, 1)[1].split(END, 1)[0]
    match = re.search(r"^  " + re.escape(unit) + r" \{\n(.*?)^  \}", block, re.S | re.M)
    budgets = {}
    if not match:
        return budgets
    for direction, delay, bus, bits in re.findall(r"\{(input|output) (\d+) (\w+) \{([^}]*)\}\}", match.group(1)):
        if not bits:
            budgets[(bus, None)] = (direction, float(delay))
        for run in bits.split():
            first, _, last = run.partition("-")
            for bit in range(int(first), int(last or first) + 1):
                budgets[(bus, bit)] = (direction, float(delay))
    return budgets


def index_list(indices):
    """0 1 2 5 7 8 as 0-2 5 7-8"""
    runs = []
    for index in sorted(indices):
        if runs and index == runs[-1][1] + 1:
            runs[-1][1] = index
        else:
            runs.append([index, index])
    return " ".join(str(a) if a == b else f"{a}-{b}" for a, b in runs)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ports_dir", type=Path)
    parser.add_argument("slice_sv", type=Path)
    parser.add_argument("pkg_sv", type=Path)
    parser.add_argument("sdc", type=Path)
    parser.add_argument("--route", type=float, default=100.0, help="route between units, ps")
    parser.add_argument("--table", type=Path)
    parser.add_argument("--parent", help="unit whose parts are budgeted")
    parser.add_argument("--parts", help="comma-separated parts of the unit")
    parser.add_argument("--joint", action="append", default=[], metavar="TOP=UNIT,UNIT",
                        help="time the slice with a joint layout top in place of its units")
    args = parser.parse_args()
    if bool(args.parent) != bool(args.parts):
        parser.error("--parent and --parts go together")

    instances, assigns, top_ports = read_slice(args.slice_sv)
    constants, structs = read_package(args.pkg_sv)
    for joint in args.joint:
        # The joint top's ports are the units' ports, a port between them is inside it
        top, _, members = joint.partition("=")
        members = members.split(",")
        connections = {}
        for unit, unit_connections in instances:
            if unit in members:
                connections.update(unit_connections)
        if len(connections) == 0:
            print(f"ERROR: {args.slice_sv} has no instance of " + " ".join(members), file=sys.stderr)
            return 1
        instances = [(unit, c) for unit, c in instances if unit not in members] + [(top, connections)]
    unit_budgets = {}
    if args.parent:
        parts = args.parts.split(",")
        instances = [(unit, connections) for unit, connections in instances if unit in parts]
        absent = sorted(set(parts) - {unit for unit, _ in instances})
        if absent:
            print(f"ERROR: {args.slice_sv} has no instance of " + " ".join(absent), file=sys.stderr)
            return 1
        assigns = []
        unit_budgets = read_unit_budgets(args.sdc.read_text(), args.parent)
        if not unit_budgets:
            print(f"ERROR: {args.sdc} has no budgets of {args.parent}", file=sys.stderr)
            return 1
    timing = {}
    missing = []
    for unit, _ in instances:
        path = args.ports_dir / unit / "ports.tsv"
        if unit == "sfl_rst_sync":
            continue
        if not path.is_file():
            missing.append(unit)
            continue
        timing[unit] = read_ports(path)
    if missing:
        print("ERROR: no port timing for " + " ".join(missing), file=sys.stderr)
        return 1

    # BOUNDARY BITS
    # A bit of the slice is (net, index). Ports connected to a slice port
    # are left to the slice-level budgets.
    widths = defaultdict(int)
    for unit, (inputs, outputs, _) in timing.items():
        for name in list(inputs) + list(outputs):
            bus, index = split_bit(name)
            widths[(unit, bus)] = max(widths[(unit, bus)], (index or 0) + 1)

    parent = {}

    def find(bit):
        parent.setdefault(bit, bit)
        while parent[bit] != bit:
            parent[bit] = parent[parent[bit]]
            bit = parent[bit]
        return bit

    port_bits = {}  # (unit, port bit name) -> slice bit
    outer_bits = defaultdict(list)  # (part, port bit name) -> bits of ports of the parent unit
    glue_ports = set()  # (part, port bit name) met by the parent's own logic
    for unit, connections in instances:
        if unit not in timing:
            continue
        inputs, outputs, _ = timing[unit]
        for name in list(inputs) + list(outputs):
            bus, index = split_bit(name)
            if bus in NOT_BUDGETED:
                continue
            if bus not in connections:
                if args.parent:
                    glue_ports.add((unit, name))
                continue
            expr = connections[bus]
            match = re.match(r"^(\w+)\s*(?:\[(\w+)\])?$", expr)
            if match is None:
                if not args.parent:
                    print(f"ERROR: {unit}.{bus} is wired to {expr!r}", file=sys.stderr)
                    return 1
                glue_ports.add((unit, name))
                continue
            net, select = match.groups()
            offset = 0
            if select is not None:
                offset = (int(select) if select.isdigit() else constants[select]) * widths[(unit, bus)]
            if net in top_ports:
                if args.parent:
                    outer_bits[(unit, name)].append((net, offset + (index or 0)))
                continue
            port_bits[(unit, name)] = (net, offset + (index or 0))

    # Fields assigned into a packed struct, the first field the most significant
    for struct_net, field, source in assigns:
        struct_type = next(name for name, fields in structs.items()
                           if field in fields and name.startswith(struct_net))
        fields = structs[struct_type]
        source_width = {bit[0]: 0 for bit in port_bits.values()}
        for net, index in port_bits.values():
            if net in source_width:
                source_width[net] = max(source_width[net], index + 1)
        offset = sum(source_width[source_of(f, assigns)] for f in fields[fields.index(field) + 1:])
        for index in range(source_width[source]):
            parent[find((source, index))] = find((struct_net, offset + index))

    drivers = defaultdict(list)
    receivers = defaultdict(list)
    for (unit, name), bit in port_bits.items():
        node = find(bit)
        if name in timing[unit][1]:
            drivers[node].append((unit, name))
        else:
            receivers[node].append((unit, name))
    nodes = sorted(set(drivers) | set(receivers))
    if args.parent:
        # A net with a part on one side only meets the parent's own logic
        for node in [node for node in nodes if not drivers[node] or not receivers[node]]:
            glue_ports.update(drivers.pop(node, []) + receivers.pop(node, []))
            nodes.remove(node)
        for key in glue_ports:
            port_bits.pop(key, None)
    for node in nodes:
        if not drivers[node] or not receivers[node]:
            print(f"ERROR: slice bit {node} lacks a driver or a receiver", file=sys.stderr)
            return 1
        if len(drivers[node]) > 1:
            print(f"ERROR: slice bit {node} has {len(drivers[node])} drivers", file=sys.stderr)
            return 1
    node_of = {key: find(bit) for key, bit in port_bits.items()}

    # ARRIVAL AND REQUIRED TIMES
    # Swept until stable, since a boundary's times can depend on another
    # boundary through a unit's combinational path.
    arrival = {node: 0.0 for node in nodes}
    required = {node: PERIOD for node in nodes}
    reverse = defaultdict(dict)
    for unit, (_, _, through) in timing.items():
        for source, targets in through.items():
            for target, delay in targets.items():
                reverse[(unit, target)][source] = delay

    def outer_budget(unit, name, direction):
        """budget of a part port from its parent's port, or the slice's own"""
        default = TOP_INPUT_DELAY if direction == "input" else TOP_OUTPUT_DELAY
        delays = []
        for bus, bit in outer_bits.get((unit, name), []):
            budget = unit_budgets.get((bus, bit)) or unit_budgets.get((bus, None))
            delays.append(budget[1] if budget is not None and budget[0] == direction else default)
        if not delays or (unit, name) in glue_ports:
            delays.append(default)
        return max(delays)

    def input_arrival(unit, name):
        if (unit, name) in node_of:
            return arrival[node_of[(unit, name)]] + args.route
        return None if split_bit(name)[0] in NOT_BUDGETED else outer_budget(unit, name, "input")

    def output_required(unit, name):
        if (unit, name) in node_of:
            return required[node_of[(unit, name)]]
        return PERIOD - outer_budget(unit, name, "output")

    # Parts of the slice's paths before and after each bit, counted like the times
    parts_before = {node: 1 for node in nodes}
    parts_after = {node: 1 for node in nodes}
    for sweep in range(100):
        changed = False
        for node in nodes:
            unit, name = drivers[node][0]
            latest = timing[unit][1][name] or 0.0
            before = 1
            for source, delay in reverse[(unit, name)].items():
                start = input_arrival(unit, source)
                if start is not None:
                    latest = max(latest, start + delay)
                if (unit, source) in node_of:
                    before = max(before, parts_before[node_of[(unit, source)]] + 1)
            earliest = PERIOD
            after = 1
            for unit, name in receivers[node]:
                if timing[unit][0][name] is not None:
                    earliest = min(earliest, PERIOD - timing[unit][0][name])
                for target, delay in timing[unit][2].get(name, {}).items():
                    earliest = min(earliest, output_required(unit, target) - delay)
                    if (unit, target) in node_of:
                        after = max(after, parts_after[node_of[(unit, target)]] + 1)
            earliest -= args.route
            if (latest, earliest, before, after) != (arrival[node], required[node], parts_before[node],
                                                     parts_after[node]):
                arrival[node], required[node] = latest, earliest
                parts_before[node], parts_after[node] = before, after
                changed = True
        if not changed:
            break
    else:
        print("ERROR: boundary times did not settle, a loop runs through the units", file=sys.stderr)
        return 1

    # SPLITS
    split_at = {}
    for node in nodes:
        share = parts_before[node] / (parts_before[node] + parts_after[node])
        split_at[node] = arrival[node] + (required[node] - arrival[node]) * share

    # Every combinational path between two bits that fit must get its delay
    # between their splits, or the budgets of its unit do not add up.
    combinational = unbudgeted = 0
    for unit, (_, _, through) in timing.items():
        for source, targets in through.items():
            for target, delay in targets.items():
                ends = [node_of.get((unit, source)), node_of.get((unit, target))]
                if None in ends or any(required[node] < arrival[node] for node in ends):
                    continue
                combinational += 1
                if split_at[ends[1]] - split_at[ends[0]] - args.route < delay - 1e-6:
                    print(f"ERROR: {unit} {source} -> {target} gets less than its {delay} ps", file=sys.stderr)
                    unbudgeted += 1
    if unbudgeted:
        return 1

    # BUDGETS
    budgets = defaultdict(lambda: defaultdict(list))  # unit -> (direction, delay, bus) -> indices
    buses = {}
    for node in nodes:
        split = split_at[node]
        entries = [("output", PERIOD - split, unit, name) for unit, name in drivers[node]]
        entries += [("input", split + args.route, unit, name) for unit, name in receivers[node]]
        for direction, delay, unit, name in entries:
            bus, index = split_bit(name)
            rounded = math.ceil(delay / ROUNDING) * ROUNDING
            budgets[unit][(direction, rounded, bus)].append(index)
        slack = required[node] - arrival[node]
        ends = (drivers[node][0][0], split_bit(drivers[node][0][1])[0],
                tuple(sorted({(u, split_bit(n)[0]) for u, n in receivers[node]})))
        if ends not in buses or slack < buses[ends][0]:
            buses[ends] = (slack, arrival[node], required[node] + args.route, split)
    # A part's other ports carry the budget of the unit's port or the slice's
    for unit, name in sorted(set(outer_bits) | glue_ports):
        direction = "output" if name in timing[unit][1] else "input"
        bus, index = split_bit(name)
        budgets[unit][(direction, outer_budget(unit, name, direction), bus)].append(index)

    def budget_lines(unit, indent):
        lines = []
        for (direction, delay, bus), indices in sorted(budgets[unit].items(),
                                                       key=lambda item: (item[0][2], item[0][0], item[0][1])):
            bits = "" if indices == [None] else index_list(indices)
            lines.append(f"{indent}{{{direction} {delay:.0f} {bus} {{{bits}}}}}")
        return lines

    sdc = args.sdc.read_text()
    if BEGIN not in sdc or END not in sdc:
        print(f"ERROR: {args.sdc} has no generated budget block", file=sys.stderr)
        return 1
    if args.parent:
        begin = f"# BEGIN GENERATED PART BUDGETS {args.parent}"
        end = f"# END GENERATED PART BUDGETS {args.parent}"
        lines = [
            begin,
            f"# Written by syn/port_budget.py --parent {args.parent} from the synthesized port timing",
            f"# of its parts and its own budgets above, with {args.route:.0f} ps of route between parts.",
        ]
        for unit in sorted(budgets):
            lines.append(f"dict set part_port_budgets {unit} {{")
            lines += budget_lines(unit, "  ")
            lines.append("}")
        lines.append(end)
        if begin in sdc and end in sdc:
            head, rest = sdc.split(begin, 1)
            tail = rest.split(end, 1)[1]
        elif PART_ANCHOR in sdc:
            head, tail = sdc.split(PART_ANCHOR, 1)
            tail = "\n" + PART_ANCHOR + tail
        else:
            print(f"ERROR: {args.sdc} has no part budget section", file=sys.stderr)
            return 1
        args.sdc.write_text(head + "\n".join(lines) + tail)
    else:
        lines = [
            BEGIN,
            "# Written by syn/port_budget.py from the synthesized port timing of every",
            f"# unit with {args.route:.0f} ps of route between units. Regenerate, do not edit.",
            "set unit_port_budgets {",
        ]
        for unit in sorted(budgets):
            lines.append(f"  {unit} {{")
            lines += budget_lines(unit, "    ")
            lines.append("  }")
        lines += ["}", END]
        head, rest = sdc.split(BEGIN, 1)
        tail = rest.split(END, 1)[1]
        args.sdc.write_text(head + "\n".join(lines) + tail)

    # BOUNDARY TABLE
    table = [f"{'slack':>6} {'arrive':>6} {'needed':>6} {'split':>6}  driver -> receivers (worst bit)"]
    failed = 0
    for (driver, port, ends), (slack, arrive, need, split) in sorted(buses.items(), key=lambda item: item[1][0]):
        receiving = " ".join(f"{unit}.{name}" for unit, name in ends)
        table.append(f"{slack:6.0f} {arrive:6.0f} {need:6.0f} {split:6.0f}  {driver}.{port} -> {receiving}")
        failed += slack < 0
    table.append(f"{len(buses)} boundaries ({len(nodes)} bits), {failed} do not fit {PERIOD:.0f} ps "
                 f"with {args.route:.0f} ps of route at each")
    table.append(f"{combinational} combinational paths between bits that fit, each given its delay")
    if args.parent:
        table.append(f"{len(outer_bits)} part port bits take {args.parent}'s budgets, "
                     f"{len(glue_ports)} meet its own logic and take the slice port budgets")
    text = "\n".join(table) + "\n"
    if args.table:
        args.table.write_text(text)
    print(text, end="")
    return 1 if failed else 0


def source_of(field, assigns):
    return next(source for _, name, source in assigns if name == field)


if __name__ == "__main__":
    sys.exit(main())
