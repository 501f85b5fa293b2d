#!/usr/bin/env python3
import hashlib
import json
import re
import subprocess
import sys
from pathlib import Path

USAGE = """usage:
  gls_prep.py netlist AST UNIT IN OUT
  gls_prep.py top-list SLICE_LIST UNIT_FILES OUT [ENTRY ...]
  gls_prep.py checkers CHECKER_LIST UNITS OUT
  gls_prep.py reset-tb AST UNIT CONTROLS OUT CYCLES
  gls_prep.py unreset AST UNIT IN OUT FIELD
  gls_prep.py digest UNIT SET_BITS OUT
  gls_prep.py digest-check UNIT SET_BITS DIGEST"""

DIRECTIONS = {"In": "input", "Out": "output", "InOut": "inout"}
INTEGER_WIDTHS = {"int": 32, "shortint": 16, "longint": 64, "byte": 8, "integer": 32}


def fail(message):
    sys.exit(f"ERROR: {message}")


def nodes(tree):
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, dict):
            yield node
            node = list(node.values())
        if isinstance(node, list):
            stack.extend(reversed(node))


# PORT TYPES
# slang's dump with detailed types gives a type printed before by its address
class Ast:
    def __init__(self, path, top):
        tree = json.loads(Path(path).read_text())
        self.by_address = {}
        self.top = None
        for node in nodes(tree):
            if "addr" in node:
                self.by_address.setdefault(node["addr"], node)
            if self.top is None and node.get("kind") == "Instance" and node.get("name") == top:
                self.top = node
        if self.top is None:
            fail(f"no instance of {top} in {path}")
        members = self.top["body"]["members"]
        self.ports = [member for member in members if member.get("kind") == "Port"]
        self.parameters = [member for member in members
                           if member.get("kind") == "Parameter" and member.get("isPort")]

    def resolve(self, node):
        while True:
            if isinstance(node, str):
                address = int(node.split()[0])
                if address not in self.by_address:
                    fail(f"type {node} not in the AST dump")
                node = self.by_address[address]
            elif node.get("kind") == "TypeAlias":
                node = node["target"]
            else:
                return node

    def width(self, node):
        node = self.resolve(node)
        kind = node["kind"]
        if kind == "ScalarType":
            return 1
        if kind == "PredefinedIntegerType":
            return INTEGER_WIDTHS[node["name"]]
        if kind == "PackedArrayType":
            high, low = range_of(node)
            return (abs(high - low) + 1) * self.width(node["elementType"])
        if kind in ("PackedStructType", "PackedUnionType"):
            fields = [self.width(field["type"]) for field in node["members"]
                      if field["kind"] == "Field"]
            return sum(fields) if kind == "PackedStructType" else max(fields)
        if kind == "EnumType":
            return self.width(node["baseType"])
        fail(f"unsupported port type {kind}")

    def port(self, name):
        found = [port for port in self.ports if port["name"] == name]
        return found[0] if found else fail(f"no port {name}")

    def select(self, field):
        # Offset, width and direction of port.field[index] in the flat port
        name = re.match(r"\w+", field).group(0)
        entry = self.port(name)
        node = entry["type"]
        offset = 0
        for member, index in re.findall(r"\.(\w+)|\[(\d+)\]", field[len(name):]):
            node = self.resolve(node)
            if member:
                found = [item for item in node.get("members", []) if item.get("name") == member]
                if node["kind"] not in ("PackedStructType", "PackedUnionType") or not found:
                    fail(f"{field}: no field {member}")
                offset += found[0].get("bitOffset", 0)
                node = found[0]["type"]
            else:
                if node["kind"] != "PackedArrayType":
                    fail(f"{field}: [{index}] of a non-array")
                high, low = range_of(node)
                if not min(high, low) <= int(index) <= max(high, low):
                    fail(f"{field}: index {index} outside {node['range']}")
                offset += abs(int(index) - low) * self.width(node["elementType"])
                node = node["elementType"]
        return name, offset, self.width(node), entry["direction"]


def range_of(node):
    return tuple(int(bound) for bound in node["range"].strip("[]").split(":"))


# NETLIST
PORT_DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", re.M)


