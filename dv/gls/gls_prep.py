#!/usr/bin/env python3
"""usage:
  gls_prep.py netlist AST UNIT IN OUT
  gls_prep.py top-list SLICE_LIST UNIT_FILES OUT [ENTRY ...]
  gls_prep.py checkers CHECKER_LIST UNITS OUT
  gls_prep.py reset-tb AST UNIT CONTROLS OUT CYCLES
  gls_prep.py unreset AST UNIT IN OUT FIELD
  gls_prep.py digest UNIT SET_BITS OUT
  gls_prep.py digest-check UNIT SET_BITS DIGEST
"""

import hashlib
import json
import re
import subprocess
import sys
from pathlib import Path


def fail(message):
    sys.exit(f"ERROR: {message}")


# AST TYPES
# Port types come from slang's dump of the unit's RTL with detailed types,
# where a type printed once before is given by its address.
class Ast:
    def __init__(self, path, top):
        tree = json.loads(Path(path).read_text())
        self.by_addr = {}
        self._index(tree)
        self.top = self._find_instance(tree, top)
        if self.top is None:
            fail(f"no instance of {top} in {path}")

    def _index(self, node):
        if isinstance(node, dict):
            if "addr" in node:
                self.by_addr.setdefault(node["addr"], node)
            for value in node.values():
                self._index(value)
        elif isinstance(node, list):
            for value in node:
                self._index(value)

    def _find_instance(self, node, top):
        if isinstance(node, dict):
            if node.get("kind") == "Instance" and node.get("name") == top:
                return node
            for value in node.values():
                found = self._find_instance(value, top)
                if found is not None:
                    return found
        elif isinstance(node, list):
            for value in node:
                found = self._find_instance(value, top)
                if found is not None:
                    return found
        return None

    def resolve(self, node):
        while True:
            if isinstance(node, str):
                addr = int(node.split()[0])
                if addr not in self.by_addr:
                    fail(f"type {node} not in the AST dump")
                node = self.by_addr[addr]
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
            return {"int": 32, "shortint": 16, "longint": 64, "byte": 8, "integer": 32}[node["name"]]
        if kind == "PackedArrayType":
            high, low = (int(x) for x in node["range"].strip("[]").split(":"))
            return (abs(high - low) + 1) * self.width(node["elementType"])
        if kind == "PackedStructType":
            return sum(self.width(field["type"]) for field in node["members"] if field["kind"] == "Field")
        if kind == "PackedUnionType":
            return max(self.width(field["type"]) for field in node["members"] if field["kind"] == "Field")
        if kind == "EnumType":
            return self.width(node["baseType"])
        fail(f"unsupported port type {kind}")

    def body(self):
        return self.top["body"]["members"]

    def ports(self):
        return [m for m in self.body() if m.get("kind") == "Port"]

    def parameters(self):
        return [m for m in self.body() if m.get("kind") == "Parameter" and m.get("isPort")]

    def select(self, port, path):
        """Bit offset and width of port.field[index].field... in the flat port."""
        entry = next((p for p in self.ports() if p["name"] == port), None)
        if entry is None:
            fail(f"no port {port}")
        node = entry["type"]
        offset = 0
        for step in re.findall(r"\.(\w+)|\[(\d+)\]", path):
            node = self.resolve(node)
            if step[0]:
                if node["kind"] not in ("PackedStructType", "PackedUnionType"):
                    fail(f"{port}{path}: .{step[0]} of a non-struct")
                field = next((f for f in node["members"] if f.get("name") == step[0]), None)
                if field is None:
                    fail(f"{port}{path}: no field {step[0]}")
                offset += field.get("bitOffset", 0)
                node = field["type"]
            else:
                if node["kind"] != "PackedArrayType":
                    fail(f"{port}{path}: [{step[1]}] of a non-array")
                high, low = (int(x) for x in node["range"].strip("[]").split(":"))
                index = int(step[1])
                if not min(high, low) <= index <= max(high, low):
                    fail(f"{port}{path}: index {index} outside {node['range']}")
                offset += abs(index - low) * self.width(node["elementType"])
                node = node["elementType"]
        return offset, self.width(node), entry["direction"]


