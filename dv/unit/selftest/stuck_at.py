#!/usr/bin/env python3
"""Stuck-at coverage of the checker and commit gate under the self-test patterns."""

import argparse
import multiprocessing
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

# Outputs that the self-test does not read: the bypass views repeat the WB records, and the
# pending replay only holds a test back
UNOBSERVED = {"wb_fwd_o", "wb_acc_fwd_o", "replay_pending_o"}

# Gate inputs in the order of the testbench's "gate" lines
GATE_FIELDS = ["arch_pc", "compared_i", "mismatch_i", "ck_fail_i", "irq_valid_i", "irq_source_i",
               "irq_enable_i", "irq_hold_i", "priv_i", "mtvec_i", "mepc_i", "loop_i"]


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
            if len(fields) != len(GATE_FIELDS) or ck is None:
                sys.exit("coverage: cannot parse %r" % line)
            tests.append((int(words[1]), ck, fields))
    return tests


class FaultSim:
    """The netlist over three frames from reset (fetch start, test group in CK, test group in WB)
    with every pattern of a set in parallel."""

    def __init__(self, circuit, text, tests, observed_ports, pc_registers):
        self.circuit = circuit
        self.sims = len(tests)
        self.io_count = len(circuit.io_nodes)
        ports = {}
        for index, node in enumerate(circuit.io_nodes):
            match = re.match(r"(\w+)(?:\[(\d+)\])?$", node.name)
            ports.setdefault(match.group(1), {})[int(match.group(2) or 0)] = index
        inputs = re.findall(r"^\s*input\s+(?:\[\d+:\d+\]\s*)?(\w+)\s*;", text, re.M)

        def frame(values):
            vector = np.zeros((self.io_count, self.sims), dtype=np.uint8)
            for name in inputs:
                for bit, loc in ports[name].items():
                    vector[loc] = [(value >> bit) & 1 for value in values(name)]
            return np.packbits(vector, axis=-1, bitorder="little")

        def common(name, test):
            if name == "boot_addr_i":
                return test[2]["arch_pc"]
            if name in ("fetch_enable_i", "rst_ni"):
                return 1
            return None

        def start_value(name, test):
            value = common(name, test)
            return 0 if value is None else value

        def ck_value(name, test):
            value = common(name, test)
            return test[1] if name == "ck_i" else 0 if value is None else value

        def wb_value(name, test):
            value = common(name, test)
            if value is not None:
                return value
            if name == "test_i":
                return 1
            return test[2].get(name, 0)

        self.frames = [frame(lambda name, f=f: [f(name, test) for test in tests])
                       for f in (start_value, ck_value, wb_value)]
        self.observed = [ports[name][bit] for name in observed_ports for bit in sorted(ports[name])]
        self.pc_registers = pc_registers
        self.sim = LogicSim(circuit, sims=self.sims, m=2)

    def run(self, fault_line=-1, fault_model=0):
        """Observed outputs in the WB frame, and the PC registers that the WB frame loads."""
        sim = self.sim
        sim.s[0] = 0
        sim.s[0, self.io_count:, 0] = 255
        for index, vector in enumerate(self.frames):
            sim.s[0, :self.io_count, 0] = vector
            sim.s_to_c()
            sim.c_prop(fault_line=fault_line, fault_model=fault_model)
            sim.c_to_s()
            if index < len(self.frames) - 1:
                sim.s_ppo_to_ppi()
        return np.concatenate([sim.s[1, self.observed, 0], sim.s[1, self.pc_registers, 0]])


def simulate(arguments):
    """Detected faults of one share of the list. The patterns are split into interleaved chunks,
    and a fault is dropped at the first chunk that detects it."""
    netlist, platform, patterns, faults, share, jobs, chunks = arguments
    text = Path(netlist).read_text()
    circuit, _ = load(text, platform)
    tests = read_patterns(patterns)
    observed_ports, pc_registers = observation(circuit, text)
    sims = [FaultSim(circuit, text, tests[index::chunks], observed_ports, pc_registers)
            for index in range(chunks)]
    good = [sim.run() for sim in sims]
    detected = []
    began = time.time()
    mine = faults[share::jobs]
    for count, (line, model) in enumerate(mine, 1):
        found = False
        for sim, expected in zip(sims, good):
            if np.any(sim.run(line, model) != expected):
                found = True
                break
        detected.append(found)
        if share == 0 and count % 250 == 0:
            log("%d of %d faults in this share, %d detected, %.0f s" %
                (count, len(mine), sum(detected), time.time() - began))
    return share, detected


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


def observation(circuit, text):
    """Observed output ports, and the state positions of the gate's resume PC registers."""
    outputs = re.findall(r"^\s*output\s+(?:\[\d+:\d+\]\s*)?(\w+)\s*;", text, re.M)
    observed = [name for name in outputs if name not in UNOBSERVED]
    s_nodes = circuit.s_nodes
    pc_registers = [index for index in range(len(circuit.io_nodes), len(s_nodes))
                    if s_nodes[index].name.startswith("u_gate.pc_q[")]
    if not pc_registers:
        sys.exit("coverage: no resume PC registers u_gate.pc_q in the netlist")
    return observed, pc_registers


