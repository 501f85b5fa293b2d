#!/usr/bin/env python3
import argparse
import itertools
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


def fail(message):
    sys.exit(f"ERROR: {message}")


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
        if kind == "through":
            through[port][to] = value
        elif kind in ("input", "output"):
            (inputs if kind == "input" else outputs)[port] = value
        else:
            raise ValueError(f"{path}: unknown line {line!r}")
    return inputs, outputs, through


def evaluate(expression, constants):
    text = re.sub(r"[A-Za-z_]\w*", lambda match: str(constants[match.group(0)]) if match.group(0) in constants
                  else fail(f"no value for {match.group(0)} in {expression!r}"), expression)
    if not re.fullmatch(r"[\d\s()+*-]+", text):
        fail(f"cannot evaluate {expression!r}")
    return eval(text)


def read_slice(path, constants):
    # Each instance as (unit, path, connections, lane). A generate loop's
    # genvars are put in as numbers, and an instance of an instance array
    # gets its lane (position, count).
    text = re.sub(r"//.*", "", path.read_text())
    loops = []
    for match in re.finditer(r"\bfor\s*\(\s*genvar\s+(\w+)\s*=\s*([^;]+);\s*\1\s*(<=?)\s*([^;]+);\s*"
                             r"\1\s*(?:\+\+|\+=\s*1|=\s*\1\s*\+\s*1)\s*\)\s*begin\s*:\s*(\w+)", text):
        depth = 1
        for token in re.finditer(r"\b(begin|end)\b", text[match.end():]):
            depth += 1 if token.group(1) == "begin" else -1
            if depth == 0:
                loops.append((match, match.end() + token.start()))
                break
    pattern = re.compile(r"\b(sfl_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+|g_\w+)\s*(?:\[([^\]]*)\])?"
                         r"\s*\((.*?)\);", re.S)
    instances = []
    for match in pattern.finditer(text):
        connections = dict(re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", match.group(4)))
        around = [loop for loop, last in loops if loop.start() < match.start() < last]
        counts = [range(evaluate(loop.group(2), constants),
                        evaluate(loop.group(4), constants) + (loop.group(3) == "<=")) for loop in around]
        for values in itertools.product(*counts):
            genvars = {loop.group(1): str(value) for loop, value in zip(around, values)}
            name = "".join(f"{loop.group(5)}[{value}]." for loop, value in zip(around, values)) + match.group(2)
            wired = {port: re.sub(r"\w+", lambda word: genvars.get(word.group(0), word.group(0)), expr)
                     for port, expr in connections.items()}
            if match.group(3) is None:
                instances.append((match.group(1), name, wired, None))
                continue
            # The right-hand index of an instance array takes the lowest slice
            left, _, right = match.group(3).partition(":")
            left, right = (evaluate(left, constants), evaluate(right, constants)) if right else \
                (0, evaluate(left, constants) - 1)
            for index in range(min(left, right), max(left, right) + 1):
                lane = (abs(index - right), abs(left - right) + 1)
                instances.append((match.group(1), f"{name}[{index}]", wired, lane))
    assigns = re.findall(r"assign\s+(\w+)\.(\w+)\s*=\s*(\w+)\s*;", text)
    top_ports = set(re.findall(r"^\s*(?:input|output)\s+[^;]*?(\w+)\s*,?\s*$", text, re.M))
    return instances, assigns, top_ports


def read_package(path):
    text = re.sub(r"//.*", "", path.read_text())
    constants = {name: int(value) for name, value in
                 re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", text)}
    structs = {name: re.findall(r"(\w+)\s*;", body) for body, name in
               re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S)}
    return constants, structs


def read_budget_lines(text):
    # (bus, bit) to (direction, delay), bit None for a whole bus
    budgets = {}
    for direction, delay, bus, bits in re.findall(r"\{(input|output) (\d+) (\w+) \{([^}]*)\}\}", text):
        if not bits:
            budgets[(bus, None)] = (direction, float(delay))
        for run in bits.split():
            first, _, last = run.partition("-")
            for bit in range(int(first), int(last or first) + 1):
                budgets[(bus, bit)] = (direction, float(delay))
    return budgets


def read_unit_budgets(sdc_text, unit):
    block = sdc_text.split(BEGIN, 1)[1].split(END, 1)[0]
    match = re.search(r"^  " + re.escape(unit) + r" \{\n(.*?)^  \}", block, re.S | re.M)
    return read_budget_lines(match.group(1)) if match else {}


def read_part_budgets(sdc_text, parent, unit):
    begin = f"# BEGIN GENERATED PART BUDGETS {parent}"
    end = f"# END GENERATED PART BUDGETS {parent}"
    if begin not in sdc_text:
        return {}
    block = sdc_text.split(begin, 1)[1].split(end, 1)[0]
    match = re.search(r"^dict set part_port_budgets " + re.escape(unit) + r" \{\n(.*?)^\}", block,
                      re.S | re.M)
    return read_budget_lines(match.group(1)) if match else {}


def index_list(indices):
    runs = []
    for index in sorted(indices):
        if runs and index == runs[-1][1] + 1:
            runs[-1][1] = index
        else:
            runs.append([index, index])
    return " ".join(str(a) if a == b else f"{a}-{b}" for a, b in runs)


def main():
    parser = argparse.ArgumentParser(
        description="Split the clock period across every unit boundary of the slice.")
    parser.add_argument("ports_dir", type=Path)
    parser.add_argument("slice_sv", type=Path)
    parser.add_argument("pkg_sv", type=Path)
    parser.add_argument("sdc", type=Path)
    parser.add_argument("--route", type=float, default=100.0, help="route between units, ps")
    parser.add_argument("--table", type=Path)
    parser.add_argument("--parent", help="unit whose parts are budgeted")
    parser.add_argument("--parts", help="comma-separated parts of the unit")
    parser.add_argument("--fresh", action="store_true",
                        help="split every bit afresh instead of keeping the splits that still fit")
    parser.add_argument("--keep-margin", type=float, default=50.0,
                        help="least time a unit must have to spare on a bit that keeps its split, ps")
    parser.add_argument("--fresh-ports", default="",
                        help="comma-separated port buses split afresh, for a boundary whose timing "
                             "changed in kind (a register added on one side)")
    args = parser.parse_args()
    if bool(args.parent) != bool(args.parts):
        parser.error("--parent and --parts go together")

    # INPUTS
    constants, structs = read_package(args.pkg_sv)
    instances, assigns, top_ports = read_slice(args.slice_sv, constants)
    unit_budgets = {}
    if args.parent:
        parts = args.parts.split(",")
        instances = [instance for instance in instances if instance[0] in parts]
        absent = sorted(set(parts) - {instance[0] for instance in instances})
        if absent:
            fail(f"{args.slice_sv} has no instance of " + " ".join(absent))
        assigns = []
        unit_budgets = read_unit_budgets(args.sdc.read_text(), args.parent)
        if not unit_budgets:
            fail(f"{args.sdc} has no budgets of {args.parent}")
    units = sorted({instance[0] for instance in instances} - {"sfl_rst_sync"})
    missing = [unit for unit in units if not (args.ports_dir / unit / "ports.tsv").is_file()]
    if missing:
        fail("no port timing for " + " ".join(missing))
    timing = {unit: read_ports(args.ports_dir / unit / "ports.tsv") for unit in units}

    # BOUNDARY BITS
    # A bit of the slice is (net, index). Ports on a slice port are left to
    # the slice-level budgets.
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

    # A net as wide as all instances of an instance array is sliced across
    # them, and any other net goes whole to each. A net that no other instance
    # or parent port sizes meets only the parent's own logic, so it is taken whole.
    net_widths = defaultdict(int)
    for unit, _, connections, lane in instances:
        for bus, expression in connections.items():
            if lane is None and unit in timing and (unit, bus) in widths and re.fullmatch(r"\w+", expression):
                net_widths[expression] = max(net_widths[expression], widths[(unit, bus)])
    for bus, bit in unit_budgets:
        net_widths[bus] = max(net_widths[bus], (bit or 0) + 1)

    unit_of = {}  # instance path to unit
    port_bits = {}  # (instance, port bit) to slice bit
    outer_bits = defaultdict(list)  # (part instance, port bit) to bits of ports of the parent unit
    glue_ports = set()  # (part instance, port bit) met by the parent's own logic
    for unit, path, connections, lane in instances:
        if unit not in timing:
            continue
        unit_of[path] = unit
        inputs, outputs, _ = timing[unit]
        for name in list(inputs) + list(outputs):
            bus, index = split_bit(name)
            if bus in NOT_BUDGETED:
                continue
            match = re.match(r"^(\w+)\s*(?:\[([^\[\]:]+)\])?$", connections.get(bus, ""))
            if match is None and bus in connections and not args.parent:
                fail(f"{path}.{bus} is wired to {connections[bus]!r}")
            if match is None:
                if args.parent:
                    glue_ports.add((path, name))
                continue
            net, select = match.groups()
            width = widths[(unit, bus)]
            offset = 0
            if select is not None:
                offset = evaluate(select, constants) * width
            elif lane is not None and net_widths.get(net, width) != width:
                if net_widths[net] != lane[1] * width:
                    fail(f"{path}.{bus} of {width} bits is wired to {net} of {net_widths[net]}")
                offset = lane[0] * width
            if net not in top_ports:
                port_bits[(path, name)] = (net, offset + (index or 0))
            elif args.parent:
                outer_bits[(path, name)].append((net, offset + (index or 0)))

    # Fields assigned into a packed struct, the first field the most significant
    source_width, source_of = {}, {}
    for net, index in port_bits.values():
        source_width[net] = max(source_width.get(net, 0), index + 1)
    for _, field, source in assigns:
        source_of.setdefault(field, source)
    for struct_net, field, source in assigns:
        fields = next(fields for name, fields in structs.items()
                      if field in fields and name.startswith(struct_net))
        offset = sum(source_width[source_of[name]] for name in fields[fields.index(field) + 1:])
        for index in range(source_width[source]):
            parent[find((source, index))] = find((struct_net, offset + index))

    drivers = defaultdict(list)
    receivers = defaultdict(list)
    for (path, name), bit in port_bits.items():
        (drivers if name in timing[unit_of[path]][1] else receivers)[find(bit)].append((path, name))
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
            fail(f"slice bit {node} lacks a driver or a receiver")
        if len(drivers[node]) > 1:
            fail(f"slice bit {node} has {len(drivers[node])} drivers")
    node_of = {key: find(bit) for key, bit in port_bits.items()}

    # ARRIVAL AND REQUIRED TIMES
    # Swept until stable, because a unit's combinational path ties one
    # boundary's times to another's.
    arrival = {node: 0.0 for node in nodes}
    required = {node: PERIOD for node in nodes}
    reverse = defaultdict(dict)
    for unit, (_, _, through) in timing.items():
        for source, targets in through.items():
            for target, delay in targets.items():
                reverse[(unit, target)][source] = delay

    def outer_budget(path, name, direction):
        default = TOP_INPUT_DELAY if direction == "input" else TOP_OUTPUT_DELAY
        delays = []
        for bus, bit in outer_bits.get((path, name), []):
            budget = unit_budgets.get((bus, bit)) or unit_budgets.get((bus, None))
            delays.append(budget[1] if budget is not None and budget[0] == direction else default)
        if not delays or (path, name) in glue_ports:
            delays.append(default)
        return max(delays)

    def input_arrival(path, name):
        if (path, name) in node_of:
            return arrival[node_of[(path, name)]] + args.route
        return None if split_bit(name)[0] in NOT_BUDGETED else outer_budget(path, name, "input")

    def output_required(path, name):
        if (path, name) in node_of:
            return required[node_of[(path, name)]]
        return PERIOD - outer_budget(path, name, "output")

    parts_before = {node: 1 for node in nodes}
    parts_after = {node: 1 for node in nodes}
    for _ in range(100):
        changed = False
        for node in nodes:
            path, name = drivers[node][0]
            latest = timing[unit_of[path]][1][name] or 0.0
            before = 1
            for source, delay in reverse[(unit_of[path], name)].items():
                start = input_arrival(path, source)
                if start is not None:
                    latest = max(latest, start + delay)
                if (path, source) in node_of:
                    before = max(before, parts_before[node_of[(path, source)]] + 1)
            earliest = PERIOD
            after = 1
            for path, name in receivers[node]:
                inputs, _, through = timing[unit_of[path]]
                if inputs[name] is not None:
                    earliest = min(earliest, PERIOD - inputs[name])
                for target, delay in through.get(name, {}).items():
                    earliest = min(earliest, output_required(path, target) - delay)
                    if (path, target) in node_of:
                        after = max(after, parts_after[node_of[(path, target)]] + 1)
            earliest -= args.route
            state = (latest, earliest, before, after)
            if state != (arrival[node], required[node], parts_before[node], parts_after[node]):
                arrival[node], required[node], parts_before[node], parts_after[node] = state
                changed = True
        if not changed:
            break
    else:
        fail("boundary times did not settle, a loop runs through the units")

    # SPLITS
    # A bit with at most U unit parts on its paths before it and D after it is
    # split U / (U + D) of the way from arrival to required time, so a
    # combinational part in mid-chain gets its share of the spare time.
    split_at = {node: arrival[node] + (required[node] - arrival[node])
                * (parts_before[node] / (parts_before[node] + parts_after[node])) for node in nodes}

    # A combinational path between two bits that fit must get its delay
    # between their splits
    combinational = unbudgeted = 0
    for path, unit in unit_of.items():
        for source, targets in timing[unit][2].items():
            for target, delay in targets.items():
                ends = [node_of.get((path, source)), node_of.get((path, target))]
                if None in ends or any(required[node] < arrival[node] for node in ends):
                    continue
                combinational += 1
                if split_at[ends[1]] - split_at[ends[0]] - args.route < delay - 1e-6:
                    print(f"ERROR: {path} {source} -> {target} gets less than its {delay} ps", file=sys.stderr)
                    unbudgeted += 1
    if unbudgeted:
        return 1

    # KEPT SPLITS
    # A bit keeps the budgets it has in the constraint file while every unit
    # on it has --keep-margin to spare under them, on its own paths and on each
    # path through it, so a change in one unit moves no budget of another that
    # still fits. A bit with no budget yet, or whose units do not fit, is split
    # afresh.
    old = {}
    if not args.fresh:
        sdc_text = args.sdc.read_text()
        for unit in units:
            old[unit] = (read_part_budgets(sdc_text, args.parent, unit) if args.parent
                         else read_unit_budgets(sdc_text, unit))

    def old_budget(path, name, direction):
        budget = old.get(unit_of[path], {}).get(split_bit(name))
        return budget[1] if budget is not None and budget[0] == direction else None

    fresh_buses = {bus for bus in args.fresh_ports.split(",") if bus}
    kept = {}  # node to its output delay and the input delay at each receiver
    for node in nodes:
        if {split_bit(name)[0] for _, name in list(drivers[node]) + list(receivers[node])} & fresh_buses:
            continue
        output = old_budget(*drivers[node][0], "output")
        inputs = [old_budget(path, name, "input") for path, name in receivers[node]]
        if output is not None and None not in inputs and PERIOD - output + args.route <= min(inputs):
            kept[node] = (output, inputs)

    def port_budget(path, name, direction):
        node = node_of.get((path, name))
        if node is None:
            if split_bit(name)[0] in NOT_BUDGETED:
                return None
            return outer_budget(path, name, direction)
        if node in kept:
            output, inputs = kept[node]
            return output if direction == "output" else inputs[receivers[node].index((path, name))]
        return PERIOD - split_at[node] if direction == "output" else split_at[node] + args.route

    while True:
        dropped = set()
        for path, unit in unit_of.items():
            inputs, outputs, through = timing[unit]
            for direction, delays in (("input", inputs), ("output", outputs)):
                for name, delay in delays.items():
                    node = node_of.get((path, name))
                    if (node in kept and delay is not None and
                            delay > PERIOD - port_budget(path, name, direction) - args.keep_margin):
                        dropped.add(node)
            for source, targets in through.items():
                for target, delay in targets.items():
                    ends = [node_of.get((path, source)), node_of.get((path, target))]
                    if delay is None or not any(end in kept for end in ends):
                        continue
                    start = port_budget(path, source, "input")
                    stop = port_budget(path, target, "output")
                    if start is not None and stop is not None and \
                            start + delay > PERIOD - stop - args.keep_margin:
                        dropped.update(end for end in ends if end in kept)
        if not dropped:
            break
        for node in dropped:
            del kept[node]

    # BUDGETS
    tightest = {}  # (unit, port bit) to (direction, delay)
    buses = {}
    for node in nodes:
        split = split_at[node]
        entries = [("output", PERIOD - split, path, name) for path, name in drivers[node]]
        entries += [("input", split + args.route, path, name) for path, name in receivers[node]]
        if node in kept:
            split = PERIOD - kept[node][0]
            entries = [("output", kept[node][0], path, name) for path, name in drivers[node]]
            entries += [("input", delay, path, name)
                        for delay, (path, name) in zip(kept[node][1], receivers[node])]
        for direction, delay, path, name in entries:
            key = (unit_of[path], name)
            tightest[key] = max(tightest.get(key, (direction, 0.0)), (direction, delay))
        slack = required[node] - arrival[node]
        ends = (unit_of[drivers[node][0][0]], split_bit(drivers[node][0][1])[0],
                tuple(sorted({(unit_of[p], split_bit(n)[0]) for p, n in receivers[node]})))
        if ends not in buses or slack < buses[ends][0]:
            buses[ends] = (slack, arrival[node], required[node] + args.route, split)
    # A part's other ports carry the budget of the unit's port or the slice's
    for path, name in set(outer_bits) | glue_ports:
        direction = "output" if name in timing[unit_of[path]][1] else "input"
        key = (unit_of[path], name)
        tightest[key] = max(tightest.get(key, (direction, 0.0)), (direction, outer_budget(path, name, direction)))

    # A part with several instances is laid out once, so each of its ports
    # takes the tightest budget over its instances
    budgets = defaultdict(lambda: defaultdict(list))  # unit, (direction, delay, bus): indices
    for (unit, name), (direction, delay) in tightest.items():
        bus, index = split_bit(name)
        budgets[unit][(direction, math.ceil(delay / ROUNDING) * ROUNDING, bus)].append(index)

    def budget_lines(unit, indent):
        return [f"{indent}{{{direction} {delay:.0f} {bus} {{"
                + ("" if indices == [None] else index_list(indices)) + "}}"
                for (direction, delay, bus), indices in
                sorted(budgets[unit].items(), key=lambda item: (item[0][2], item[0][0], item[0][1]))]

    # BOUNDARY TABLE
    table = [f"{'slack':>6} {'arrive':>6} {'needed':>6} {'split':>6}  driver -> receivers (worst bit)"]
    failed = 0
    for (driver, port, ends), (slack, arrive, need, split) in sorted(buses.items(),
                                                                     key=lambda item: item[1][0]):
        receiving = " ".join(f"{unit}.{name}" for unit, name in ends)
        table.append(f"{slack:6.0f} {arrive:6.0f} {need:6.0f} {split:6.0f}  {driver}.{port} -> {receiving}")
        failed += slack < 0
    table.append(f"{len(buses)} boundaries ({len(nodes)} bits), {failed} do not fit {PERIOD:.0f} ps "
                 f"with {args.route:.0f} ps of route at each")
    table.append(f"{combinational} combinational paths between bits that fit, each given its delay")
    table.append(f"{len(kept)} bits keep their budgets from {args.sdc.name} with at least "
                 f"{args.keep_margin:.0f} ps to spare in each unit, {len(nodes) - len(kept)} are split afresh")
    if args.parent:
        outer = {(unit_of[path], name) for path, name in outer_bits}
        glue = {(unit_of[path], name) for path, name in glue_ports}
        table.append(f"{len(outer)} part port bits take {args.parent}'s budgets, "
                     f"{len(glue)} meet its own logic and take the slice port budgets")
    text = "\n".join(table) + "\n"

    # CONSTRAINT FILE
    sdc = args.sdc.read_text()
    if BEGIN not in sdc or END not in sdc:
        fail(f"{args.sdc} has no generated budget block")
    if args.parent:
        begin = f"# BEGIN GENERATED PART BUDGETS {args.parent}"
        end = f"# END GENERATED PART BUDGETS {args.parent}"
        lines = [begin,
                 f"# Written by syn/port_budget.py --parent {args.parent} from the synthesized port timing",
                 f"# of its parts and its own budgets above, with {args.route:.0f} ps of route between parts."]
        for unit in sorted(budgets):
            lines += [f"dict set part_port_budgets {unit} {{"] + budget_lines(unit, "  ") + ["}"]
        lines.append(end)
        if begin not in sdc or end not in sdc:
            if PART_ANCHOR not in sdc:
                fail(f"{args.sdc} has no part budget section")
            sdc = sdc.replace(PART_ANCHOR, f"{begin}{end}\n{PART_ANCHOR}", 1)
    else:
        begin, end = BEGIN, END
        lines = [BEGIN,
                 "# Written by syn/port_budget.py from the synthesized port timing of every",
                 f"# unit with {args.route:.0f} ps of route between units. Regenerate, do not edit.",
                 "set unit_port_budgets {"]
        for unit in sorted(budgets):
            lines += [f"  {unit} {{"] + budget_lines(unit, "    ") + ["  }"]
        lines += ["}", END]
    head, rest = sdc.split(begin, 1)
    sdc = head + "\n".join(lines) + rest.split(end, 1)[1]

    # OUTPUTS
    # The files are written only when every boundary fits, so a failed run
    # leaves the committed constraints as they were
    print(text, end="")
    if failed:
        fail(f"{failed} of {len(buses)} boundaries do not fit, {args.sdc} is left as it was")
    args.sdc.write_text(sdc)
    if args.table:
        args.table.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