# NETLIST PORTS
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", re.M)


def netlist_ports(text, unit):
    match = re.search(rf"^module\s+{unit}\s*\(", text, re.M)
    if match is None:
        fail(f"no module {unit} in the netlist")
    end = text.find("endmodule", match.end())
    ports = {}
    for decl in PORT_DECL.finditer(text, match.end(), end):
        width = 1 if decl.group(2) is None else abs(int(decl.group(2)) - int(decl.group(3))) + 1
        ports[decl.group(4)] = (decl.group(1), width)
    return match, ports


def cmd_netlist(ast_path, unit, source, target):
    ast = Ast(ast_path, unit)
    text = Path(source).read_text()
    match, ports = netlist_ports(text, unit)
    modules = re.findall(r"^module\s+(\w+)", text, re.M)
    if modules != [unit]:
        fail(f"{source} holds modules {modules}, expected {unit} alone (a flat netlist)")

    # Every RTL port must be in the netlist at the same width
    directions = {"In": "input", "Out": "output", "InOut": "inout"}
    for port in ast.ports():
        name = port["name"]
        if name not in ports:
            fail(f"{unit}: port {name} is missing from the netlist")
        direction, width = ports.pop(name)
        expected = ast.width(port["type"])
        if direction != directions[port["direction"]] or width != expected:
            fail(f"{unit}: port {name} is {direction} [{width}] in the netlist, "
                 f"{directions[port['direction']]} [{expected}] in the RTL")
    if ports:
        fail(f"{unit}: netlist ports {sorted(ports)} are not in the RTL")

    # Parameters the slice can override are declared with the synthesized
    # value, and any other value given by an instance stops elaboration.
    header_end = text.index(";", match.end()) + 1
    # Verilator builds each netlist as a block of its own with --hierarchical
    lines = ["  /*verilator hier_block*/"]
    for parameter in ast.parameters():
        name, value = parameter["name"], parameter["value"]
        lines.append(f"  parameter {name} = {value};")
        lines.append(f"  if ({name} != {value}) begin : g_synthesized_{name}")
        lines.append(f'    $fatal(1, "{unit} was synthesized with {name} = {value}");')
        lines.append("  end")
    note = f"// {unit} netlist from the flow, with its parameters declared by dv/gls/gls_prep.py\n"
    Path(target).write_text(note + text[:header_end] + "\n" + "".join(l + "\n" for l in lines)
                            + text[header_end:])
    count = len(re.findall(r"^\s*\w+_ASAP7_75t_R\s", text, re.M))
    macros = len(re.findall(r"^\s*fake\w+\s", text, re.M))
    print(f"gls netlist {unit}: {count} cells, {macros} macros, {len(ast.ports())} ports match the RTL")


# FILE LISTS
def expand(list_path, root):
    entries = []
    for raw in Path(list_path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] == "-f":
            entries += expand(root / words[1], root)
        else:
            entries += words
    return entries


def cmd_top_list(slice_list, unit_files, target, extra):
    root = Path(slice_list).resolve().parent.parent
    drop = {str(Path(f)) for f in unit_files.split()}
    entries = []
    for entry in expand(slice_list, root):
        if entry.startswith("+") or entry.startswith("-"):
            entries.append(entry)
        elif entry not in drop:
            entries.append(str((root / entry).resolve()))
    missing = drop - {e for e in expand(slice_list, root)}
    if missing:
        fail(f"{sorted(missing)} not in {slice_list}")
    defines = [e for e in extra if e.startswith("+")]
    files = [e for e in extra if not e.startswith("+")]
    Path(target).write_text("".join(e + "\n" for e in defines + entries + files))