def cmd_netlist(ast_path, unit, source, target):
    ast = Ast(ast_path, unit)
    text = Path(source).read_text()
    modules = re.findall(r"^module\s+(\w+)", text, re.M)
    if modules != [unit]:
        fail(f"{source} holds modules {modules}, expected {unit} alone (a flat netlist)")
    header = re.search(rf"^module\s+{unit}\s*\(", text, re.M)
    ports = {}
    for declaration in PORT_DECLARATION.finditer(text, header.end(), text.find("endmodule")):
        direction, high, low, name = declaration.groups()
        ports[name] = (direction, 1 if high is None else abs(int(high) - int(low)) + 1)

    # PORTS AGAINST THE RTL
    for port in ast.ports:
        name = port["name"]
        if name not in ports:
            fail(f"{unit}: port {name} is missing from the netlist")
        direction, width = ports.pop(name)
        expected = (DIRECTIONS[port["direction"]], ast.width(port["type"]))
        if (direction, width) != expected:
            fail(f"{unit}: port {name} is {direction} [{width}] in the netlist, "
                 f"{expected[0]} [{expected[1]}] in the RTL")
    if ports:
        fail(f"{unit}: netlist ports {sorted(ports)} are not in the RTL")

    # PARAMETERS
    # Declared at the synthesized value, and any other value stops elaboration.
    # Verilator builds each netlist as a block of its own with --hierarchical.
    header_end = text.index(";", header.end()) + 1
    lines = ["  /*verilator hier_block*/"]
    for parameter in ast.parameters:
        name, value = parameter["name"], parameter["value"]
        lines += [f"  parameter {name} = {value};",
                  f"  if ({name} != {value}) begin : g_synthesized_{name}",
                  f'    $fatal(1, "{unit} was synthesized with {name} = {value}");',
                  "  end"]
    note = f"// {unit} netlist from the flow, with its parameters declared by dv/gls/gls_prep.py\n"
    Path(target).write_text(note + text[:header_end] + "\n" + "".join(line + "\n" for line in lines)
                            + text[header_end:])
    cells = len(re.findall(r"^\s*\w+_ASAP7_75t_R\s", text, re.M))
    macros = len(re.findall(r"^\s*fake\w+\s", text, re.M))
    print(f"gls netlist {unit}: {cells} cells, {macros} macros, {len(ast.ports)} ports match the RTL")


# FILE LISTS
def expand(list_path, root, lists=None):
    if not Path(list_path).is_file():
        fail(f"no file list {list_path}")
    entries = []
    for raw in Path(list_path).read_text().splitlines():
        words = raw.split("//")[0].split()
        if words and words[0] == "-f":
            if lists is not None:
                lists.append(words[1])
            entries += expand(root / words[1], root, lists)
        else:
            entries += words
    return entries


def cmd_top_list(slice_list, unit_files, target, extra):
    root = Path(slice_list).resolve().parent.parent
    drop = {str(Path(name)) for name in unit_files.split()}
    listed = expand(slice_list, root)
    missing = drop - set(listed)
    if missing:
        fail(f"{sorted(missing)} not in {slice_list}")
    entries = [entry if entry.startswith(("+", "-")) else str((root / entry).resolve())
               for entry in listed if entry not in drop]
    defines = [entry for entry in extra if entry.startswith("+")]
    files = [entry for entry in extra if not entry.startswith("+")]
    Path(target).write_text("".join(entry + "\n" for entry in defines + entries + files))


# Checkers that read signals inside a unit other than their own
SLICE_CHECKER_UNITS = {"sfl_slice_own_chk.sv": {"sfl_tag_pipe", "sfl_mshr", "sfl_wbb"},
                       "sfl_slice_copy_chk.sv": {"sfl_tag_pipe", "sfl_wbb", "sfl_stash_rsp"}}


def cmd_checkers(checker_list, units, target):
    root = Path(checker_list).resolve().parent.parent.parent
    replaced = set(units.split())
    kept, left_out = [], []
    for entry in expand(checker_list, root):
        name = Path(entry).name
        if name.removesuffix("_chk.sv") in replaced or SLICE_CHECKER_UNITS.get(name, set()) & replaced:
            left_out.append(name)
        else:
            kept.append(str((root / entry).resolve()))
    Path(target).write_text("".join(entry + "\n" for entry in kept))
    print(f"gls checkers: {len(kept)} kept, left out: {' '.join(left_out) or 'none'}")


# SOURCE DIGEST
# A netlist is shaped by the unit's RTL (its list, as slang reads it for the
# port types), the flow configuration and the size. The constraint file is
# left out, because synthesis takes its clock from the flow configuration and
# the port budgets rewrite the constraint file.
DIGEST_CONFIG = ["syn/config.mk"]


