#!/usr/bin/env python3
"""Stuck-at coverage of the checker and commit gate under the self-test patterns."""

import argparse
import gzip
import math
import multiprocessing
import random
import re
import sys
import time
from pathlib import Path

import numpy as np

try:
    import numba
except ImportError:
    sys.exit("coverage: numba missing, install it beside kyupy")

from kyupy import sim as ops_kinds
from kyupy import verilog
from kyupy.logic_sim import LogicSim
from kyupy.techlib import TechLib

LIBERTY = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]

XLEN = 32
WORD = 64

# Outputs that the self-test compares directly: the capture register and the data check
DIRECT = {"gpr_wr_o", "acc_wr_o", "commit_st_o", "csr_we_o", "withhold_cause_o", "withhold_o",
          "commit_valid_o", "trap_o", "fatal_o", "irq_take_o", "mismatch_o", "ck_fail_o",
          "compared_o", "wb_o", "wb_st_data_o", "wb_st_strb_o", "wb_fwd_o", "wb_acc_fwd_o",
          "arch_pc_o"}

# The pending replay only holds a test back, so the self-test does not read it
UNOBSERVED = {"replay_pending_o"}

# Bits of the compared write ports that go into the signature instead: the armed enables, by
# port (element width, bit inside the element)
SIGNED_BITS = {"gpr_wr_o": (47, 45), "acc_wr_o": (76, 74)}

# Signature words: (word, lowest bit, port, width, lowest port bit)
SIGNATURE = [
    (0, 0, "trap_cause_o", 32, 0),
    (1, 0, "trap_epc_o", 32, 0),
    (2, 0, "trap_tval_o", 32, 0),
    (3, 0, "csr_wdata_o", 32, 0),
    (4, 0, "btb_upd_pc_o", 32, 0),
    (5, 0, "btb_upd_target_o", 32, 0),
    (6, 0, "next_pc_o", 32, 0),
    (7, 0, "loop_setup_count_o", 32, 0),
    (8, 0, "loop_counted_o", 2, 0),
    (8, 4, "instret_inc_o", 4, 0),
    (8, 8, "loop_setup_field_o", 12, 0),
    (8, 20, "csr_waddr_o", 12, 0),
    (9, 16, "mask_o", 16, 0),
    (10, 0, "mask_o", 32, 16),
    (11, 0, "commit_pc_o", 32, 0),
    (12, 0, "commit_slot_valid_o", 8, 0),
    (12, 8, "commit_slot_load_o", 8, 0),
]
FLAGS = ["btb_upd_taken_o", "btb_upd_valid_o", "mret_o", "serialize_o", "fence_i_o",
         "bundle_done_o", "withhold_fast_o", "dbg_ebreak_o", "dbg_take_o", "loop_setup_o",
         "ck_copy_err_o", "gate_copy_err_o", "commit_valid_o"]
SIGNATURE += [(9, bit, name, 1, 0) for bit, name in enumerate(FLAGS)]
SIGNATURE += [(12, 16 + port, "gpr_wr_o", 1, 47 * port + 45) for port in range(8)]
SIGNATURE += [(12, 24 + port, "acc_wr_o", 1, 76 * port + 74) for port in range(4)]
SIGNATURE_WORDS = 13

# PC words, taken relative to the bundle PC, always or when a flag is set, and left out of a
# test that flips a PC bit
RELATIVE = {1: None, 4: None, 6: None, 5: "btb_upd_taken_o", 11: "commit_valid_o"}

# Gate registers: a resume PC or start flag that differs fails the resume PC check, and copies
# that disagree raise the gate's copy error in the next test group
VOTED = ("u_gate.pc_q", "u_gate.started_q")
COPIES = "u_gate.replay_q"

# Fields of the test lines of the pattern file
GATE_FIELDS = ["kind", "pos", "base", "pc_flip", "arch_pc", "compared_i", "mismatch_i",
               "ck_fail_i", "irq_valid_i", "irq_source_i", "irq_enable_i", "irq_hold_i",
               "priv_i", "mtvec_i", "mepc_i", "loop_i"]

# Capture register fields, least significant first
CAPTURE = [("gpr_we", 8), ("acc_we", 4), ("store", 2), ("csr_we", 1), ("cause", 3),
           ("withhold", 1), ("commit", 1), ("trap", 1), ("fatal", 1), ("irq_take", 1),
           ("data_ok", 1), ("mismatch", 4), ("ck_fail", 1), ("zero", 3)]


def log(message):
    print("coverage: " + message, flush=True)


# Cell library

def read_liberty(path):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as handle:
        return handle.read()