# SOURCE DIGEST
# A netlist is shaped by the unit's RTL, the flow configuration and the
# size, so those are hashed when it is synthesized and again when it is
# simulated. The unit's file list is the one slang elaborates the unit from
# for its port types, which fails on any module the list leaves out. The
# constraint file is left out because synthesis takes its clock period from
# the flow configuration, and the port budgets rewrite the constraint file.
DIGEST_CONFIG = ["syn/config.mk"]


def digest_files(root, unit):
    lists, files = [], []

    def walk(relative):
        lists.append(relative)
        path = root / relative
        if not path.is_file():
            fail(f"no file list {relative} for {unit}")
        for raw in path.read_text().splitlines():
            words = raw.split("//")[0].split()
            if not words:
                continue
            if words[0] == "-f":
                walk(words[1])
            elif not words[0].startswith(("+", "-")):
                files.extend(words)

    walk(f"rtl/{unit}.f")
    return sorted(set(lists + files + DIGEST_CONFIG))


def source_digest(unit, set_bits):
    root = Path.cwd()
    rows = []
    for relative in digest_files(root, unit):
        path = root / relative
        if not path.is_file():
            fail(f"{unit}: source {relative} is missing")
        rows.append((hashlib.sha256(path.read_bytes()).hexdigest(), relative))
    whole = hashlib.sha256(f"{unit} {set_bits}\n".encode())
    for row in rows:
        whole.update(f"{row[0]}  {row[1]}\n".encode())
    return whole.hexdigest(), rows