def source_digest(unit, set_bits):
    root = Path.cwd()
    lists = [f"rtl/{unit}.f"]
    files = [entry for entry in expand(root / lists[0], root, lists)
             if not entry.startswith(("+", "-"))]
    names = sorted(set(lists + files + DIGEST_CONFIG))
    for relative in names:
        if not (root / relative).is_file():
            fail(f"{unit}: source {relative} is missing")
    rows = [(hashlib.sha256((root / relative).read_bytes()).hexdigest(), relative) for relative in names]
    text = f"{unit} {set_bits}\n" + "".join(f"{digest}  {relative}\n" for digest, relative in rows)
    return hashlib.sha256(text.encode()).hexdigest(), rows


def cmd_digest(unit, set_bits, target):
    whole, rows = source_digest(unit, set_bits)
    files = [relative for _, relative in rows]
    try:
        commit = subprocess.run(["git", "rev-parse", "HEAD"], capture_output=True, text=True,
                                check=True).stdout.strip()
        if subprocess.run(["git", "status", "--porcelain", "--"] + files, capture_output=True,
                          text=True, check=True).stdout.strip():
            commit += " with local changes"
    except (OSError, subprocess.CalledProcessError):
        commit = "unknown"
    lines = [f"digest {whole}", f"unit {unit}", f"set_bits {set_bits}", f"commit {commit}"]
    Path(target).write_text("".join(line + "\n" for line in lines + [f"file {digest}  {relative}"
                                                                      for digest, relative in rows]))


def cmd_digest_check(unit, set_bits, recorded_path):
    if not Path(recorded_path).is_file():
        fail(f"netlist of {unit} has no source digest ({recorded_path}), so the RTL it was "
             "synthesized from is unknown. Synthesize it again with the gate-level netlist rule.")
    lines = [line.partition(" ") for line in Path(recorded_path).read_text().splitlines()]
    recorded = {key: value for key, _, value in lines if key != "file"}
    files = {relative: digest for digest, _, relative in
             (value.partition("  ") for key, _, value in lines if key == "file")}
    if "digest" not in recorded:
        fail(f"{recorded_path} has no digest line")
    whole, rows = source_digest(unit, set_bits)
    commit = recorded.get("commit", "unknown")
    if recorded.get("unit") != unit or recorded.get("set_bits") != str(set_bits):
        fail(f"netlist of {unit} at {set_bits} set-index bits was synthesized as "
             f"{recorded.get('unit')} at {recorded.get('set_bits')} bits ({recorded_path})")
    if recorded["digest"] != whole:
        tree = {relative: digest for digest, relative in rows}
        differ = sorted(name for name in set(tree) | set(files) if tree.get(name) != files.get(name))
        fail(f"netlist of {unit} was synthesized from other RTL (commit {commit}). Files that differ "
             f"from the tree: {' '.join(differ) or 'none listed'}.")
    print(f"gls digest {unit}: sources match the netlist (synthesized from commit {commit})")


