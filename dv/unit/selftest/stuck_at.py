#!/usr/bin/env python3
"""Stuck-at coverage of the checker and commit gate under the self-test patterns."""

import argparse
import gzip
import random
import re
import sys
import time
from pathlib import Path

import numpy as np
from kyupy import logic, verilog
from kyupy.logic_sim import LogicSim
from kyupy.techlib import TechLib

LIBERTY = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]

# Ports the self-test reads back in the test group
OBSERVED = ["gpr_wr_o", "acc_wr_o", "commit_st_o", "csr_we_o", "trap_o", "fatal_o", "commit_valid_o",
            "withhold_o", "withhold_cause_o", "irq_take_o", "compared_o", "mismatch_o", "ck_fail_o",
            "wb_o"]

# Registers the self-test reads directly, the store data that only the gate takes
OBSERVED_REGISTERS = ["u_checker.st_data_q[", "u_checker.st_strb_q["]

# Gate inputs in the order of the testbench's "gate" lines
GATE_FIELDS = ["arch_pc", "compared_i", "mismatch_i", "ck_fail_i", "irq_valid_i", "irq_source_i",
               "irq_enable_i", "irq_hold_i", "priv_i", "mtvec_i", "mepc_i"]

CLASS_IRQ = 5


def log(message):
    print("coverage: " + message, flush=True)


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
            # The asynchronous clear and preset act on the next state, as they are inactive in
            # every frame but keep their pins connected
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


def read_patterns(path):
    """Checker input vectors and gate input fields of every test group."""
    tests = []
    ck = None
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if words[0] == "ck":
            ck = int(words[1], 16)
        elif words[0] == "gate":
            fields = dict(zip(GATE_FIELDS, (int(word, 16) for word in words[2:])))
            tests.append((int(words[1]), ck, fields))
    return tests