def git_commit(files):
    try:
        commit = subprocess.run(["git", "rev-parse", "HEAD"], capture_output=True, text=True,
                                check=True).stdout.strip()
        changed = subprocess.run(["git", "status", "--porcelain", "--"] + files,
                                 capture_output=True, text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return "unknown"
    return commit + (" with local changes" if changed else "")


def cmd_digest(unit, set_bits, target):
    whole, rows = source_digest(unit, set_bits)
    lines = [f"digest {whole}", f"unit {unit}", f"set_bits {set_bits}",
             f"commit {git_commit([row[1] for row in rows])}"]
    lines += [f"file {digest}  {relative}" for digest, relative in rows]
    Path(target).write_text("\n".join(lines) + "\n")


def cmd_digest_check(unit, set_bits, recorded_path):
    recorded_file = Path(recorded_path)
    if not recorded_file.is_file():
        fail(f"netlist of {unit} has no source digest ({recorded_path}), so the RTL it was "
             "synthesized from is unknown. Synthesize it again with the gate-level netlist rule.")
    recorded, files = {}, {}
    for line in recorded_file.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key == "file":
            digest, _, relative = value.partition("  ")
            files[relative] = digest
        else:
            recorded[key] = value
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


# Checkers that read signals inside a unit other than their own
SLICE_CHECKER_UNITS = {"sfl_slice_own_chk.sv": {"sfl_tag_pipe", "sfl_mshr", "sfl_wbb"}}


def cmd_checkers(checker_list, units, target):
    root = Path(checker_list).resolve().parent.parent.parent
    replaced = set(units.split())
    kept, left_out = [], []
    for entry in expand(checker_list, root):
        name = Path(entry).name
        owner = name.removesuffix("_chk.sv")
        if owner in replaced or SLICE_CHECKER_UNITS.get(name, set()) & replaced:
            left_out.append(name)
        else:
            kept.append(str((root / entry).resolve()))
    Path(target).write_text("".join(e + "\n" for e in kept))
    print(f"gls checkers: {len(kept)} kept, left out: {' '.join(left_out) or 'none'}")


# RESET FROM X
def read_controls(path, unit):
    controls = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#")[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) != 3 or not re.fullmatch(r"[01]+|ones|zeros", words[2]):
            fail(f"{path}:{number}: expected <unit> <port[.field]> <0|1|ones|zeros>")
        if words[0] == unit:
            controls.append((words[1], words[2]))
    return controls


# The clock stays low for the first 20 ns, so the first check sees what the
# asynchronous reset alone makes of an unknown start.
TB_BODY = """
  initial begin
    clk = 1'b0;
    #20;
    forever #5 clk = ~clk;
  end

  // CHECKS
  // Every listed field must be known at every check, and at its reset value
  // from the first check to the first falling edge after the release.
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned checks = 0;
  logic checking = 1'b0;
  logic at_reset_value = 1'b1;

  task automatic check(input string name, input logic [1023:0] seen, input logic [1023:0] expected,
                       input int unsigned width);
    logic [1023:0] mask;
    mask = (1024'b1 << width) - 1;
    checks++;
    if ($isunknown(seen & mask) || (at_reset_value && ((seen ^ expected) & mask) != '0)) begin
      errors++;
      if (errors <= 20)
        $display("ERROR cycle %0d: %s is %0h, expected %0h", cycle, name, seen[63:0] & mask[63:0],
                 expected[63:0] & mask[63:0]);
    end
  endtask

  task automatic check_all();
{calls}
  endtask

  always @(negedge clk) begin
    cycle++;
    if (checking) check_all();
  end

  // SEQUENCE
  // rst_n is low from time zero, so no flop is clocked before the reset
  // reaches it.
  initial begin
    rst_n = 1'b0;
    #15 check_all();
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1 at_reset_value = 1'b0;
    repeat (RunCycles) @(posedge clk);
    @(negedge clk);
    $display("gls reset {unit}: %0d checks of {fields} control fields ({bits} bits) in %0d cycles",
             checks, cycle);
    if (errors == 0 && checks > 0) $display("PASS gls_reset_{unit}");
    else $display("FAIL gls_reset_{unit} (%0d errors)", errors);
    $finish;
  end

endmodule
"""


def cmd_reset_tb(ast_path, unit, controls_path, target, cycles):
    ast = Ast(ast_path, unit)
    controls = read_controls(controls_path, unit)
    if not controls:
        fail(f"no control output of {unit} in {controls_path}")
    widths = {p["name"]: ast.width(p["type"]) for p in ast.ports()}
    directions = {p["name"]: p["direction"] for p in ast.ports()}
    checks = []
    for name, value in controls:
        port = re.match(r"\w+", name).group(0)
        offset, width, direction = ast.select(port, name[len(port):])
        if direction != "Out":
            fail(f"{unit}: {name} is not an output")
        if width > 1024:
            fail(f"{unit}: {name} is {width} bits, wider than the 1,024 bits the testbench compares")
        if value == "ones":
            expected = "'1"
        elif value == "zeros":
            expected = "'0"
        else:
            if len(value) != width:
                fail(f"{unit}: {name} is {width} bits, expected value {value}")
            expected = f"{width}'b{value}"
        checks.append((name, port, offset, width, expected))
    bits = sum(c[3] for c in checks)

    out = [f"// Reset of the {unit} netlist from an unknown start, in Icarus.",
           "`timescale 1ns / 1ps", "", f"module sfl_gls_reset_{unit.removeprefix('sfl_')}_tb;", "",
           "  localparam int unsigned ResetCycles = 8;",
           f"  localparam int unsigned RunCycles = {cycles};", "",
           "  logic clk;", "  logic rst_n;"]
    for name in widths:
        if name in ("clk", "rst_n"):
            continue
        out.append(f"  logic [{widths[name] - 1}:0] {name};")
    out += ["", "  // Inputs are held at zero, so only the reset moves the unit",
            f"  {unit} u_dut ("]
    names = list(widths)
    for i, name in enumerate(names):
        comma = "," if i < len(names) - 1 else ""
        out.append(f"      .{name}({name}){comma}")
    out += ["  );", ""]
    for name in names:
        if directions[name] == "In" and name not in ("clk", "rst_n"):
            out.append(f"  assign {name} = '0;")
    calls = []
    for name, port, offset, width, expected in checks:
        value = {"'1": f"{{{width}{{1'b1}}}}", "'0": f"{width}'b0"}.get(expected, expected)
        calls.append(f"    check(\"{name}\", 1024'({port}[{offset}+:{width}]), 1024'({value}), {width});")
    out += TB_BODY.format(calls="\n".join(calls), unit=unit, fields=len(checks), bits=bits).splitlines()
    Path(target).write_text("\n".join(out) + "\n")


# RESET PROBE
# A copy of a netlist in which the flop nearest to one control bit has its
# reset pin tied off, so that the reset testbench can be shown to fail.
CELL = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s+(\S+)\s*\((.*?)\);", re.M | re.S)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")
OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "GCLK"}


