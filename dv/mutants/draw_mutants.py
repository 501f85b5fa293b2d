#!/usr/bin/env python3
import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# OPERATORS
# The first match on the line is replaced
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=!])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![->=])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<![>])>=", ">"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-\[])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("band_to_bor", r"(?<![&])&(?![&])", "|"),
    ("bor_to_band", r"(?<![|])\|(?![|])", "&"),
]

# UNITS AND TESTS
UNITS = ["ingress", "tag_pipe", "victim_sel", "partition_ctrl", "predictor", "sampler", "data_array",
         "mshr", "wbb", "axi_master", "stash_rsp", "regs", "err_rec", "maint"]
SHARED_TESTS = {"sampler": "predictor/tb_sfl_sampler", "err_rec": "regs/tb_sfl_regs"}

# The reset synchronizer has no unit test of its own
COMMON_LIST = "rtl/common.f"
COMMON_TESTS = {
    "sfl_secded_pkg": "secded/tb_sfl_secded",
    "sfl_secded_enc": "secded/tb_sfl_secded",
    "sfl_secded_dec": "secded/tb_sfl_secded",
    "sfl_ram_1p": "ram/tb_sfl_ram",
    "sfl_ram_1r1w": "ram/tb_sfl_ram",
    "sfl_fifo": "fifo/tb_sfl_fifo",
    "sfl_rr_arb": "arb/tb_sfl_rr_arb",
    "sfl_age_matrix": "age_matrix/tb_sfl_age_matrix",
    "sfl_rst_sync": "top/rr_reset_mid_traffic",
}
# The macro tiling of the RAM wrappers only elaborates with the macro define
MACRO_BLOCK_TEST = "ram/tb_sfl_ram_macro"

# CLASSIFICATION
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\b|\?")
CONTROL_TOKENS = {
    "valid", "ready", "state", "busy", "retry", "stall", "grant", "free", "hold", "credit",
    "credits", "claim", "pending", "done", "full", "empty", "hit", "match", "wait", "en",
    "enable", "ack", "lock", "fire", "push", "pop", "take", "accept", "start", "last", "pick",
    "sel", "select", "kill", "flush", "count", "live", "alloc", "issue", "rst", "reset", "busy",
    "oldest", "reserve", "reserved", "refuse", "commit", "drain", "stop", "go", "idle",
}

DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|typedef|struct|enum|"
    r"parameter|[a-z_][a-z0-9_]*_t)\b(?!.*=)", re.IGNORECASE)
SKIP = re.compile(r"^\s*(`|import|parameter|module|endmodule|package|endpackage|function|endfunction|"
                  r"assert|assume|cover|property|sequence|typedef)\b|\$(error|fatal|warning|info|display)")

FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
TABLE = os.path.join("dv", "mutants", "mutants.tsv")
COUNT = 30


def read_list(path):
    files = []
    for line in open(os.path.join(ROOT, path), encoding="utf-8"):
        line = line.strip()
        if line.startswith("-f "):
            files += read_list(line[3:].strip())
        elif line.endswith(".sv"):
            files.append(line)
    return files


def unit_files():
    common = read_list(COMMON_LIST)
    result = [("common", path, COMMON_TESTS[os.path.basename(path)[:-3]]) for path in common]
    for unit in UNITS:
        test = SHARED_TESTS.get(unit, f"{unit}/tb_sfl_{unit}")
        result += [(unit, path, test) for path in read_list(f"rtl/sfl_{unit}.f")
                   if path not in common and os.path.dirname(path) != "rtl"]
    return result


def code_lines(path):
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    codes = [text.split("//", 1)[0].strip() for text in lines]
    is_package = any(re.match(r"^package\b", code) for code in codes)
    conditional = 0
    macro_block = False
    for number, text in enumerate(lines, start=1):
        code = codes[number - 1]
        if re.match(r"^`(ifdef|ifndef)\b", code):
            conditional += 1
        elif re.match(r"^`endif\b", code):
            conditional -= 1
        if conditional:
            continue
        if re.search(r":\s*g_macro\b", code):
            macro_block = True
        elif re.search(r":\s*g_flop\b", code):
            macro_block = False
        if (not code or SKIP.search(code) or DECLARATION.match(code) or re.match(r"^for\s*\(", code)
                or is_package and re.match(r"^localparam\b", code)):
            continue
        yield number, text, statement(codes, number - 1), macro_block