def bits_of(value, width):
    return [(value >> bit) & 1 for bit in range(width)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("patterns")
    parser.add_argument("--platform", required=True)
    parser.add_argument("--faults", type=int, default=4000, help="sampled faults, 0 for all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tests", type=int, default=0, help="first test groups only, 0 for all")
    parser.add_argument("--target", type=float, default=95.0)
    parser.add_argument("--debug", action="store_true")
    args = parser.parse_args()

    text = Path(args.netlist).read_text()
    log("reading %s" % args.netlist)
    library = techlib(text, args.platform)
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
    dead_lines = all_lines - len(circuit.lines)
    log("%d nodes, %d lines" % (len(circuit.nodes), len(circuit.lines)))

    tests = [test for test in read_patterns(args.patterns) if test[0] != CLASS_IRQ]
    if args.tests:
        tests = tests[:args.tests]
    if not tests:
        sys.exit("coverage: no patterns in %s" % args.patterns)
    log("%d test groups (interrupt patterns left out)" % len(tests))
    sims = len(tests)

    # Frames: reset state, start from the resume PC, test group in CK, test group in WB
    ports = {}
    for index, node in enumerate(circuit.io_nodes):
        match = re.match(r"(\w+)(?:\[(\d+)\])?$", node.name)
        ports.setdefault(match.group(1), {})[int(match.group(2) or 0)] = index
    inputs = re.findall(r"^\s*input\s+(?:\[\d+:\d+\]\s*)?(\w+)\s*;", text, re.M)
    for name in OBSERVED + ["ck_i", "boot_addr_i", "test_i"]:
        if name not in ports:
            sys.exit("coverage: port %s not in the netlist" % name)

    def frame(values):
        vector = np.zeros((len(circuit.io_nodes), sims), dtype=np.uint8)
        for name in inputs:
            for bit, loc in ports[name].items():
                vector[loc] = [(value >> bit) & 1 for value in values(name)]
        return vector

    start = frame(lambda name: [test[2]["arch_pc"] if name == "boot_addr_i" else
                                1 if name in ("fetch_enable_i", "rst_ni") else 0 for test in tests])
    in_ck = frame(lambda name: [test[1] if name == "ck_i" else
                                test[2]["arch_pc"] if name == "boot_addr_i" else
                                1 if name in ("fetch_enable_i", "rst_ni") else 0 for test in tests])

    def gate_value(name, test):
        if name in ("boot_addr_i",):
            return test[2]["arch_pc"]
        if name in ("fetch_enable_i", "rst_ni", "test_i"):
            return 1
        return test[2].get(name, 0)

    in_wb = frame(lambda name: [gate_value(name, test) for test in tests])

    sim = LogicSim(circuit, sims=sims, m=2)
    io_count = len(circuit.io_nodes)
    observed = [ports[name][bit] for name in OBSERVED for bit in sorted(ports[name])]
    s_nodes = circuit.s_nodes
    observed_registers = [index for index in range(io_count, len(s_nodes))
                          if any(s_nodes[index].name.startswith(prefix) for prefix in OBSERVED_REGISTERS)]
    # The wrapper reads the store data only through the gate's commit record, which it leaves
    # open, so synthesis may remove those registers
    log("%d store data registers read directly" % len(observed_registers))

    # Every register starts from its reset value, zero. The ASAP7 flops keep the inverted value.
    def run(fault_line=-1, fault_model=0):
        sim.s[0] = 0
        sim.s[0, io_count:, 0] = 255
        for vector in (start, in_ck, in_wb):
            sim.s[0, :io_count, 0] = np.packbits(vector, axis=-1, bitorder="little")
            sim.s_to_c()
            sim.c_prop(fault_line=fault_line, fault_model=fault_model)
            sim.c_to_s()
            if vector is not in_wb:
                sim.s_ppo_to_ppi()
        return np.concatenate([sim.s[1, observed, 0], sim.s[0, observed_registers, 0]])

    good = run()
    unpacked = np.unpackbits(good, axis=-1, bitorder="little")[:, :sims]
    offset = {}
    for name in OBSERVED:
        offset[name] = sum(len(ports[other]) for other in OBSERVED[:OBSERVED.index(name)])
    withhold = unpacked[offset["withhold_o"]]
    commit = unpacked[offset["commit_valid_o"]]
    log("fault-free run: %d withheld, %d committed" % (withhold.sum(), commit.sum()))
    if args.debug:
        log("inputs " + " ".join(inputs))
        for name in OBSERVED:
            if len(ports[name]) <= 8:
                rows = [unpacked[offset[name] + k] for k in range(len(ports[name]))]
                print(name, [int("".join(str(row[t]) for row in reversed(rows)), 2) for t in range(12)])
        print("kinds", [test[0] for test in tests[:12]])
    if withhold.sum() == 0 or commit.sum() == 0:
        sys.exit("coverage: the fault-free run does not reach both outcomes, so the model is wrong")

    # Fault sites: every line driven by a simulated operation, stuck at 0 and at 1
    lines = sorted(set(int(op[1]) for op in sim.ops))
    faults = [(line, model) for line in lines for model in (0, 1)]
    sample = faults
    if args.faults and args.faults < len(faults):
        sample = random.Random(args.seed).sample(faults, args.faults)
    live_share = len(lines) / (len(lines) + dead_lines)
    log("%d stuck-at faults on %d lines, simulating %d. %d faults on %d lines of unused cell "
        "outputs are left out" % (len(faults), len(lines), len(sample), 2 * dead_lines, dead_lines))

    detected = 0
    began = time.time()
    for count, (line, model) in enumerate(sample, 1):
        if np.any(run(line, model) != good):
            detected += 1
        if count % 500 == 0:
            log("%d of %d faults, %d detected, %.0f s" % (count, len(sample), detected, time.time() - began))

    share = 100.0 * detected / len(sample)
    margin = 1.96 * (share * (100.0 - share) / len(sample)) ** 0.5
    log("stuck-at coverage %.1f %% (%d of %d sampled faults, +/- %.1f %% at 95 %% confidence), "
        "target %.0f %%" % (share, detected, len(sample), margin, args.target))
    log("counting the faults of unused cell outputs as undetected: %.1f %%" % (share * live_share))
    return 0 if share >= args.target else 1


if __name__ == "__main__":
    sys.exit(main())