def base_name(name):
    """Signal or register name without its bit and copy indices."""
    name = re.sub(r"\\", "", name).split("~")[0]
    name = re.sub(r"(\[[0-9]+\]|\.[0-9]+)+$", "", name)
    return re.sub(r"_reg$", "", name)


def group_of(circuit, line, io_nodes):
    """Outputs and registers that a fault site reaches first, which name its group."""
    reached = set()
    seen = set()
    stack = [line.reader]
    while stack and len(seen) < 20000:
        node = stack.pop()
        if node is None or node.index in seen:
            continue
        seen.add(node.index)
        if node.index in io_nodes:
            reached.add(base_name(node.name))
            continue
        if "dff" in node.kind.lower():
            reached.add("register " + base_name(node.name))
            continue
        stack.extend(out.reader for out in node.outs if out is not None)
    if not reached:
        return "reaches no output"
    names = sorted(reached)
    return ", ".join(names[:2]) + (" and %d more" % (len(names) - 2) if len(names) > 2 else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("patterns")
    parser.add_argument("--platform", required=True)
    parser.add_argument("--faults", type=int, default=0, help="sampled faults, 0 for all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--chunks", type=int, default=16, help="pattern chunks for fault dropping")
    parser.add_argument("--target", type=float, default=95.0)
    parser.add_argument("--report", default=None)
    args = parser.parse_args()

    text = Path(args.netlist).read_text()
    log("reading %s" % args.netlist)
    circuit, dead_lines = load(text, args.platform)
    log("%d nodes, %d lines" % (len(circuit.nodes), len(circuit.lines)))
    tests = read_patterns(args.patterns)
    if not tests:
        sys.exit("coverage: no patterns in %s" % args.patterns)
    observed_ports, pc_registers = observation(circuit, text)
    log("%d test groups, %d observed output ports and %d resume PC registers" %
        (len(tests), len(observed_ports), len(pc_registers)))

    # The fault-free run must reach both outcomes
    check = FaultSim(circuit, text, tests, ["withhold_o", "commit_valid_o"], pc_registers)
    good = np.unpackbits(check.run(), axis=-1, bitorder="little")[:, :len(tests)]
    log("fault-free run: %d withheld, %d committed" % (good[0].sum(), good[1].sum()))
    if good[0].sum() == 0 or good[1].sum() == 0:
        sys.exit("coverage: the fault-free run does not reach both outcomes, so the model is wrong")

    # Both faults on every line that a simulated operation drives
    lines = sorted(set(int(op[1]) for op in check.sim.ops))
    faults = [(line, model) for line in lines for model in (0, 1)]
    sample = faults
    if args.faults and args.faults < len(faults):
        sample = random.Random(args.seed).sample(faults, args.faults)
    log("%d stuck-at faults on %d lines, simulating %s. %d faults on %d lines of unused cell "
        "outputs are left out" % (len(faults), len(lines),
                                  "all" if sample is faults else "%d" % len(sample),
                                  2 * dead_lines, dead_lines))

    began = time.time()
    work = [(args.netlist, args.platform, args.patterns, sample, share, args.jobs, args.chunks)
            for share in range(args.jobs)]
    detected = [False] * len(sample)
    with multiprocessing.Pool(args.jobs) as pool:
        for share, results in pool.imap_unordered(simulate, work):
            for offset, found in enumerate(results):
                detected[share + offset * args.jobs] = found
    log("simulated in %.0f s" % (time.time() - began))

    hits = sum(detected)
    share = 100.0 * hits / len(sample)
    summary = ["netlist %s" % args.netlist, "patterns %d" % len(tests),
               "faults %d on %d lines, %d faults of unused outputs left out" %
               (len(faults), len(lines), 2 * dead_lines)]
    if sample is faults:
        summary.append("stuck-at coverage %.2f %% (%d of %d faults, whole list)" %
                       (share, hits, len(sample)))
    else:
        margin = 1.96 * (share * (100.0 - share) / len(sample)) ** 0.5
        summary.append("stuck-at coverage %.2f %% (%d of %d sampled faults, seed %d, +/- %.2f %% "
                       "at 95 %% confidence)" % (share, hits, len(sample), args.seed, margin))
    summary.append("target %.0f %%, %s" % (args.target, "met" if share >= args.target else "missed"))

    # Group the undetected faults by unit and signal of their cell
    groups = {}
    io_nodes = set(node.index for node in circuit.io_nodes)
    for (line, model), found in zip(sample, detected):
        if found:
            continue
        key = group_of(circuit, circuit.lines[line], io_nodes)
        groups.setdefault(key, [0, 0])[model] += 1
    summary.append("undetected faults by the outputs and registers they reach first "
                   "(stuck at 0, stuck at 1):")
    for key, counts in sorted(groups.items(), key=lambda item: -sum(item[1])):
        summary.append("  %s: %d %d" % (key, counts[0], counts[1]))
    for line in summary:
        log(line)
    if args.report:
        Path(args.report).write_text("\n".join(summary) + "\n")
    return 0 if share >= args.target else 1


if __name__ == "__main__":
    sys.exit(main())