# RESET FROM X
# The clock, checks and sequence are in dv/gls/sfl_gls_reset_unit.svh
def cmd_reset_tb(ast_path, unit, controls_path, target, cycles):
    ast = Ast(ast_path, unit)
    calls, bits = [], 0
    for number, raw in enumerate(Path(controls_path).read_text().splitlines(), 1):
        words = raw.split("#")[0].split()
        if not words:
            continue
        if len(words) != 3 or not re.fullmatch(r"[01]+|ones|zeros", words[2]):
            fail(f"{controls_path}:{number}: expected <unit> <port[.field]> <0|1|ones|zeros>")
        if words[0] != unit:
            continue
        field, value = words[1:]
        port, offset, width, direction = ast.select(field)
        if direction != "Out":
            fail(f"{unit}: {field} is not an output")
        if width > 1024:
            fail(f"{unit}: {field} is {width} bits, wider than the 1,024 bits the testbench compares")
        if value not in ("ones", "zeros") and len(value) != width:
            fail(f"{unit}: {field} is {width} bits, expected value {value}")
        expected = {"ones": f"{{{width}{{1'b1}}}}", "zeros": f"{width}'b0"}.get(value,
                                                                             f"{width}'b{value}")
        calls.append(f'    check("{field}", 1024\'({port}[{offset}+:{width}]), 1024\'({expected}), '
                     f"{width});")
        bits += width
    if not calls:
        fail(f"no control output of {unit} in {controls_path}")

    names = [port["name"] for port in ast.ports]
    out = [f"// Reset of the {unit} netlist from an unknown start, in Icarus.",
           "`timescale 1ns / 1ps", "", f"module sfl_gls_reset_{unit.removeprefix('sfl_')}_tb;", "",
           f'  localparam string Unit = "{unit}";',
           f"  localparam int unsigned Fields = {len(calls)};",
           f"  localparam int unsigned Bits = {bits};",
           "  localparam int unsigned ResetCycles = 8;",
           f"  localparam int unsigned RunCycles = {int(cycles)};", "", "  logic clk;", "  logic rst_n;"]
    out += [f"  logic [{ast.width(port['type']) - 1}:0] {port['name']};" for port in ast.ports
            if port["name"] not in ("clk", "rst_n")]
    out += ["", "  // Inputs are held at zero, so only the reset moves the unit", f"  {unit} u_dut ("]
    out += [f"      .{name}({name})," for name in names]
    out[-1] = out[-1].rstrip(",")
    out += ["  );", ""]
    out += [f"  assign {port['name']} = '0;" for port in ast.ports
            if port["direction"] == "In" and port["name"] not in ("clk", "rst_n")]
    out += ["", "  task automatic check_all();"] + calls + ["  endtask", ""]
    out += ['`include "sfl_gls_reset_unit.svh"', "", "endmodule"]
    Path(target).write_text("\n".join(out) + "\n")


# RESET PROBE
# The flop nearest to one control bit has its reset pin tied off, to show
# that the reset testbench fails.
CELL = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s+(\S+)\s*\((.*?)\);", re.M | re.S)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")
OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "GCLK"}


def cmd_unreset(ast_path, unit, source, target, field):
    ast = Ast(ast_path, unit)
    port, offset, _, _ = ast.select(field)
    text = Path(source).read_text()
    driver, cells = {}, {}
    for cell in CELL.finditer(text):
        pins = {pin: net.strip() for pin, net in PIN.findall(cell.group(3))}
        cells[cell.group(2)] = (cell.group(1), pins, cell.span(3))
        driver.update((net, cell.group(2)) for pin, net in pins.items() if pin in OUTPUT_PINS)
    for left, right in re.findall(r"^\s*assign\s+(.+?)\s*=\s*(.+?);", text, re.M):
        driver[left.strip()] = ("assign", right.strip())

    # Breadth first from the lowest bit of the field
    start = f"{port}[{offset}]" if ast.width(ast.port(port)["type"]) > 1 else port
    queue, seen, flop = [start], {start}, None
    while queue and flop is None:
        source_cell = driver.get(queue.pop(0))
        if source_cell is None:
            continue
        if isinstance(source_cell, tuple):
            inputs = [source_cell[1]]
        else:
            kind, pins, _ = cells[source_cell]
            if kind.startswith("DFF"):
                if "RESETN" in pins and not pins["RESETN"].startswith("1'"):
                    flop = source_cell
                continue
            inputs = [net for pin, net in pins.items() if pin not in OUTPUT_PINS]
        queue += [net for net in inputs if net not in seen]
        seen.update(inputs)
    if flop is None:
        fail(f"{unit}: no reset flop found behind {field}")
    kind, pins, (begin, end) = cells[flop]
    body = text[begin:end].replace(f".RESETN({pins['RESETN']})", ".RESETN(1'b1)")
    Path(target).write_text(text[:begin] + body + text[end:])
    print(f"gls probe {unit}: {kind} {flop} behind {field} has RESETN tied high")


COMMANDS = {"netlist": (cmd_netlist, 4), "checkers": (cmd_checkers, 3),
            "unreset": (cmd_unreset, 5), "digest": (cmd_digest, 3),
            "digest-check": (cmd_digest_check, 3), "reset-tb": (cmd_reset_tb, 5)}

if __name__ == "__main__":
    command, args = (sys.argv[1], sys.argv[2:]) if len(sys.argv) > 1 else ("", [])
    if command == "top-list" and len(args) >= 3:
        cmd_top_list(args[0], args[1], args[2], args[3:])
    elif command in COMMANDS and len(args) == COMMANDS[command][1]:
        COMMANDS[command][0](*args)
    else:
        fail(USAGE)
