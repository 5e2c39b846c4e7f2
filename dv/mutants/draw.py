#!/usr/bin/env python3
# Mutant line draw

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "waiver"]

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py
# applies to a copy of the RTL under build/mutants/<id>/, never to the shipped
# sources, to show that the named test catches it.
# Rows are only ever added. A row is removed only when it does not build or
# its line is gone from the RTL. The waiver column holds a reason or is empty.
# Removed because the line is gone: m10 (the configuration block now decodes
# its registers for both the APB port and the register window), m19 and m28
# (the CSRs moved into one triplicated state register). m33 to m35 replace
# them in the same unit. Removed because the line is gone: m14 (the fetch
# request now also waits for the I-cache) and m36 (the safety manager registers
# its events); m60 and m61 replace them in the same units. Removed because the
# line is gone: m04 (device stores drain through the store buffer), m34 (the
# window write queue is triplicated), m44 (the DMA beats carry parity) and m48
# (window loads wait for older window stores); m62 to m65 replace them in the
# same units. Removed because the line is gone: m01 and m33 (configuration
# writes are decoded from a register), m06, m15 and m32 (the register files
# pick their rows from an armed bit), m35, m42 and m49 (CSR and MPU writes come
# from registered commit events), m45 (the phase table holds three copies of
# each entry), m51 (the self-test runs one sequence per pair) and m64 (the AXI
# slave votes its burst state); m66 to m76 replace them in the same units.
# Rows from m77 on are drawn from the files that those changes rewrote.
"""

SEED = 20261220
PER_KIND = 15

# Files that are simulation models or pure declarations
SKIP_DIRS = ("rtl/common/sim/", "rtl/cfg/", "rtl/lint/")

# Package functions are charged to the unit that tests their callers, and the
# register window to its own testbench, not to the larger load-store unit one
UNIT_OVERRIDE = {
    "rtl/pkg/cor_pkg.sv": "lsu",
    "rtl/common/cor_secded_pkg.sv": "secded",
    "rtl/lsu/cor_lsu_window.sv": "lrw",
}

# Top-level program that exercises each file without a unit testbench
TOP_TEST = {
    "rtl/common/cor_rst_sync.sv": "top:large:alu_rv32i:mand",
    "rtl/core/cor_fwd_pick.sv": "top:large:bypass_distance:mand",
    "rtl/core/cor_acc_pick.sv": "top:large:mac_chain:mand",
    "rtl/core/cor_rr_stage.sv": "top:large:bypass_distance:mand",
    "rtl/core/cor_core.sv": "top:large:load_store:mand",
    "rtl/top/cor_top.sv": "top:large:load_store:mand",
}

# Program for a core line, chosen by the first keyword it holds
TOP_KEYWORDS = [
    ("csr", "csr_access"),
    ("acc", "mac_chain"),
    ("mac", "mac_chain"),
    ("div", "mul_div"),
    ("exc", "exc_mem_slot0"),
    ("trap", "exc_mem_slot0"),
    ("taken", "branches"),
    ("branch", "branches"),
    ("fwd", "bypass_distance"),
    ("st_", "store_drain_split"),
    ("ld_", "load_store"),
]


def top_test(rel, text):
    for keyword, program in TOP_KEYWORDS:
        if keyword in text.lower():
            return "top:large:%s:mand" % program
    return TOP_TEST.get(rel, "top:large:load_store:mand")


CONTROL_NAMES = re.compile(
    r"(valid|ready|hold|kill|stall|flush|_en\b|_en_|en_[dq]\b|_we\b|we_|\bwe\b|req|gnt|grant|sel|state|busy|"
    r"stop|trap|commit|withhold|replay|start|done|hit|match|pending|full|empty|fire|ack|mret|"
    r"serialize|fatal|taken|enable|mode|split|stage|fwd|use|claim|pick|found|differs|clear|"
    r"keep|drain|scrub|active|ok|err|bad|fix|last|first|more|wait|go|run|cnt|count|ptr|idx|"
    r"head|tail|lock|own|allow|block|skip|retry|phase|step|sat|overflow|less|_re\b|only)", re.I)
DATA_NAMES = re.compile(
    r"(data|result|addr|pc\b|pc_|_pc|target|cw\b|_cw|syndrome|parity|sum|prod|quot|rem|"
    r"tval|cause|epc|wdata|rdata|operand|imm|value|chk|flip|strb|mask|shift)", re.I)

DECL = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|var|typedef|localparam|"
    r"parameter|import|export|\w+_t|\w+_e)\b[^=]*;$")
SKIP_START = re.compile(
    r"^(module|package|function|task|import|`include|`define|`timescale|always_ff|always_comb|"
    r"always_latch|always\b|initial|generate|for\s*\(|default\s*:\s*;|\$error|\$fatal|"
    r"\$display|/\*|\*)")
BEGIN_END = re.compile(r"((end\w*|begin|else|join)\b\s*(:\s*\w+)?\s*)+")
ASSERT_START = re.compile(r"^(`COR_\w*ASSERT\w*|assert\b|assume\b|cover\b|\w+\s*:\s*assert\b)")


def rtl_files():
    files = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        if not rel.startswith(SKIP_DIRS):
            files.append(rel)
    return files


def unit_map():
    owners = {}
    for files_f in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        unit = files_f.parent.name
        rtl = [line.strip() for line in files_f.read_text().splitlines()
               if line.strip().startswith("rtl/") and line.strip().endswith(".sv")]
        for rel in rtl:
            owners.setdefault(rel, []).append((len(rtl), unit))
    result = {}
    for rel, units in owners.items():
        result[rel] = min(units)[1]
    result.update(UNIT_OVERRIDE)
    return result


def strip_comment(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


def paren_depth(text):
    return text.count("(") - text.count(")")


def candidate_lines(rel):
    """Yield (line number, text, statement left-hand side) of mutable lines."""
    lines = (ROOT / rel).read_text().splitlines()
    is_package = bool(re.search(r"^\s*package\b", "\n".join(lines), re.M))
    in_func = False
    skip_depth = 0
    header = None
    header_depth = 0
    header_paren = False
    declaration = False
    function_name = [""]
    assert_depth = 0
    in_block_comment = False
    lhs = ""
    for number, raw in enumerate(lines, 1):
        text = strip_comment(raw).strip()
        if in_block_comment:
            if "*/" in raw:
                in_block_comment = False
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue

        # Skip simulation-only blocks
        if re.match(r"^`if(n)?def\b", text):
            skip_depth += 1
            continue
        if skip_depth:
            if text.startswith("`endif"):
                skip_depth -= 1
            continue
        if not text or text.startswith("`"):
            if assert_depth == 0 and not ASSERT_START.match(text):
                continue

        # Skip module and function headers up to their closing semicolon
        if header:
            header_depth += paren_depth(text)
            header_paren = header_paren or "(" in text
            if header_depth <= 0 and text.endswith(";") and (header_paren or not text.startswith("import")):
                header = None
            continue
        if re.match(r"^(module|function|task)\b", text):
            if text.startswith("function"):
                in_func = True
                function_name = re.findall(r"(\w+)\s*\(", text)[:1] or [""]
            header_depth = paren_depth(text)
            header_paren = "(" in text
            if not (header_depth <= 0 and text.endswith(";")):
                header = text
            continue

        # Skip parameters and types, including their continuation lines
        if declaration:
            declaration = not text.endswith(";")
            continue
        if re.match(r"^(parameter|localparam|typedef)\b", text):
            declaration = not text.endswith(";")
            continue
        if re.search(r"\bbegin\s*:", text) or re.match(r"^\.[A-Z][A-Z0-9_]*\s*\(", text):
            continue
        if re.search(r"\b\w*rst_n\w*\b", text) and re.match(r"^(end\s+)?(else\s+)?if\b", text):
            continue
        if text.startswith("endfunction"):
            in_func = False
            function_name = [""]
            continue

        # Skip assertions, including their continuation lines
        if assert_depth > 0:
            assert_depth += paren_depth(text)
            continue
        if ASSERT_START.match(text):
            assert_depth = paren_depth(text)
            continue

        if is_package and not in_func:
            continue
        if DECL.match(text) or SKIP_START.match(text):
            continue
        if BEGIN_END.fullmatch(text) or re.fullmatch(r"[\w\s,]*:\s*(begin)?\s*(:\s*\w+)?", text):
            continue
        if "\t" in raw:
            continue

        # Skip reset values of registers
        reset = re.match(r"^[\w.\[\]]+\s*<=\s*(.+?)\s*;$", text)
        if reset and is_constant(reset.group(1)):
            continue

        # Track the assigned name across continuation lines
        match = re.match(r"^(?:assign\s+)?(?:[\w, ']+:\s*)?([\w.]+(?:\[[^\]]*\])*(?:\.[\w]+)*)\s*(<=|=)(?!=)", text)
        statement_lhs = match.group(1) if match else lhs
        if match:
            lhs = match.group(1) if not text.endswith(";") else ""
        elif text.endswith(";"):
            lhs = ""
        yield number, raw.rstrip("\n"), statement_lhs, function_name[0]


def classify(text, lhs):
    code = strip_comment(text)
    if re.search(r"^\s*(end\s+)?(else\s+)?if\s*\(|^\s*(unique\s+|priority\s+)?case\w*\s*\(|\?", code):
        return "control"
    name = re.sub(r"\[.*?\]", "", lhs).split(".")[-1]
    if name and DATA_NAMES.search(name) and not re.search(r"(valid|_en$|_we$|hit|sel)", name):
        return "datapath"
    if name and CONTROL_NAMES.search(name):
        return "control"
    if re.search(r"&&|\|\||[!=]=|!\w|\$onehot|inside", code) and not re.search(r"[+\-*]\s*\w", code):
        return "control"
    return "datapath"


# Operators, in their fixed order

def op_cond_negate(code, kind):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return code[:start] + "!(" + code[start:index] + ")" + code[index:]
    return None


def op_and_or_swap(code, kind):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def op_eq_swap(code, kind):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + new + code[match.end():]


def op_compare_flip(code, kind):
    if "<=" in code and re.match(r"^\s*[\w.\[\]]+\s*<=", code):
        return None
    match = re.search(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code)
    if not match or re.search(r"<<|>>", code[max(0, match.start() - 1):match.end() + 1]):
        return None
    flip = {"<": ">=", ">=": "<", ">": "<=", "<=": ">"}[match.group(1)]
    return code[:match.start()] + flip + code[match.end():]


def op_const_off_by_one(code, kind):
    for match in re.finditer(r"(?<![\w'.$])(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'.$\[:-])(\d+)(?![\w'.:\]])", code):
        if match.group(4):
            value = int(match.group(4))
            if value == 0:
                continue
            return code[:match.start()] + str(value + 1) + code[match.end():]
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        new = (value + 1) % (1 << width)
        text = format(new, "0%db" % width) if base == "b" else (str(new) if base == "d" else format(new, "x"))
        return code[:match.start()] + "%d'%s%s" % (width, base, text) + code[match.end():]
    return None


def op_bit_select_swap(code, kind):
    match = re.search(r"(?<=\w)\[(\d+)\]", code)
    if not match:
        return None
    value = int(match.group(1)) ^ 1
    return code[:match.start()] + "[%d]" % value + code[match.end():]


def operand_end(code, start):
    index = start
    while index < len(code) and code[index] == " ":
        index += 1
    if index < len(code) and code[index] in "!~":
        index += 1
    if index < len(code) and code[index] == "(":
        depth = 0
        for pos in range(index, len(code)):
            depth += {"(": 1, ")": -1}.get(code[pos], 0)
            if depth == 0:
                return pos + 1
        return None
    match = re.match(r"[\w.$']+(\[[^\]]*\])*(\.[\w]+(\[[^\]]*\])*)*", code[index:])
    if not match or not match.group(0):
        return None
    return index + match.end()


def op_or_term_drop(code, kind):
    for match in re.finditer(r"\s*(\|\||(?<![|(])\|(?![|=]))", code):
        before = code[:match.start()].rstrip()
        if not before or before[-1] not in ")]'_" and not before[-1].isalnum():
            continue
        end = operand_end(code, match.end())
        if end is None:
            continue
        new = code[:match.start()] + code[end:]
        if paren_depth(new) == paren_depth(code) and new != code:
            return new
    return None


ASSIGN = re.compile(r"^(\s*(?:assign\s+)?(?:[\w, ']+:\s*)?[\w.]+(?:\[[^\]]*\])*(?:\.[\w]+(?:\[[^\]]*\])*)*\s*(?:<=|=)(?!=)\s*)(.+?)(;\s*)$")
ENUM_VALUE = re.compile(r"^[A-Z][A-Z0-9_]+$")


def enum_names():
    """Names of signals and fields whose type is an enumeration."""
    names = set()
    for rel in rtl_files():
        text = (ROOT / rel).read_text()
        names.update(re.findall(r"\b\w+_e\s+(?:\[[^\]]*\]\s*)*(\w+)", text))
    return names


ENUMS = None


def is_enum(lhs):
    global ENUMS
    if ENUMS is None:
        ENUMS = enum_names()
    name = re.sub(r"\[[^\]]*\]", "", lhs).split(".")[-1].strip()
    return name in ENUMS


def is_constant(text):
    return bool(re.fullmatch(r"'[01]|\d*'[bdh][0-9a-fA-F_]+|\d+|'\{.*\}", text))


def stuck(code, value):
    match = ASSIGN.match(code)
    if not match or "(" in match.group(1) and "for" in match.group(1):
        return None
    rhs = match.group(2).strip()
    if rhs in ("'0", "'1", "1'b0", "1'b1", "0", "1") or ENUM_VALUE.match(rhs) or "{" in rhs[:1]:
        return None
    if is_enum(re.sub(r"^\s*(assign\s+)?([\w, ']+:\s*)?", "", match.group(1)).split("=")[0].rstrip("<").strip()):
        return None
    return match.group(1) + value + match.group(3)


def op_stuck_at_0(code, kind):
    return stuck(code, "'0")


def op_stuck_at_1(code, kind):
    return stuck(code, "'1")


def op_enable_invert(code, kind):
    match = ASSIGN.match(code)
    if not match or kind != "control":
        return None
    rhs = match.group(2).strip()
    if ENUM_VALUE.match(rhs) or is_constant(rhs):
        return None
    if is_enum(re.sub(r"^\s*(assign\s+)?([\w, ']+:\s*)?", "", match.group(1)).split("=")[0].rstrip("<").strip()):
        return None
    return match.group(1) + "~(" + rhs + ")" + match.group(3)


def op_add_sub_swap(code, kind):
    match = re.search(r"(?<=[\w)\]])\s*([+-])\s*(?=[\w(])", code)
    if not match or re.search(r"\[[^\]]*$", code[:match.start()]) or "++" in code:
        return None
    new = "-" if match.group(1) == "+" else "+"
    return code[:match.start(1)] + new + code[match.end(1):]


def op_bitwise_swap(code, kind):
    match = re.search(r"(?<=[\w)\]])\s+([&^|])\s+(?=[\w(~!])", code)
    if not match:
        return None
    new = {"&": "|", "|": "&", "^": "|"}[match.group(1)]
    return code[:match.start(1)] + new + code[match.end(1):]


OPERATORS = [
    ("cond-negate", op_cond_negate),
    ("and-or-swap", op_and_or_swap),
    ("eq-swap", op_eq_swap),
    ("compare-flip", op_compare_flip),
    ("const-off-by-one", op_const_off_by_one),
    ("bit-select-swap", op_bit_select_swap),
    ("or-term-drop", op_or_term_drop),
    ("stuck-at-0", op_stuck_at_0),
    ("stuck-at-1", op_stuck_at_1),
    ("enable-invert", op_enable_invert),
    ("add-sub-swap", op_add_sub_swap),
    ("bitwise-swap", op_bitwise_swap),
]


def mutate(text, kind, seed, key):
    """Pick one applicable operator for a line, deterministically from the seed."""
    indent = text[:len(text) - len(text.lstrip())]
    code = strip_comment(text).strip()
    applicable = []
    for name, function in OPERATORS:
        new = function(code, kind)
        if new and new != code:
            applicable.append((name, new))
    if not applicable:
        return None
    digest = hashlib.sha256(("%d:%s" % (seed, key)).encode()).digest()
    name, new = applicable[int.from_bytes(digest[:4], "big") % len(applicable)]
    return name, code, new


def random_source(seed, path):
    with open(path, "wb") as handle:
        for counter in range(4096):
            handle.write(hashlib.sha256(("%d:%d" % (seed, counter)).encode()).digest())


def shuffle(items, seed, label):
    """Shuffle lines of text with coreutils shuf and a fixed random source."""
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random")
        random_source(seed + sum(label.encode()), source)
        result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def locate(lines, row):
    """Line number of the row's old text at its line, or at the nearest line that holds it. Spaces
    inside the line do not count, because the formatter realigns them."""
    wanted = int(row["line"])
    wanted_text = " ".join(row["old"].split())
    matches = [index for index, text in enumerate(lines, 1)
               if " ".join(strip_comment(text).split()) == wanted_text]
    return min(matches, key=lambda index: abs(index - wanted)) if matches else None


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--control", type=int, default=PER_KIND, help="control lines to draw")
    parser.add_argument("--datapath", type=int, default=PER_KIND, help="datapath lines to draw")
    parser.add_argument("--add", action="store_true",
                        help="add rows to an existing table (use a new seed)")
    parser.add_argument("--list", action="store_true", help="print the candidate pool only")
    parser.add_argument("--unit", action="append",
                        help="draw only from these units, for units that join the table later")
    parser.add_argument("--file", action="append",
                        help="draw only from these RTL files, for files that a change rewrote")
    args = parser.parse_args()

    existing = read_table()
    if existing and not args.add and not args.list:
        sys.exit("draw: %s already holds %d rows, pass --add with a new seed to extend it"
                 % (TABLE.relative_to(ROOT), len(existing)))

    # List candidate lines and their operators
    owners = unit_map()
    pool = {"control": [], "datapath": []}
    for rel in rtl_files():
        unit = owners.get(rel, "top")
        if args.unit and unit not in args.unit:
            continue
        if args.file and rel not in args.file:
            continue
        for number, text, lhs, function in candidate_lines(rel):
            kind = classify(text, lhs)
            picked = mutate(text, kind, args.seed, "%s:%d" % (rel, number))
            if not picked:
                continue
            operator, old, new = picked
            test = "unit:%s" % unit if unit != "top" else top_test(rel, text + " " + function)
            pool[kind].append("\t".join([rel, str(number), unit, kind, operator, old, new, test]))
    print("draw: %d control and %d datapath candidate lines" % (len(pool["control"]), len(pool["datapath"])))
    if args.list:
        for kind in pool:
            for entry in pool[kind]:
                print(entry)
        return

    # Draw each kind with shuf, taking the units in turn
    # Lines that a row already holds, where they are now
    taken = set()
    for row in existing:
        path = ROOT / row["file"]
        number = locate(path.read_text().splitlines(), row) if path.exists() else None
        taken.add((row["file"], str(number or row["line"])))
    next_id = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    units = shuffle(sorted({entry.split("\t")[2] for kind in pool for entry in pool[kind]}), args.seed, "units")
    rows = list(existing)
    turn = 0
    for kind in ("control", "datapath"):
        queues = {unit: [] for unit in units}
        for entry in shuffle(pool[kind], args.seed, kind):
            queues[entry.split("\t")[2]].append(entry)
        drawn = 0
        while drawn < getattr(args, kind) and any(queues.values()):
            queue = queues[units[turn % len(units)]]
            turn += 1
            while queue:
                rel, number, unit, _, operator, old, new, test = queue.pop(0).split("\t")
                if (rel, number) in taken:
                    continue
                taken.add((rel, number))
                drawn += 1
                rows.append(dict(id="m%02d" % next_id, file=rel, line=number, unit=unit, kind=kind,
                                 operator=operator, old=old, new=new, test=test, waiver=""))
                print("draw: m%02d %s %s:%s %s" % (next_id, kind, rel, number, operator))
                next_id += 1
                break
    write_table(rows)
    print("draw: wrote %d rows to %s" % (len(rows), TABLE.relative_to(ROOT)))


if __name__ == "__main__":
    main()