def cmd_unreset(ast_path, unit, source, target, field):
    ast = Ast(ast_path, unit)
    port = re.match(r"\w+", field).group(0)
    offset, _, _ = ast.select(port, field[len(port):])
    port_width = next(ast.width(p["type"]) for p in ast.ports() if p["name"] == port)
    text = Path(source).read_text()
    driver, cells = {}, {}
    for cell in CELL.finditer(text):
        pins = {pin: net.strip() for pin, net in PIN.findall(cell.group(3))}
        cells[cell.group(2)] = (cell.group(1), pins, cell.span(3))
        for pin, net in pins.items():
            if pin in OUTPUT_PINS:
                driver[net] = cell.group(2)
    for lhs, rhs in re.findall(r"^\s*assign\s+(.+?)\s*=\s*(.+?);", text, re.M):
        driver[lhs.strip()] = ("assign", rhs.strip())

    # Breadth first from the field's lowest bit to the nearest flop with a reset
    start = f"{port}[{offset}]" if port_width > 1 else port
    queue, seen, flops = [start], {start}, []
    while queue and not flops:
        net = queue.pop(0)
        source_cell = driver.get(net)
        if source_cell is None:
            continue
        if isinstance(source_cell, tuple):
            inputs = [source_cell[1]]
        else:
            kind, pins, _ = cells[source_cell]
            if kind.startswith("DFF"):
                if "RESETN" in pins and not pins["RESETN"].startswith("1'"):
                    flops.append(source_cell)
                continue
            inputs = [net for pin, net in pins.items() if pin not in OUTPUT_PINS]
        for net in inputs:
            if net not in seen:
                seen.add(net)
                queue.append(net)
    if not flops:
        fail(f"{unit}: no reset flop found behind {field}")
    name = flops[0]
    kind, pins, (begin, end) = cells[name]
    body = text[begin:end].replace(f".RESETN({pins['RESETN']})", ".RESETN(1'b1)")
    Path(target).write_text(text[:begin] + body + text[end:])
    print(f"gls probe {unit}: {kind} {name} behind {field} has RESETN tied high")


def main(argv):
    if len(argv) < 2:
        fail(__doc__)
    command, args = argv[1], argv[2:]
    if command == "netlist" and len(args) == 4:
        cmd_netlist(*args)
    elif command == "top-list" and len(args) >= 3:
        cmd_top_list(args[0], args[1], args[2], args[3:])
    elif command == "checkers" and len(args) == 3:
        cmd_checkers(*args)
    elif command == "unreset" and len(args) == 5:
        cmd_unreset(*args)
    elif command == "digest" and len(args) == 3:
        cmd_digest(*args)
    elif command == "digest-check" and len(args) == 3:
        cmd_digest_check(*args)
    elif command == "reset-tb" and len(args) == 5:
        cmd_reset_tb(args[0], args[1], args[2], args[3], int(args[4]))
    else:
        fail(__doc__)


if __name__ == "__main__":
    main(sys.argv)