def liberty_cells(text, wanted):
    """Pin directions and functions of the wanted cells."""
    cells = {}
    for match in re.finditer(r"\bcell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text):
        name = match.group(1)
        if name not in wanted:
            continue
        depth, pos = 1, match.end()
        while depth:
            char = text[pos]
            depth += char == "{"
            depth -= char == "}"
            pos += 1
        body = text[match.end():pos]
        pins = []
        for pin in re.finditer(r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", body):
            depth, end = 1, pin.end()
            while depth:
                depth += body[end] == "{"
                depth -= body[end] == "}"
                end += 1
            pin_body = body[pin.end():end]
            direction = re.search(r"direction\s*:\s*\"?(\w+)", pin_body).group(1)
            function = re.search(r"\bfunction\s*:\s*\"([^\"]*)\"", pin_body)
            pins.append((pin.group(1), direction, function.group(1) if function else None))
        ff = re.search(r"\bff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)\s*\{([^}]*)\}", body)
        cells[name] = (pins, ff)
    return cells


class Expression:
    """Liberty boolean expression to two-input primitives."""

    def __init__(self, text, emit):
        self.tokens = re.findall(r"[A-Za-z_]\w*|[!()*&+|^']|[01]", text)
        self.pos = 0
        self.emit = emit

    def peek(self):
        return self.tokens[self.pos] if self.pos < len(self.tokens) else None

    def take(self):
        token = self.peek()
        self.pos += 1
        return token

    def parse(self):
        node = self.parse_or()
        assert self.peek() is None, "trailing tokens in " + " ".join(self.tokens)
        return node

    def parse_or(self):
        node = self.parse_xor()
        while self.peek() in ("+", "|"):
            self.take()
            node = self.emit("OR2", node, self.parse_xor())
        return node

    def parse_xor(self):
        node = self.parse_and()
        while self.peek() == "^":
            self.take()
            node = self.emit("XOR2", node, self.parse_and())
        return node

    def parse_and(self):
        node = self.parse_not()
        while self.peek() in ("*", "&") or (self.peek() not in (None, "+", "|", "^", ")")):
            if self.peek() in ("*", "&"):
                self.take()
            node = self.emit("AND2", node, self.parse_not())
        return node

    def parse_not(self):
        if self.peek() == "!":
            self.take()
            return self.emit("INV1", self.parse_not())
        node = self.parse_atom()
        while self.peek() == "'":
            self.take()
            node = self.emit("INV1", node)
        return node

    def parse_atom(self):
        token = self.take()
        if token == "(":
            node = self.parse_or()
            assert self.take() == ")"
            return node
        if token in ("0", "1"):
            return self.emit("__const%s__" % token)
        return token


def techlib(netlist_text, platform):
    """A kyupy library of the ASAP7 cells that the netlist uses, from their Liberty functions."""
    used = set(re.findall(r"^\s*(\w+_ASAP7_\w+)\s", netlist_text, re.M))
    cells = {}
    for name in LIBERTY:
        cells.update(liberty_cells(read_liberty(Path(platform) / "lib" / "NLDM" / name), used))
    missing = used - set(cells)
    if missing:
        sys.exit("coverage: no Liberty cell for " + ", ".join(sorted(missing)))
    entries = []
    for name, (pins, ff) in sorted(cells.items()):
        inputs = [pin for pin, direction, _ in pins if direction == "input"]
        outputs = [pin for pin, direction, _ in pins if direction == "output"]
        statements = []
        counter = [0]

        def emit(kind, *args):
            counter[0] += 1
            net = "n%d" % counter[0]
            statements.append("%s=%s(%s)" % (net, kind, ",".join(args)))
            return net

        if ff:
            state = ff.group(1)
            next_state = re.search(r"next_state\s*:\s*\"([^\"]*)\"", ff.group(3)).group(1)
            data = Expression(next_state, emit).parse()
            # Fold the asynchronous clear and preset into the next state, so that a reset
            # frame loads the reset values and a stuck reset pin acts at the next edge
            clear = re.search(r"\bclear\s*:\s*\"([^\"]*)\"", ff.group(3))
            preset = re.search(r"\bpreset\s*:\s*\"([^\"]*)\"", ff.group(3))
            if clear:
                data = emit("AND2", data, emit("INV1", Expression(clear.group(1), emit).parse()))
            if preset:
                data = emit("OR2", data, Expression(preset.group(1), emit).parse())
            clock = re.search(r"clocked_on\s*:\s*\"([^\"]*)\"", ff.group(3)).group(1)
            statements.append("%s=DFF(%s,%s)" % (state, data, clock))
        for pin, direction, function in pins:
            if direction != "output":
                continue
            assert function, "output %s of %s has no function" % (pin, name)
            source = Expression(function, emit).parse()
            statements.append("%s=BUF1(%s)" % (pin, source))
        entries.append("%s input(%s) output(%s) %s ;" % (name, ",".join(inputs), ",".join(outputs),
                                                       " ".join(statements)))
    return TechLib("\n".join(entries) + "\n")


def load(text, platform):
    library = techlib(text, platform)
    circuit = verilog.parse(text, tlib=library)
    circuit.resolve_tlib_cells(library)

    # The simulator schedules a fork's input only after every output of the fork, so a hole in a
    # fork's output list or a branch into logic that reaches no output leaves it unscheduled.
    # Close the holes and cut such logic. It is the decomposition of unused cell outputs (the
    # carry of a full adder whose carry is not read), so its faults are reported apart.
    for fork in circuit.forks.values():
        lines = [line for line in fork.outs if line is not None]
        fork.outs.clear()
        for pin, line in enumerate(lines):
            line.driver_pin = pin
            fork.outs.append(line)
    all_lines = len(circuit.lines)
    keep = set(circuit.io_nodes) | set(node for node in circuit.nodes if "dff" in node.kind.lower())
    for node in list(circuit.nodes):
        if node.circuit is not None and node not in keep and all(line is None for line in node.outs):
            circuit.remove_dangling_nodes(node, keep=keep)
    return circuit, all_lines - len(circuit.lines)


# Patterns

def read_patterns(path):
    """Checker inputs, gate inputs and the RTL's capture and folded word of every test group."""
    tests = []
    current = None
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "ck" and len(words) == 2:
            current = {"ck_i": int(words[1], 16)}
        elif words[0] == "gate" and len(words) == 1 + len(GATE_FIELDS) and current is not None:
            for name, word in zip(GATE_FIELDS, words[1:]):
                current[name] = int(word, 10 if name in ("kind", "pos", "pc_flip") else 16)
        elif words[0] == "check" and len(words) == 3 and current is not None and "kind" in current:
            current["capture"] = int(words[1], 16)
            current["fold"] = int(words[2], 16)
            tests.append(current)
            current = None
        else:
            sys.exit("coverage: cannot parse line %d of %s: %r" % (number, path, line))
    return tests


def int_bits(value, width):
    """Bits of a value, least significant first."""
    raw = np.frombuffer(value.to_bytes((width + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:width]


def pack_rows(matrix):
    """Rows of one bit per test to rows of 64-bit words."""
    packed = np.packbits(matrix.astype(np.uint8), axis=-1, bitorder="little")
    return np.ascontiguousarray(packed).view(np.uint64)


def unpack_rows(words, count):
    raw = np.ascontiguousarray(words).view(np.uint8)
    return np.unpackbits(raw, axis=-1, bitorder="little")[..., :count]


# Good machine

class Model:
    """The netlist over four frames (reset, fetch start, test group in CK, test group in WB),
    with every test in parallel. Faults act in the last two frames, so the test starts from the
    fault-free state at its placement."""

    def __init__(self, circuit, text, tests):
        self.circuit = circuit
        self.text = text
        self.tests = tests
        self.count = len(tests)
        self.width = math.ceil(self.count / WORD)
        self.sims = self.width * WORD
        self.io_count = len(circuit.io_nodes)
        self.ports = {}
        for index, node in enumerate(circuit.io_nodes):
            match = re.match(r"(\w+)(?:\[(\d+)\])?$", node.name)
            self.ports.setdefault(match.group(1), {})[int(match.group(2) or 0)] = index
        self.inputs = re.findall(r"^\s*input\s+(?:\[\d+:\d+\]\s*)?(\w+)\s*;", text, re.M)
        self.outputs = re.findall(r"^\s*output\s+(?:\[\d+:\d+\]\s*)?(\w+)\s*;", text, re.M)
        self.sim = LogicSim(circuit, sims=self.sims, m=2)

        # Pad with copies of the first test, which find nothing new
        padded = tests + [tests[0]] * (self.sims - self.count)

        def frame(values):
            vector = np.zeros((self.io_count, self.sims), dtype=np.uint8)
            for name in self.inputs:
                width = len(self.ports[name])
                columns = np.stack([int_bits(values(name, test), width) for test in padded], axis=1)
                for bit, loc in self.ports[name].items():
                    vector[loc] = columns[bit]
            return np.packbits(vector, axis=-1, bitorder="little")

        def common(name, test):
            return {"boot_addr_i": test["arch_pc"], "fetch_enable_i": 1, "rst_ni": 1}.get(name, 0)

        self.frames = [
            frame(lambda name, test: test["arch_pc"] if name == "boot_addr_i" else 0),
            frame(common),
            frame(lambda name, test: test["ck_i"] if name == "ck_i" else common(name, test)),
            frame(lambda name, test: 1 if name == "test_i"
                  else test.get(name, common(name, test)) if name in GATE_FIELDS
                  else common(name, test)),
        ]

        # Run the fault-free machine and keep the values of the two test frames
        sim = self.sim
        sim.s[0] = 0
        self.good = []
        for index, vector in enumerate(self.frames):
            sim.s[0, :self.io_count, 0] = vector
            sim.s_to_c()
            sim.c_prop()
            sim.c_to_s()
            if index >= 2:
                self.good.append(sim.c[:, 0, :].copy().view(np.uint64))
            sim.s_ppo_to_ppi()
        self.good = np.stack(self.good)

    def po_row(self, index):
        return self.sim.c_locs[self.sim.ppo_offset + index]

    def port_rows(self, name):
        """Value rows of an output port, least significant bit first."""
        bits = self.ports[name]
        return [self.po_row(bits[bit]) for bit in range(len(bits))]

    def port_values(self, name):
        """Fault-free values of an output port in the WB frame, one integer per test."""
        rows = self.port_rows(name)
        bits = unpack_rows(self.good[1][rows], self.count).astype(object)
        values = [0] * self.count
        for bit in range(len(rows)):
            for test in np.flatnonzero(bits[bit]):
                values[test] |= 1 << bit
        return values


def relative_word(values, selects, base, pc_flip):
    """Bit-sliced signature word, taken relative to the bundle PC where selected."""
    borrow = np.zeros_like(pc_flip)
    result = []
    for bit in range(XLEN):
        value = values[bit]
        difference = value ^ base[bit] ^ borrow
        borrow = (~value & base[bit]) | (~(value ^ base[bit]) & borrow)
        result.append((selects & difference) | (~selects & value))
    return [word & ~pc_flip for word in result]


def observation(model):
    """Rows that the self-test reads, its signature words, and the gate registers it checks."""
    circuit = model.circuit
    direct_rows, signature_rows = [], set()
    unread = []
    words = np.full((SIGNATURE_WORDS, XLEN), -1, dtype=np.int64)
    for word, low, name, width, offset in SIGNATURE:
        rows = model.port_rows(name)
        for bit in range(width):
            words[word, low + bit] = rows[offset + bit]
            signature_rows.add(rows[offset + bit])
    for name in model.outputs:
        rows = model.port_rows(name)
        if name in UNOBSERVED:
            unread += rows
            continue
        if name in DIRECT:
            element, signed = SIGNED_BITS.get(name, (len(rows), -1))
            direct_rows += [row for bit, row in enumerate(rows) if bit % element != signed]
        elif not any(name == entry[2] for entry in SIGNATURE):
            sys.exit("coverage: output %s is neither compared, signed nor listed as unread" % name)

    # Relative words and their selects
    relative = np.zeros(SIGNATURE_WORDS, dtype=np.int64)
    select = np.full(SIGNATURE_WORDS, -1, dtype=np.int64)
    for word, flag in RELATIVE.items():
        relative[word] = 1 if flag is None else 2
        if flag is not None:
            select[word] = model.port_rows(flag)[0]

    # Gate registers
    s_nodes = circuit.s_nodes
    voted, copies = [], []
    for index in range(model.io_count, len(s_nodes)):
        name = s_nodes[index].name
        if name.startswith(VOTED):
            voted.append(index)
        elif name.startswith(COPIES):
            copies.append(index)
    if len(voted) != 3 * (XLEN + 1) or len(copies) != 3:
        sys.exit("coverage: found %d resume PC and start flops and %d replay flops" %
                 (len(voted), len(copies)))
    return {
        "direct": np.array(sorted(set(direct_rows)), dtype=np.int64),
        "signature": np.array(sorted(signature_rows), dtype=np.int64),
        "unread": np.array(sorted(set(unread)), dtype=np.int64),
        "words": words,
        "relative": relative,
        "select": select,
        "voted": np.array(voted, dtype=np.int64),
        "copies": np.array(copies, dtype=np.int64),
    }


def good_fold(model, observe):
    """Folded word of every test from the fault-free netlist, for comparison with the RTL."""
    good = model.good[1]
    base = pack_rows(np.stack([int_bits(test["base"], XLEN) for test in model.tests
                               + [model.tests[0]] * (model.sims - model.count)], axis=1))
    pc_flip = pack_rows(np.array([[test["pc_flip"] for test in model.tests]
                                  + [model.tests[0]["pc_flip"]] * (model.sims - model.count)]))[0]
    zero = np.zeros(model.width, dtype=np.uint64)
    ones = ~zero
    folded = [zero.copy() for _ in range(XLEN)]
    for word in range(SIGNATURE_WORDS):
        values = [good[row] if row >= 0 else zero for row in observe["words"][word]]
        if observe["relative"][word]:
            selects = ones if observe["relative"][word] == 1 else good[observe["select"][word]]
            values = relative_word(values, selects, base, pc_flip)
        for bit in range(XLEN):
            folded[(bit + 5 * word) % XLEN] ^= values[bit]
    bits = unpack_rows(np.stack(folded), model.count)
    return base, pc_flip, [int(sum(int(bits[b, t]) << b for b in range(XLEN))) for t in
                           range(model.count)]


def check_good(model, observe):
    """Require the fault-free netlist to give the RTL's capture and folded word in every test."""
    port = {name: model.port_values(name) for name in
            ("withhold_o", "withhold_cause_o", "commit_valid_o", "trap_o", "fatal_o",
             "irq_take_o", "mismatch_o", "ck_fail_o", "commit_st_o", "csr_we_o", "gpr_wr_o",
             "acc_wr_o")}
    base, pc_flip, folds = good_fold(model, observe)
    wrong = 0
    for index, test in enumerate(model.tests):
        fields, low = {}, 0
        for name, width in CAPTURE:
            fields[name] = (test["capture"] >> low) & ((1 << width) - 1)
            low += width
        gpr_we = sum(((port["gpr_wr_o"][index] >> (47 * w + 46)) & 1) << w for w in range(8))
        acc_we = sum(((port["acc_wr_o"][index] >> (76 * k + 75)) & 1) << k for k in range(4))
        seen = {"gpr_we": gpr_we, "acc_we": acc_we, "store": port["commit_st_o"][index],
                "csr_we": port["csr_we_o"][index], "cause": port["withhold_cause_o"][index],
                "withhold": port["withhold_o"][index], "commit": port["commit_valid_o"][index],
                "trap": port["trap_o"][index], "fatal": port["fatal_o"][index],
                "irq_take": port["irq_take_o"][index], "data_ok": 1,
                "mismatch": port["mismatch_o"][index], "ck_fail": port["ck_fail_o"][index],
                "zero": 0}
        differs = [name for name in seen if seen[name] != fields[name]]
        if folds[index] != test["fold"]:
            differs.append("fold %08x against %08x" % (folds[index], test["fold"]))
        if differs:
            wrong += 1
            if wrong <= 5:
                log("test %d (class %d, position %d) differs from the RTL: %s" %
                    (index, test["kind"], test["pos"], ", ".join(differs)))
    if wrong:
        sys.exit("coverage: the fault-free netlist differs from the RTL in %d of %d tests" %
                 (wrong, model.count))
    return base, pc_flip


# Fault simulation

BUF1, INV1 = int(ops_kinds.BUF1), int(ops_kinds.INV1)
AND2, AND3, AND4 = int(ops_kinds.AND2), int(ops_kinds.AND3), int(ops_kinds.AND4)
NAND2, NAND3, NAND4 = int(ops_kinds.NAND2), int(ops_kinds.NAND3), int(ops_kinds.NAND4)
OR2, OR3, OR4 = int(ops_kinds.OR2), int(ops_kinds.OR3), int(ops_kinds.OR4)
NOR2, NOR3, NOR4 = int(ops_kinds.NOR2), int(ops_kinds.NOR3), int(ops_kinds.NOR4)
XOR2, XOR3, XOR4 = int(ops_kinds.XOR2), int(ops_kinds.XOR3), int(ops_kinds.XOR4)
XNOR2, XNOR3, XNOR4 = int(ops_kinds.XNOR2), int(ops_kinds.XNOR3), int(ops_kinds.XNOR4)
AO21, AO22, OA21, OA22 = (int(ops_kinds.AO21), int(ops_kinds.AO22), int(ops_kinds.OA21),
                          int(ops_kinds.OA22))
AOI21, AOI22, OAI21, OAI22 = (int(ops_kinds.AOI21), int(ops_kinds.AOI22), int(ops_kinds.OAI21),
                              int(ops_kinds.OAI22))
AO211, OA211, AOI211, OAI211 = (int(ops_kinds.AO211), int(ops_kinds.OA211),
                                int(ops_kinds.AOI211), int(ops_kinds.OAI211))
MUX21 = int(ops_kinds.MUX21)


@numba.njit(cache=True)
def evaluate(kind, out, a, b, c, d):
    for w in range(out.shape[0]):
        x, y, z, v = a[w], b[w], c[w], d[w]
        if kind == BUF1:
            r = x
        elif kind == INV1:
            r = ~x
        elif kind == AND2:
            r = x & y
        elif kind == AND3:
            r = x & y & z
        elif kind == AND4:
            r = x & y & z & v
        elif kind == NAND2:
            r = ~(x & y)
        elif kind == NAND3:
            r = ~(x & y & z)
        elif kind == NAND4:
            r = ~(x & y & z & v)
        elif kind == OR2:
            r = x | y
        elif kind == OR3:
            r = x | y | z
        elif kind == OR4:
            r = x | y | z | v
        elif kind == NOR2:
            r = ~(x | y)
        elif kind == NOR3:
            r = ~(x | y | z)
        elif kind == NOR4:
            r = ~(x | y | z | v)
        elif kind == XOR2:
            r = x ^ y
        elif kind == XOR3:
            r = x ^ y ^ z
        elif kind == XOR4:
            r = x ^ y ^ z ^ v
        elif kind == XNOR2:
            r = ~(x ^ y)
        elif kind == XNOR3:
            r = ~(x ^ y ^ z)
        elif kind == XNOR4:
            r = ~(x ^ y ^ z ^ v)
        elif kind == AO21:
            r = (x & y) | z
        elif kind == AOI21:
            r = ~((x & y) | z)
        elif kind == OA21:
            r = (x | y) & z
        elif kind == OAI21:
            r = ~((x | y) & z)
        elif kind == AO22:
            r = (x & y) | (z & v)
        elif kind == AOI22:
            r = ~((x & y) | (z & v))
        elif kind == OA22:
            r = (x | y) & (z | v)
        elif kind == OAI22:
            r = ~((x | y) & (z | v))
        elif kind == AO211:
            r = (x & y) | z | v
        elif kind == AOI211:
            r = ~((x & y) | z | v)
        elif kind == OA211:
            r = (x | y) & z & v
        elif kind == OAI211:
            r = ~((x | y) & z & v)
        else:
            r = (x & ~z) | (y & z)
        out[w] = r


@numba.njit(cache=True)
def simulate_faults(faults, kinds, outs, ins, c_locs, driver, reader_start, reader_ops, level,
                    flop_of, ppi_offset, output_kind, good, work, stamp, op_stamp, head, following,
                    touched, dirty, carried, voted_flop, copy_rows, words, relative, select, base,
                    pc_flip, detected):
    """Detection of each fault over the CK and WB frames. Operations are evaluated level by level
    from the fault site and the registers it changed, and only while their values differ from
    the fault-free run."""
    width = good.shape[2]
    epoch = max(stamp.max(), op_stamp.max())
    for index in range(faults.shape[0]):
        line = faults[index, 0]
        value = faults[index, 1]
        found = False
        need_signature = False
        dirty_count = 0
        for frame in range(2):
            epoch += 1
            values = good[frame]
            lowest = level.shape[0]
            highest = -1

            # Schedule the fault site and the readers of the registers it changed
            op = driver[line]
            op_stamp[op] = epoch
            following[op] = head[level[op]]
            head[level[op]] = op
            lowest = min(lowest, level[op])
            highest = max(highest, level[op])
            for entry in range(dirty_count):
                flop = dirty[entry]
                row = c_locs[ppi_offset + flop]
                work[row, :] = carried[entry]
                stamp[row] = epoch
                for position in range(reader_start[ppi_offset + flop],
                                      reader_start[ppi_offset + flop + 1]):
                    op = reader_ops[position]
                    if op_stamp[op] != epoch:
                        op_stamp[op] = epoch
                        following[op] = head[level[op]]
                        head[level[op]] = op
                        lowest = min(lowest, level[op])
                        highest = max(highest, level[op])

            # Evaluate level by level, and go on only from values that differ
            reached = 0
            current = lowest
            while current <= highest:
                op = head[current]
                head[current] = -1
                while op >= 0:
                    for pin in range(4):
                        row = c_locs[ins[op, pin]]
                        if stamp[row] != epoch:
                            work[row, :] = values[row]
                            stamp[row] = epoch
                    target = outs[op]
                    out_row = c_locs[target]
                    evaluate(kinds[op], work[out_row], work[c_locs[ins[op, 0]]],
                             work[c_locs[ins[op, 1]]], work[c_locs[ins[op, 2]]],
                             work[c_locs[ins[op, 3]]])
                    stamp[out_row] = epoch
                    if target == line:
                        if value:
                            work[out_row, :] = ~np.uint64(0)
                        else:
                            work[out_row, :] = 0
                    differs = False
                    for w in range(width):
                        if work[out_row, w] != values[out_row, w]:
                            differs = True
                            break
                    if differs:
                        for position in range(reader_start[target], reader_start[target + 1]):
                            reader = reader_ops[position]
                            if op_stamp[reader] != epoch:
                                op_stamp[reader] = epoch
                                following[reader] = head[level[reader]]
                                head[level[reader]] = reader
                                highest = max(highest, level[reader])
                        if flop_of[target] >= 0 or output_kind[target] > 0:
                            touched[reached] = target
                            reached += 1
                    op = following[op]
                current += 1

            # Carry the changed registers, and look for a difference that the self-test reads
            dirty_count = 0
            for entry in range(reached):
                target = touched[entry]
                flop = flop_of[target]
                if flop >= 0:
                    if frame == 0:
                        carried[dirty_count, :] = work[c_locs[target]]
                        dirty[dirty_count] = flop
                        dirty_count += 1
                    elif voted_flop[flop]:
                        found = True
                if frame == 1 and output_kind[target] == 1:
                    found = True
                if frame == 1 and output_kind[target] == 2:
                    need_signature = True

        # Replay copies that disagree
        if not found:
            for w in range(width):
                first = work[copy_rows[0], w] if stamp[copy_rows[0]] == epoch \
                    else good[1, copy_rows[0], w]
                for other in range(1, copy_rows.shape[0]):
                    row = copy_rows[other]
                    seen = work[row, w] if stamp[row] == epoch else good[1, row, w]
                    if seen != first:
                        found = True

        # Fold the signature words of both machines, with the PC words taken relative
        if not found and need_signature:
            folded = np.zeros((32, width), dtype=np.uint64)
            faulty = np.zeros((32, width), dtype=np.uint64)
            clean = np.zeros((32, width), dtype=np.uint64)
            for word in range(words.shape[0]):
                for bit in range(32):
                    row = words[word, bit]
                    for w in range(width):
                        if row < 0:
                            faulty[bit, w] = 0
                            clean[bit, w] = 0
                        else:
                            clean[bit, w] = good[1, row, w]
                            faulty[bit, w] = work[row, w] if stamp[row] == epoch else good[1, row, w]
                if relative[word] > 0:
                    for w in range(width):
                        faulty_select = ~np.uint64(0)
                        clean_select = ~np.uint64(0)
                        if relative[word] == 2:
                            row = select[word]
                            clean_select = good[1, row, w]
                            faulty_select = work[row, w] if stamp[row] == epoch else good[1, row, w]
                        faulty_borrow = np.uint64(0)
                        clean_borrow = np.uint64(0)
                        for bit in range(32):
                            x = faulty[bit, w]
                            b = base[bit, w]
                            difference = x ^ b ^ faulty_borrow
                            faulty_borrow = (~x & b) | (~(x ^ b) & faulty_borrow)
                            faulty[bit, w] = ((faulty_select & difference) | (~faulty_select & x)) \
                                & ~pc_flip[w]
                            x = clean[bit, w]
                            difference = x ^ b ^ clean_borrow
                            clean_borrow = (~x & b) | (~(x ^ b) & clean_borrow)
                            clean[bit, w] = ((clean_select & difference) | (~clean_select & x)) \
                                & ~pc_flip[w]
                for bit in range(32):
                    target = (bit + 5 * word) % 32
                    for w in range(width):
                        folded[target, w] ^= faulty[bit, w] ^ clean[bit, w]
            for bit in range(32):
                for w in range(width):
                    if folded[bit, w] != 0:
                        found = True
        detected[index] = found


class Faults:
    """Fault list, equivalence classes and the arrays that the simulation reads."""

    def __init__(self, model, observe):
        sim, circuit = model.sim, model.circuit
        self.model = model
        ops = sim.ops
        lines = len(circuit.lines)
        size = sim.c_locs_len
        self.kinds = ops[:, 0].astype(np.int64)
        self.outs = ops[:, 1].astype(np.int64)
        self.ins = ops[:, 2:6].astype(np.int64)
        self.c_locs = sim.c_locs.astype(np.int64)
        self.ppi_offset = sim.ppi_offset

        self.driver = np.full(size, -1, dtype=np.int64)
        self.driver[self.outs] = np.arange(len(ops))
        readers = [[] for _ in range(size)]
        for op in range(len(ops)):
            for pin in range(4):
                source = self.ins[op, pin]
                if source != sim.zero_idx:
                    readers[source].append(op)
        self.reader_count = np.array([len(entry) for entry in readers], dtype=np.int64)
        self.reader_start = np.zeros(size + 1, dtype=np.int64)
        self.reader_start[1:] = np.cumsum(self.reader_count)
        self.reader_ops = np.array([op for entry in readers for op in entry], dtype=np.int64)

        # Levels of the operations, every reader on a higher level than its driver
        self.levels = len(sim.level_starts)
        self.level = np.zeros(len(ops), dtype=np.int64)
        for number, (first, last) in enumerate(zip(sim.level_starts, sim.level_stops)):
            self.level[first:last] = number
        for op in range(len(ops)):
            target = self.outs[op]
            readers_of = self.reader_ops[self.reader_start[target]:self.reader_start[target + 1]]
            if len(readers_of) and self.level[readers_of].min() <= self.level[op]:
                sys.exit("coverage: operation %d is read on its own level or below" % op)

        # Registers and outputs by the line that they read
        s_nodes = circuit.s_nodes
        self.flop_of = np.full(size, -1, dtype=np.int64)
        self.output_kind = np.zeros(size, dtype=np.int64)
        self.voted_flop = np.zeros(len(s_nodes), dtype=np.bool_)
        self.voted_flop[observe["voted"]] = True
        kind_of_row = {}
        for row in observe["unread"]:
            kind_of_row[row] = 3
        for row in observe["signature"]:
            kind_of_row[row] = 2
        for row in observe["direct"]:
            kind_of_row[row] = 1
        for index, node in enumerate(s_nodes):
            if not node.ins or node.ins[0] is None:
                continue
            source = node.ins[0].index
            if index >= model.io_count:
                self.flop_of[source] = index
            else:
                self.output_kind[source] = kind_of_row[self.c_locs[source]]
        self.copy_rows = np.array([self.c_locs[s_nodes[index].ins[0].index]
                                   for index in observe["copies"]], dtype=np.int64)
        self.lines = sorted(set(int(line) for line in self.outs if line < lines))

        # Merge equivalent faults of single-reader lines into the output of their operation
        parent = {}

        def find(fault):
            root = fault
            while parent.get(root, root) != root:
                root = parent[root]
            while parent.get(fault, fault) != root:
                parent[fault], fault = root, parent[fault]
            return root

        def join(first, second):
            first, second = find(first), find(second)
            if first != second:
                parent[max(first, second)] = min(first, second)

        controlling = {AND2: (0, 0), AND3: (0, 0), AND4: (0, 0), NAND2: (0, 1), NAND3: (0, 1),
                       NAND4: (0, 1), OR2: (1, 1), OR3: (1, 1), OR4: (1, 1), NOR2: (1, 0),
                       NOR3: (1, 0), NOR4: (1, 0)}
        in_list = set(self.lines)
        for op in range(len(ops)):
            kind, out = int(self.kinds[op]), int(self.outs[op])
            if out not in in_list:
                continue
            for pin in range(4):
                source = int(self.ins[op, pin])
                if source >= lines or source not in in_list or self.reader_count[source] != 1:
                    continue
                if kind == BUF1 and pin == 0:
                    join((source, 0), (out, 0))
                    join((source, 1), (out, 1))
                elif kind == INV1 and pin == 0:
                    join((source, 0), (out, 1))
                    join((source, 1), (out, 0))
                elif kind in controlling:
                    given, result = controlling[kind]
                    join((source, given), (out, result))
        self.classes = {}
        for line in self.lines:
            for value in (0, 1):
                self.classes.setdefault(find((line, value)), []).append((line, value))

        # Classes of a set or reset pin held at its inactive high value, which act only while
        # the reset is asserted or never
        pin_lines = set()
        for net in set(re.findall(r"\.(?:RESETN|SETN)\(([^)]+)\)", model.text)):
            for node in (circuit.forks.get(net), circuit.cells.get(net)):
                if node is None:
                    continue
                pin_lines.update(line.index for line in node.outs if line is not None)
                pin_lines.update(line.index for line in node.ins if line is not None)
        self.inactive_pin = set(representative for representative, members in self.classes.items()
                                if any(value == 1 and line in pin_lines for line, value in members))
        self.redundant = redundant_faults(circuit, set(self.lines))
        self.redundant_classes = set(representative
                                     for representative, members in self.classes.items()
                                     if any(member in self.redundant for member in members))


def node_value(kind, inputs, full=1):
    """Value of a node of the gate-level model, bit-parallel over masks of width full."""
    kind = kind.lower()
    if kind.startswith("__const1__"):
        return full
    if kind.startswith("__const0__"):
        return 0
    if kind.startswith(("buf", "__fork__")):
        return inputs[0]
    if kind.startswith("inv"):
        return full & ~inputs[0]
    result = inputs[0]
    for value in inputs[1:]:
        if kind.startswith("and"):
            result &= value
        elif kind.startswith("or"):
            result |= value
        elif kind.startswith("xor"):
            result ^= value
        else:
            raise ValueError("no value for a node of kind " + kind)
    return result


def redundant_faults(circuit, fault_lines):
    """Faults that provably change nothing: on a line tied to a constant at that constant, or in
    a cell that has one net on two of its pins, where every value of the cell's input nets gives
    the same outputs with and without the fault."""
    redundant = set()
    order = list(circuit.topological_order())

    # Lines tied to a constant through buffers, inverters and forks
    tied = {}
    for node in order:
        kind = node.kind.lower()
        if kind.startswith(("__const", "buf", "inv", "__fork__")) and all(
                line is not None and line.index in tied for line in node.ins):
            value = node_value(node.kind, [tied[line.index] for line in node.ins])
            for line in node.outs:
                if line is not None:
                    tied[line.index] = value
    redundant.update((line, value) for line, value in tied.items() if line in fault_lines)

    # Cells, by the name that every node of their decomposition starts with
    position = {node.index: index for index, node in enumerate(order)}
    ports = set(node.index for node in circuit.io_nodes)
    cells = {}
    for node in order:
        if node.kind == "__fork__" and "~" not in node.name:
            continue
        if node.index in ports or "dff" in node.kind.lower():
            continue
        cells.setdefault(node.name.split("~")[0], []).append(node)
    for nodes in cells.values():
        members = set(node.index for node in nodes)
        inputs = [line for node in nodes for line in node.ins
                  if line is not None and line.driver.index not in members]

        # One net on two pins: both pin lines branch from the same fork
        sources = [line.driver if line.driver.kind == "__fork__" else line for line in inputs]
        nets = list(dict.fromkeys(sources))
        if len(nets) == len(inputs) or len(nets) > 6:
            continue
        outputs = [line for node in nodes for line in node.outs
                   if line is not None and line.reader.index not in members]
        nodes = sorted(nodes, key=lambda node: position[node.index])
        lines = inputs + [line for node in nodes for line in node.outs if line is not None]

        # Every value of the input nets at once, one bit per assignment
        full = (1 << (1 << len(nets))) - 1
        net_values = []
        for index in range(len(nets)):
            mask = 0
            for number in range(1 << len(nets)):
                if (number >> index) & 1:
                    mask |= 1 << number
            net_values.append(mask)

        def evaluate(fault):
            values = {}
            for line, source in zip(inputs, sources):
                values[line.index] = net_values[nets.index(source)]
            if fault is not None and fault[0] in values:
                values[fault[0]] = full if fault[1] else 0
            for node in nodes:
                result = node_value(node.kind, [values[line.index] for line in node.ins
                                                if line is not None], full)
                for line in node.outs:
                    if line is not None:
                        stuck = fault is not None and fault[0] == line.index
                        values[line.index] = (full if fault[1] else 0) if stuck else result
            return [values[line.index] for line in outputs]

        clean = evaluate(None)
        for line in lines:
            if line.index not in fault_lines:
                continue
            for value in (0, 1):
                if evaluate((line.index, value)) == clean:
                    redundant.add((line.index, value))
    return redundant


WORKER = {}


def simulate_share(arguments):
    """Detected faults of one share of the representatives."""
    share, jobs, chunk = arguments
    data = WORKER
    faults = data["faults"][share::jobs]
    model = data["model"]
    ops = len(data["table"].kinds)
    table = data["table"]
    work = np.zeros((model.good.shape[1], model.width), dtype=np.uint64)
    stamp = np.zeros(model.good.shape[1], dtype=np.int64)
    op_stamp = np.zeros(ops, dtype=np.int64)
    head = np.full(table.levels, -1, dtype=np.int64)
    following = np.full(ops, -1, dtype=np.int64)
    touched = np.zeros(ops, dtype=np.int64)
    dirty = np.zeros(len(model.circuit.s_nodes), dtype=np.int64)
    carried = np.zeros((len(model.circuit.s_nodes), model.width), dtype=np.uint64)
    detected = np.zeros(len(faults), dtype=np.bool_)
    began = time.time()
    for start in range(0, len(faults), chunk):
        part = slice(start, start + chunk)
        result = np.zeros(len(faults[part]), dtype=np.bool_)
        simulate_faults(faults[part], table.kinds, table.outs, table.ins, table.c_locs,
                        table.driver, table.reader_start, table.reader_ops, table.level,
                        table.flop_of, table.ppi_offset, table.output_kind, model.good, work, stamp,
                        op_stamp, head, following, touched, dirty, carried,
                        table.voted_flop, table.copy_rows, data["observe"]["words"],
                        data["observe"]["relative"], data["observe"]["select"], data["base"],
                        data["pc_flip"], result)
        detected[part] = result
        if share == 0:
            done = min(start + chunk, len(faults))
            log("%d of %d faults in this share, %d detected, %.0f s" %
                (done, len(faults), int(detected[:done].sum()), time.time() - began))
    return share, detected


# Grouping of undetected faults

def base_name(name):
    """Signal or register name without its bit and copy indices."""
    name = re.sub(r"\\", "", name).split("~")[0]
    name = re.sub(r"\$.*$", "", name)
    name = re.sub(r"(\[[0-9]+\]|\.[0-9]+)+$", "", name)
    return re.sub(r"_reg$", "", name)


def reach_groups(model, table):
    """The outputs and registers that every line reaches first, as bit sets of names."""
    circuit = model.circuit
    names = []
    ids = {}

    def name_id(name):
        if name not in ids:
            ids[name] = len(names)
            names.append(name)
        return ids[name]

    size = len(model.sim.c_locs)
    reach = [0] * size
    s_nodes = circuit.s_nodes
    for index, node in enumerate(s_nodes):
        if not node.ins or node.ins[0] is None:
            continue
        label = base_name(node.name) if index < model.io_count else \
            "register " + base_name(node.name)
        reach[node.ins[0].index] |= 1 << name_id(label)
    for op in range(len(table.kinds) - 1, -1, -1):
        mask = reach[table.outs[op]]
        for pin in range(4):
            source = table.ins[op, pin]
            if source < len(circuit.lines):
                reach[source] |= mask
    return reach, names


def describe(mask, names):
    reached = sorted(names[bit] for bit in range(len(names)) if (mask >> bit) & 1)
    if not reached:
        return "reaches no output"
    if len(reached) > 6:
        return "shared logic reaching %d outputs and registers" % len(reached)
    return ", ".join(reached)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("patterns")
    parser.add_argument("--platform", required=True)
    parser.add_argument("--faults", type=int, default=0,
                        help="sampled fault classes, 0 for every class")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--chunk", type=int, default=2000, help="faults between progress lines")
    parser.add_argument("--target", type=float, default=95.0)
    parser.add_argument("--report", default=None)
    parser.add_argument("--undetected", default=None, help="file for every undetected fault")
    args = parser.parse_args()

    text = Path(args.netlist).read_text()
    log("reading %s" % args.netlist)
    circuit, dead_lines = load(text, args.platform)
    log("%d nodes, %d lines" % (len(circuit.nodes), len(circuit.lines)))
    tests = read_patterns(args.patterns)
    if not tests:
        sys.exit("coverage: no patterns in %s" % args.patterns)
    log("%d test groups, fault-free run" % len(tests))
    model = Model(circuit, text, tests)
    observe = observation(model)
    base, pc_flip = check_good(model, observe)
    withheld = sum(model.port_values("withhold_o"))
    committed = sum(model.port_values("commit_valid_o"))
    log("fault-free netlist matches the RTL in every test: %d withheld, %d committed" %
        (withheld, committed))

    table = Faults(model, observe)
    representatives = sorted(table.classes)
    total = sum(len(members) for members in table.classes.values())
    sample = representatives
    if args.faults and args.faults < len(representatives):
        sample = sorted(random.Random(args.seed).sample(representatives, args.faults))
    log("%d stuck-at faults on %d lines in %d equivalence classes, simulating %s. %d faults on "
        "%d lines of unused cell outputs are left out" %
        (total, len(table.lines), len(representatives),
         "all" if sample is representatives else "%d" % len(sample), 2 * dead_lines, dead_lines))

    WORKER.update({"faults": np.array(sample, dtype=np.int64), "model": model, "table": table,
                   "observe": observe, "base": base, "pc_flip": pc_flip})
    began = time.time()
    detected = np.zeros(len(sample), dtype=np.bool_)
    context = multiprocessing.get_context("fork")
    work = [(share, args.jobs, args.chunk) for share in range(args.jobs)]
    with context.Pool(args.jobs) as pool:
        for share, results in pool.imap_unordered(simulate_share, work):
            detected[share::args.jobs] = results
    log("simulated in %.0f s" % (time.time() - began))

    hits = int(detected.sum())
    share = 100.0 * hits / len(sample)
    summary = ["netlist %s" % args.netlist, "patterns %d" % len(tests),
               "faults %d on %d lines in %d equivalence classes, %d faults of unused outputs "
               "left out" % (total, len(table.lines), len(representatives), 2 * dead_lines)]
    if sample is representatives:
        weighted = sum(len(table.classes[fault]) for fault, found in zip(sample, detected)
                       if found)
        summary.append("stuck-at coverage %.2f %% (%d of %d collapsed faults, whole list)" %
                       (share, hits, len(sample)))
        summary.append("uncollapsed %.2f %% (%d of %d faults)" %
                       (100.0 * weighted / total, weighted, total))
    else:
        margin = 1.96 * (share * (100.0 - share) / len(sample)) ** 0.5
        summary.append("stuck-at coverage %.2f %% (%d of %d sampled collapsed faults, seed %d, "
                       "+/- %.2f %% at 95 %% confidence)" %
                       (share, hits, len(sample), args.seed, margin))
    summary.append("target %.0f %%, %s" % (args.target, "met" if share >= args.target else "missed"))
    redundant = [fault in table.redundant_classes for fault in sample]
    pins = [fault in table.inactive_pin and not spare for fault, spare in zip(sample, redundant)]
    redundant_count, pin_count = sum(redundant), sum(pins)
    rest = len(sample) - redundant_count
    rest_hits = sum(1 for found, spare in zip(detected, redundant) if found and not spare)
    summary.append("%d of the collapsed faults are redundant (a line tied to a constant, or one net "
                   "on two pins of a cell, with no effect on the cell's outputs); without them "
                   "%.2f %% (%d of %d)" % (redundant_count, 100.0 * rest_hits / rest, rest_hits,
                                           rest))
    rest -= pin_count
    summary.append("%d more hold a reset pin at its inactive value, which acts only while the "
                   "reset is asserted; without both %.2f %% (%d of %d)" %
                   (pin_count, 100.0 * rest_hits / rest, rest_hits, rest))

    # Undetected faults whose line holds the stuck value in every test, which no read-back finds
    rows = table.c_locs[np.array([line for line, _ in sample], dtype=np.int64)]
    values = np.array([value for _, value in sample], dtype=np.uint64)
    stuck = np.where(values[:, None] == 1, ~np.uint64(0), np.uint64(0))
    excited = np.zeros(len(sample), dtype=np.bool_)
    for frame in range(2):
        excited |= np.any(model.good[frame][rows] != stuck, axis=1)
    quiet = int(np.sum(~excited & ~detected))
    summary.append("%d undetected collapsed faults are never excited (their line holds the stuck "
                   "value in every test), %d are excited and not seen" %
                   (quiet, len(sample) - hits - quiet))

    # Group the undetected faults by the outputs and registers they reach
    reach, names = reach_groups(model, table)
    groups = {}
    missed = []
    for (line, value), found, active in zip(sample, detected, excited):
        if found:
            continue
        if (line, value) in table.redundant_classes:
            key = "redundant"
        elif (line, value) in table.inactive_pin:
            key = "reset pin at its inactive value"
        else:
            key = describe(reach[line], names)
        groups.setdefault(key, [0, 0])[value] += 1
        missed.append((line, value, key, active))
    summary.append("undetected collapsed faults by the outputs and registers they reach "
                   "(stuck at 0, stuck at 1):")
    for key, counts in sorted(groups.items(), key=lambda item: -sum(item[1])):
        summary.append("  %s: %d %d" % (key, counts[0], counts[1]))
    for line in summary:
        log(line)
    if args.report:
        Path(args.report).write_text("\n".join(summary) + "\n")
    if args.undetected:
        rows = []
        for line, value, key, active in missed:
            driver = circuit.lines[line].driver
            reader = circuit.lines[line].reader
            rows.append("%d %d %s %s -> %s | %s" % (line, value, "excited" if active else "quiet",
                                                    driver.name, reader.name, key))
        Path(args.undetected).write_text("\n".join(rows) + "\n")
    return 0 if share >= args.target else 1


if __name__ == "__main__":
    sys.exit(main())