CONTINUED_END = re.compile(r"(&&|\|\||[&|^?:(=+\-{~!])$")
CONTINUED_START = re.compile(r"^(&&|\|\||[&|^?:)+\-}])")


def statement(codes, index):
    first = last = index
    while first > 0 and (CONTINUED_START.match(codes[first]) or CONTINUED_END.search(codes[first - 1])):
        first -= 1
    while last + 1 < len(codes) and (CONTINUED_END.search(codes[last])
                                     or CONTINUED_START.match(codes[last + 1])):
        last += 1
    return " ".join(codes[first:last + 1])


def applicable(code):
    result = []
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            if new != code:
                result.append((name, new))
    return result


def classify(code):
    if CONDITION.search(code) or re.search(r"=\s*1'b[01]\s*[;,]", code):
        return "control"
    tokens = set(re.split(r"[^a-z0-9]+", code.lower().replace("_", " ").replace(".", " ")))
    tokens |= set(re.split(r"[^a-z0-9]+", code.lower()))
    return "control" if tokens & CONTROL_TOKENS else "data"


# shuf reads its random bytes from SHA-256 in counter mode
def shuf(count, seed, directory):
    source = os.path.join(directory, "random.bin")
    with open(source, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(("%s:%d" % (seed, block)).encode()).digest())
    lines = "".join("%d\n" % index for index in range(count))
    out = subprocess.run(["shuf", "--random-source=" + source], input=lines, text=True,
                         capture_output=True, check=True).stdout.split()
    return [int(index) for index in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="sfl-mutants-1")
    parser.add_argument("--add", action="store_true",
                        help="append rows to an existing table (use a new seed)")
    args = parser.parse_args()
    table = os.path.join(ROOT, TABLE)

    existing = []
    if os.path.exists(table):
        if not args.add:
            sys.exit("%s exists; a later draw only adds rows (--add --seed NEW)" % TABLE)
        with open(table, encoding="utf-8") as handle:
            existing = list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                           delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}

    # CANDIDATE LINES
    pool = []
    for unit, path, test in unit_files():
        for number, text, whole, macro_block in code_lines(path):
            if (path, str(number)) in taken:
                continue
            code = text.split("//", 1)[0]
            operators = applicable(code)
            if not operators:
                continue
            pool.append(dict(unit=unit, file=path, line=str(number), text=text, code=code,
                             operators=operators, test=MACRO_BLOCK_TEST if macro_block else test,
                             **{"class": classify(whole)}))

    # DRAW
    with tempfile.TemporaryDirectory() as scratch:
        order = shuf(len(pool), args.seed, scratch)
        want = {"control": COUNT // 2, "data": COUNT - COUNT // 2}
        picked = []
        for index in order:
            row = pool[index]
            if want[row["class"]] > 0:
                want[row["class"]] -= 1
                picked.append(row)
        if any(want.values()):
            sys.exit("not enough candidate lines for %d mutants" % COUNT)

        # OPERATOR PER LINE
        for offset, row in enumerate(picked):
            row["id"] = "M%02d" % (len(existing) + offset + 1)
            choice = shuf(len(row["operators"]), args.seed + ":" + row["id"], scratch)[0]
            name, new = row["operators"][choice]
            row["operator"] = name
            row["old"] = row["text"].strip()
            row["new"] = (new + row["text"][len(row["code"]):]).strip()

    # A later draw appends, so the rows and notes already committed stay as they are
    with open(table, "a" if existing else "w", encoding="utf-8", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        if not existing:
            handle.write("# Deliberate test bugs. Each row is a one-line RTL fault that run_mutants.py\n"
                         "# applies to a copy of the RTL, never to the product. Drawn by draw_mutants.py.\n")
            writer.writeheader()
        writer.writerows({key: row[key] for key in FIELDS} for row in picked)
    print("%d candidate lines (%d control), table has %d rows, %d new"
          % (len(pool), sum(row["class"] == "control" for row in pool),
             len(existing) + len(picked), len(picked)))


if __name__ == "__main__":
    main()
