#!/usr/bin/env python3
# Random bundle program generator

import argparse
import random
import sys

# Phase-table entries of the paired builds
PHASE_ENTRIES = {"large": 64, "p8": 64, "p2": 8}
PH_BASE = 0x400
PH_STRIDE = 16

# slots, memory slots, multiply slots, registers
BUILDS = {
    "large": (8, (0, 1), (0, 1, 4, 5), 64),
    "p8": (8, (0, 1), (0, 1, 4, 5), 64),
    "small": (4, (0, 1), (0, 1), 32),
    "p2": (2, (0,), (0, 1), 32),
    "d2": (2, (0, 1), (0, 1), 32),
}

# Registers with a fixed job: x2 stack, x8 window base, x9 loop count,
# x27 pointer into the window, x30 and x31 for the trap handler.
BASE = "x8"
COUNT = "x9"
POINTER = "x27"
POOL_LOW = [1, 3, 4, 5, 6, 7] + list(range(10, 27)) + [28, 29]

WINDOW_BYTES = 256

# Device accesses through x26, which points 1 KiB below the receive FIFO of the testbench
# device, so the device RAM lies below it and the FIFO registers above it.
DEVICE = "x26"
DEVICE_POINTER = 0x8000FC00
FIFO_OFFSETS = [0x400, 0x404]
ACCS = ["acc0", "acc1", "acc2", "acc3"]

ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_RI = ["slli", "srli", "srai"]
MUL_RR = ["mul", "mulh", "mulhsu", "mulhu"]
DIV_RR = ["div", "divu", "rem", "remu"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
DSP_RR = ["sadd", "ssub", "ssll", "dmin", "dmax", "dminu", "dmaxu"]
DSP_R = ["sneg", "sabs", "cls", "mov"]
DSP_RI = ["sslli", "clip"]
DSP_MULQ = ["mulq15", "mulq31"]
ACC_MAC = ["mac", "msu", "macs", "msus"]
LOADS = {"lb": 1, "lbu": 1, "lh": 2, "lhu": 2, "lw": 4}
STORES = {"sb": 1, "sh": 2, "sw": 4}

# Addresses that fault in every build: loads and stores to the ITCM
FAULT_ADDRESSES = [0x00000100, 0x000007f0, 0x00000400, 0x000007fc]


class Bundle:
    """Operations of one bundle, with the rule 1 bookkeeping."""

    def __init__(self, slots):
        self.ops = [None] * slots
        self.reads = set()
        self.writes = set()
        self.labels = {}

    def free(self, slot):
        return self.ops[slot] is None

    def place(self, slot, text, reads=(), writes=()):
        self.ops[slot] = text
        self.reads.update(r for r in reads if r != "x0")
        self.writes.update(w for w in writes if w != "x0")

    def can_read(self, register):
        return register == "x0" or register not in self.writes

    def can_write(self, register):
        return register == "x0" or register not in self.reads

    def acc_ok(self, acc):
        return acc not in self.reads and acc not in self.writes


class Generator:
    def __init__(self, build, seed, iss, bundles, exceptions, device=False, dma_window=False):
        self.slots, self.mem_slots, self.mul_slots, self.num_regs = BUILDS[build]
        self.build = build
        self.rng = random.Random(f"{build}-{seed}")
        self.seed = seed
        self.dsp = not iss
        self.exceptions = exceptions and not iss
        self.target_bundles = bundles
        self.last = self.slots - 1
        self.device = device and exceptions and not iss
        self.dma_window = dma_window
        self.pool = [f"x{n}" for n in POOL_LOW if not (self.device and f"x{n}" == DEVICE)]
        self.upper = [f"x{n}" for n in range(32, self.num_regs)] if self.dsp else []
        self.lines = []
        self.label_count = 0
        self.pending = []
        self.chain = None
        self.protected = set()
        self.stats = {}
        self.next_distance = 1

    # Output helpers

    def emit(self, text):
        self.lines.append(text)

    def count(self, key):
        self.stats[key] = self.stats.get(key, 0) + 1

    def new_label(self):
        self.label_count += 1
        return f".Lr{self.label_count}"

    def flush(self, bundle):
        self.emit("  bundle")
        if all(text is None for text in bundle.ops):
            bundle.ops[0] = "addi x0, x0, 0"
            self.count("nop_bundle")
        for slot, text in enumerate(bundle.ops):
            labels = bundle.labels.get(slot, [])
            if text is None and not labels:
                continue
            self.emit(f"  slot {slot}")
            for label in labels:
                self.emit(f"{label}:")
            if text is not None:
                self.emit(f"  {text}")
        self.emit("  endb")

    # Operand choice

    def source(self, bundle, wide=False):
        choices = self.pool + (self.upper if wide else []) + ["x0"]
        choices = [r for r in choices if bundle.can_read(r)]
        return self.rng.choice(choices)

    def dest(self, bundle, wide=False):
        choices = self.pool + (self.upper if wide else [])
        choices = [r for r in choices if bundle.can_write(r) and r not in self.protected]
        if not choices:
            return "x0"
        return self.rng.choice(choices)

    def acc_free(self, bundle, acc):
        return acc not in bundle.reads and acc not in bundle.writes

    # Operation classes

    def alu(self, bundle, slot, rd=None, rs1=None):
        kind = self.rng.random()
        rs1 = rs1 or self.source(bundle)
        rd = rd or self.dest(bundle)
        if kind < 0.45:
            rs2 = self.source(bundle)
            op = self.rng.choice(ALU_RR)
            bundle.place(slot, f"{op} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        elif kind < 0.75:
            op = self.rng.choice(ALU_RI)
            imm = self.rng.randint(-2048, 2047)
            bundle.place(slot, f"{op} {rd}, {rs1}, {imm}", (rs1,), (rd,))
        elif kind < 0.9:
            op = self.rng.choice(SHIFT_RI)
            bundle.place(slot, f"{op} {rd}, {rs1}, {self.rng.randint(0, 31)}", (rs1,), (rd,))
        elif kind < 0.96:
            bundle.place(slot, f"lui {rd}, 0x{self.rng.randint(0, 0xFFFFF):x}", (), (rd,))
        else:
            bundle.place(slot, f"auipc {rd}, 0x{self.rng.randint(0, 0xFF):x}", (), (rd,))
        self.count("alu")

    def dsp_sat(self, bundle, slot, rd=None, rs1=None):
        wide = bool(self.upper)
        rs1 = rs1 or self.source(bundle, wide)
        rd = rd or self.dest(bundle, wide)
        kind = self.rng.random()
        if kind < 0.5:
            rs2 = self.source(bundle, wide)
            op = self.rng.choice(DSP_RR)
            bundle.place(slot, f"{op} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        elif kind < 0.8:
            op = self.rng.choice(DSP_R)
            bundle.place(slot, f"{op} {rd}, {rs1}", (rs1,), (rd,))
        else:
            op = self.rng.choice(DSP_RI)
            bundle.place(slot, f"{op} {rd}, {rs1}, {self.rng.randint(0, 31)}", (rs1,), (rd,))
        self.count("dsp")

    def mul(self, bundle, slot, rd=None, rs1=None):
        rs1 = rs1 or self.source(bundle)
        rs2 = self.source(bundle)
        rd = rd or self.dest(bundle)
        kind = self.rng.random()
        if self.dsp and kind < 0.25:
            op = self.rng.choice(DSP_MULQ)
            self.count("mulq")
        elif kind < 0.85:
            op = self.rng.choice(MUL_RR)
            self.count("mul")
        else:
            op = self.rng.choice(DIV_RR)
            self.count("div")
        bundle.place(slot, f"{op} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))

    def acc_op(self, bundle, slot, acc=None, rd=None):
        accs = [a for a in ACCS if self.acc_free(bundle, a)]
        if not accs:
            return False
        acc = acc if acc in accs else self.rng.choice(accs)
        kind = self.rng.random()
        if rd is not None or kind < 0.35:
            rd = rd or self.dest(bundle)
            choice = self.rng.random()
            if choice < 0.5:
                text = f"accrd {rd}, {acc}, {self.rng.choice([0, 1, 15, 31, 32, 63, self.rng.randint(0, 63)])}"
            elif choice < 0.75:
                text = f"accrdl {rd}, {acc}"
            else:
                text = f"accrdh {rd}, {acc}"
            bundle.place(slot, text, (acc,), (rd,))
            self.count("accrd")
        elif kind < 0.85:
            rs1, rs2 = self.source(bundle), self.source(bundle)
            op = self.rng.choice(ACC_MAC)
            bundle.place(slot, f"{op} {acc}, {rs1}, {rs2}", (rs1, rs2, acc), (acc,))
            self.count("mac")
        elif kind < 0.95:
            rs1, rs2 = self.source(bundle), self.source(bundle)
            bundle.place(slot, f"accwr {acc}, {rs1}, {rs2}", (rs1, rs2), (acc,))
            self.count("accwr")
        else:
            bundle.place(slot, f"accclr {acc}", (), (acc,))
            self.count("accclr")
        return True

    def address(self, size, fault):
        if fault and self.rng.random() < 0.5 and size > 1:
            offset = self.rng.randrange(0, WINDOW_BYTES, size) + self.rng.randint(1, size - 1)
            self.count("misaligned")
            return BASE, offset
        if fault:
            self.count("access_fault")
            return "x0", self.rng.choice(FAULT_ADDRESSES)
        if self.rng.random() < 0.2:
            return POINTER, self.rng.randrange(0, 64, size)
        return BASE, self.rng.randrange(0, WINDOW_BYTES, size)

    def device_address(self, size, store):
        """Device RAM, or a FIFO register for a load."""
        if not store and self.rng.random() < 0.4:
            self.count("device_fifo")
            return DEVICE, self.rng.choice(FIFO_OFFSETS) + self.rng.randrange(0, 4, size)
        self.count("device_ram")
        return DEVICE, self.rng.randrange(-1024, 1024, size)

    def memory(self, bundle, slot, rd=None, store=None, word=None, data=None):
        fault = self.exceptions and self.rng.random() < 0.06
        store = self.rng.random() < 0.45 if store is None else store
        if store:
            op, size = self.rng.choice(list(STORES.items()))
        else:
            op, size = self.rng.choice(list(LOADS.items()))
        base, offset = self.address(size, fault)
        if word is not None and not fault:
            base, offset = BASE, word + self.rng.randrange(0, 4, size)
        elif self.device and not fault and self.rng.random() < 0.2:
            base, offset = self.device_address(size, store)
        if not bundle.can_read(base):
            base = BASE

        # DMA owns the upper halfword of every window word, so keep to the lower one
        if self.dma_window and not fault and base in (BASE, POINTER):
            if size == 4:
                op, size = ("sh", 2) if store else self.rng.choice([("lh", 2), ("lhu", 2)])
            offset = offset - offset % 4 + self.rng.randrange(0, 2, size)
        if store:
            data = data or self.source(bundle)
            bundle.place(slot, f"{op} {data}, {offset}({base})", (data, base), ())
            self.count("store")
        else:
            rd = rd or self.dest(bundle)
            bundle.place(slot, f"{op} {rd}, {offset}({base})", (base,), (rd,))
            self.count("load")
        if fault:
            self.count(f"fault_slot{slot}")

    # Bundle filling

    def fill(self, bundle, density):
        for slot in range(self.slots):
            if not bundle.free(slot) or self.rng.random() > density:
                continue
            if slot == self.last and self.slots > 1 and self.rng.random() < 0.5:
                continue
            choice = self.rng.random()
            if slot in self.mem_slots and choice < 0.3:
                self.memory(bundle, slot)
            elif slot in self.mul_slots and choice < 0.5:
                if self.dsp and self.rng.random() < 0.4:
                    if not self.acc_op(bundle, slot):
                        self.alu(bundle, slot)
                else:
                    self.mul(bundle, slot)
            elif self.dsp and choice < 0.7:
                self.dsp_sat(bundle, slot)
            else:
                self.alu(bundle, slot)

    def consume(self, bundle, register):
        """Place one reader of register, for a forced forwarding distance."""
        slots = [s for s in range(self.slots) if bundle.free(s)]
        if not slots or not bundle.can_read(register):
            return
        slot = self.rng.choice(slots)
        choice = self.rng.random()
        if slot in self.mem_slots and choice < 0.3:
            self.memory(bundle, slot, store=True, data=register)
        elif slot in self.mul_slots and choice < 0.5:
            self.mul(bundle, slot, rs1=register)
        elif register in self.upper:
            self.dsp_sat(bundle, slot, rs1=register)
        else:
            self.alu(bundle, slot, rs1=register)
        self.count("forced_consumer")

    def produce(self, bundle, index):
        """Start a producer whose result is read exactly d bundles later."""
        slots = [s for s in range(self.slots) if bundle.free(s)]
        if not slots:
            return
        slot = self.rng.choice(slots)
        rd = self.dest(bundle)
        if rd == "x0" or any(rd == r for r, _ in self.pending):
            return
        classes = ["alu"]
        if slot in self.mem_slots:
            classes.append("load")
        if slot in self.mul_slots:
            classes.append("mul")
            if self.dsp:
                classes.append("accrd")
        kind = self.rng.choice(classes)
        if kind == "load":
            self.memory(bundle, slot, rd=rd, store=False)
        elif kind == "mul":
            self.mul(bundle, slot, rd=rd)
        elif kind == "accrd":
            if not self.acc_op(bundle, slot, rd=rd):
                return
        else:
            self.alu(bundle, slot, rd=rd)
        distance = self.next_distance
        self.next_distance = self.next_distance % 5 + 1
        self.pending.append((rd, index + distance))
        self.count(f"distance_{kind}_{distance}")

    def mac_link(self, bundle):
        acc, remaining = self.chain
        slots = [s for s in self.mul_slots if s < self.slots and bundle.free(s)]
        if not slots or not self.acc_free(bundle, acc):
            self.chain = None
            return
        slot = self.rng.choice(slots)
        rs1, rs2 = self.source(bundle), self.source(bundle)
        op = self.rng.choice(ACC_MAC)
        bundle.place(slot, f"{op} {acc}, {rs1}, {rs2}", (rs1, rs2, acc), (acc,))
        self.count(f"chain_slot{slot}")
        self.chain = (acc, remaining - 1) if remaining > 1 else None

    def memory_mix(self, bundle):
        """Store and load of one word, in one bundle or in two."""
        word = self.rng.randrange(0, WINDOW_BYTES, 4)
        if len(self.mem_slots) > 1 and bundle.free(0) and bundle.free(1):
            second_store = self.rng.random() < 0.3
            self.memory(bundle, 0, store=True, word=word)
            self.memory(bundle, 1, store=second_store, word=word)
            self.count("mix_same_bundle")
            return None
        if bundle.free(0):
            self.memory(bundle, 0, store=True, word=word)
            self.count("mix_next_bundle")
            return word
        return None

    def make_bundle(self, index, region_end, allow_branch):
        bundle = Bundle(self.slots)
        self.protected = {r for r, due in self.pending if due > index}

        # Forced readers first, so the rest of the bundle avoids their registers
        due = [r for r, when in self.pending if when == index]
        self.pending = [(r, when) for r, when in self.pending if when > index]
        for register in due:
            self.consume(bundle, register)

        if self.dsp and self.chain:
            self.mac_link(bundle)
        elif self.dsp and self.rng.random() < 0.06:
            self.chain = (self.rng.choice(ACCS), self.rng.randint(2, 7))
            self.mac_link(bundle)

        follow_word = None
        if self.rng.random() < 0.12:
            follow_word = self.memory_mix(bundle)
        if self.rng.random() < 0.25:
            self.produce(bundle, index)
        if self.rng.random() < 0.08 and bundle.free(0) and bundle.can_write(POINTER):
            offset = self.rng.randrange(0, WINDOW_BYTES - 64, 4)
            bundle.place(0, f"addi {POINTER}, {BASE}, {offset}", (BASE,), (POINTER,))
        if self.dsp and self.upper and self.rng.random() < 0.1:
            slot = next((s for s in range(self.slots) if bundle.free(s)), None)
            if slot is not None:
                self.dsp_sat(bundle, slot)

        self.fill(bundle, self.rng.choice([0.2, 0.5, 0.8, 1.0]))

        # Forward branch or jump in the last slot, target inside this region
        branch = None
        if allow_branch and region_end > index + 1 and bundle.free(self.last) \
                and self.rng.random() < 0.15:
            target = self.rng.randint(index + 1, min(region_end, index + 4))
            target_slot = self.rng.randrange(self.slots) if self.rng.random() < 0.3 else 0
            label = self.new_label()
            rs1, rs2 = self.source(bundle), self.source(bundle)
            if self.rng.random() < 0.8:
                op = self.rng.choice(BRANCHES)
                bundle.place(self.last, f"{op} {rs1}, {rs2}, {label}", (rs1, rs2), ())
                self.count("branch")
            else:
                rd = self.rng.choice(["x0", self.dest(bundle)])
                bundle.place(self.last, f"jal {rd}, {label}", (), (rd,))
                self.count("jal")
            if target_slot:
                self.count("target_inside_bundle")
            branch = (target, target_slot, label)
        elif self.dsp and bundle.free(self.last) and self.rng.random() < 0.05:
            self.system(bundle)
        elif self.exceptions and self.rng.random() < 0.01:
            self.illegal(bundle)
        return bundle, follow_word, branch

    def system(self, bundle):
        """CSR access, FENCE or EBREAK in the last slot."""
        choice = self.rng.random()
        rd = self.dest(bundle)
        if choice < 0.35:
            rs1 = self.source(bundle)
            bundle.place(self.last, f"csrrw {rd}, mscratch, {rs1}", (rs1,), (rd,))
            self.count("csr_mscratch")
        elif choice < 0.6:
            bundle.place(self.last, f"csrr {rd}, minstret", (), (rd,))
            self.count("csr_minstret")
        elif choice < 0.8:
            bundle.place(self.last, self.rng.choice(["fence", "fence_i"]))
            self.count("fence")
        elif self.exceptions:
            bundle.place(self.last, "ebreak")
            self.count("ebreak")

    def illegal(self, bundle):
        """A reserved DSP encoding, which traps and is skipped by the handler."""
        slots = [s for s in range(self.slots) if bundle.free(s)]
        if not slots:
            return
        slot = self.rng.choice(slots)
        funct7 = self.rng.choice([0x0D, 0x0E, 0x12, 0x7F])
        word = (funct7 << 25) | (self.rng.getrandbits(18) << 7) | 0x0B
        bundle.place(slot, f".word 0x{word:08x}")
        bundle.labels.setdefault(slot, []).append(f"illegal_r{self.label_count}_{slot}")
        self.label_count += 1
        self.count("illegal")

    def region(self, length):
        bundles = {}
        start = self.index
        end = start + length - 1
        targets = {}
        follow = None
        for index in range(start, end + 1):
            bundle, word, branch = self.make_bundle(index, end, True)
            if follow is not None and bundle.free(0):
                self.memory(bundle, 0, store=False, word=follow)
                self.count("mix_load_after")
            follow = word
            if branch:
                target, slot, label = branch
                targets.setdefault(target, []).append((slot, label))
            bundles[index] = bundle
        for index in range(start, end + 1):
            for slot, label in targets.get(index, []):
                bundles[index].labels.setdefault(slot, []).append(label)
        for index in range(start, end + 1):
            self.flush(bundles[index])
        self.index = end + 1

    def loop(self):
        count = self.rng.randint(2, 5)
        length = self.rng.randint(2, 8)
        label = self.new_label()
        self.pending = []
        self.emit(f"  op1 addi {COUNT}, x0, {count}")
        self.emit(f"{label}:")
        self.region(length)
        self.pending = []
        self.emit(f"  op1 addi {COUNT}, {COUNT}, -1")
        self.emit(f"  opl bne {COUNT}, x0, {label}")
        self.count("loop")

    # Program

    def prologue(self):
        self.emit("  la32 x8, rand_window")
        self.emit(f"  op1 addi {POINTER}, {BASE}, 0")
        if self.device:
            self.emit(f"  li32 {DEVICE}, 0x{DEVICE_POINTER:08x}")
        if self.exceptions or self.dsp:
            self.emit("  la32 x31, rand_trap")
            self.emit("  opl csrw mtvec, x31")

        # Random values in every register of the pool
        registers = self.pool + self.upper
        low = [r for r in registers if r not in self.upper]
        for group in range(0, len(low), self.slots):
            chunk = low[group:group + self.slots]
            self.emit("  bundle")
            for register in chunk:
                self.emit(f"  lui {register}, 0x{self.rng.randint(0, 0xFFFFF):x}")
            self.emit("  endb")
            self.emit("  bundle")
            for register in chunk:
                self.emit(f"  addi {register}, {register}, {self.rng.randint(-2048, 2047)}")
            self.emit("  endb")
        for register in self.upper:
            self.emit(f"  op1 mov {register}, {self.rng.choice(low)}")
        if self.dsp:
            for acc in ACCS:
                self.emit(f"  op1 accwr {acc}, {self.rng.choice(low)}, {self.rng.choice(low)}")

    def program(self):
        self.index = 0
        self.prologue()
        while self.index < self.target_bundles:
            if self.rng.random() < 0.3:
                self.loop()
            else:
                self.region(self.rng.randint(3, 12))
        self.pending = []
        self.emit("  test_pass")

    def handler(self):
        return [
            "",
            "  /* Skip the faulting slot */",
            "  bundle",
            "rand_trap:",
            "  last",
            "  csrr x31, mcause",
            "  endb",
            "  op1 addi x30, x0, CAUSE_ECALL_M",
            "  opl bne x31, x30, 1f",
            "  opl j test_trap_end",
            "1:",
            "  opl csrr x31, mepc",
            "  op1 addi x31, x31, 4",
            "  opl csrw mepc, x31",
            "  opl mret",
        ]

    def text(self):
        self.program()
        words = [self.rng.getrandbits(32) for _ in range(WINDOW_BYTES // 4 + 16)]
        out = [
            f"/* Random program, {self.build} build, seed {self.seed} */",
            "",
            '#include "bundle.h"',
            "",
            "  .data",
            "  .balign 16",
            "rand_window:",
        ]
        for start in range(0, len(words), 4):
            out.append("  .word " + ", ".join(f"0x{w:08x}" for w in words[start:start + 4]))
        out += ["", "  .text", "  .globl test_main", "test_main:"]
        out += self.lines
        if self.exceptions or self.dsp:
            out += self.handler()
        return "\n".join(out) + "\n"


# Dense-hazard programs: producer and consumer pairs at every slot pair, operand and distance

# Registers of the hazard programs. Motif registers carry one producer's value to its
# consumer, address registers always hold window addresses, and fillers take the rest.
HAZARD_MOTIF = [f"x{n}" for n in (1, 3, 4, 5, 6, 7, 10, 11, 12, 13, 14, 15, 16, 17)]
HAZARD_ADDRESS = ["x18", "x19", "x20", "x21"]
HAZARD_FILLER = [f"x{n}" for n in (22, 23, 24, 25, 28, 29)]
HAZARD_TABLE = "x26"
HAZARD_DISTANCES = (1, 2, 3, 4)
HAZARD_POINTERS = 48


class HazardGenerator(Generator):
    """Interleaved producer-consumer motifs with holds, for the bypass, hold and branch paths."""

    def __init__(self, build, seed, bundles, stride):
        super().__init__(build, seed, False, bundles, False)
        self.rng = random.Random(f"{build}-{seed}-hazard")
        self.stride = stride
        self.upper_pool = [f"x{n}" for n in range(32, self.num_regs)]
        self.future = {}
        self.busy = {}
        self.acc_busy = {}
        self.jumps = []
        self.follow = {}
        self.burst = 0
        self.combos = self.combo_list()

    def combo_list(self):
        """Every producer slot, consumer slot, operand and distance, this seed's share of them."""
        combos = []
        for producer in range(self.slots):
            for consumer in range(self.slots):
                for distance in HAZARD_DISTANCES:
                    combos.append(("gpr", producer, consumer, "rs1", distance))
                    combos.append(("gpr", producer, consumer, "rs2", distance))
                    if producer in self.mul_slots and consumer in self.mul_slots:
                        combos.append(("acc", producer, consumer, "acc", distance))
        for first in range(self.slots):
            for second in range(first + 1, self.slots):
                combos.append(("double", first, second, "rs1", self.rng.choice(HAZARD_DISTANCES)))
        order = random.Random(f"{self.build}-hazard-order").sample(combos, len(combos))
        share = [combo for index, combo in enumerate(order) if index % self.stride == (self.seed - 1) % self.stride]
        return share

    def bundle_at(self, index):
        if index not in self.future:
            self.future[index] = Bundle(self.slots)
            self.future[index].filler_only = False
            self.future[index].motif = False
        return self.future[index]

    def free_register(self, pool, index, until):
        choices = [r for r in pool if self.busy.get(r, -1) < index]
        if not choices:
            return None
        register = self.rng.choice(choices)
        self.busy[register] = until
        return register

    def filler_source(self, bundle):
        choices = [r for r in HAZARD_FILLER + HAZARD_MOTIF + HAZARD_ADDRESS + ["x0"] if bundle.can_read(r)]
        return self.rng.choice(choices)

    def filler_dest(self, bundle):
        choices = [r for r in HAZARD_FILLER if bundle.can_write(r)]
        return self.rng.choice(choices) if choices else "x0"

    # Producers

    def place_producer(self, bundle, slot, rd, address, jump_label=None):
        """A value for rd in slot: ALU, load, multiply or accumulator read."""
        if jump_label:
            if slot in self.mem_slots and self.rng.random() < 0.5:
                offset = 4 * (HAZARD_POINTERS + len(self.jumps))
                self.jumps.append(jump_label)
                bundle.place(slot, f"lw {rd}, {offset}({HAZARD_TABLE})", (HAZARD_TABLE,), (rd,))
                self.count("jump_target_load")
                return None
            label = self.new_label()
            bundle.labels.setdefault(slot, []).append(label)
            bundle.place(slot, f"auipc {rd}, 0", (), (rd,))
            self.count("jump_target_auipc")
            return label
        if address:
            if slot in self.mem_slots and self.rng.random() < 0.5:
                offset = 4 * self.rng.randrange(HAZARD_POINTERS)
                bundle.place(slot, f"lw {rd}, {offset}({HAZARD_TABLE})", (HAZARD_TABLE,), (rd,))
                self.count("address_load")
            else:
                bundle.place(slot, f"addi {rd}, {BASE}, {4 * self.rng.randrange(48)}", (BASE,), (rd,))
                self.count("address_alu")
            return None
        kinds = ["alu", "dsp"]
        if slot in self.mem_slots:
            kinds.append("load")
        if slot in self.mul_slots:
            kinds += ["mul", "accrd"]
        kind = self.rng.choice(kinds)
        if kind == "load":
            op, size = self.rng.choice(list(LOADS.items()))
            bundle.place(slot, f"{op} {rd}, {self.rng.randrange(0, WINDOW_BYTES, size)}({BASE})", (BASE,), (rd,))
        elif kind == "mul":
            rs1, rs2 = self.filler_source(bundle), self.filler_source(bundle)
            op = self.rng.choice(MUL_RR + DSP_MULQ)
            bundle.place(slot, f"{op} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        elif kind == "accrd":
            accs = [a for a in ACCS if self.acc_busy.get(a, -1) < self.index and self.acc_free(bundle, a)]
            if not accs:
                kind = "alu"
            else:
                acc = self.rng.choice(accs)
                bundle.place(slot, f"accrdl {rd}, {acc}", (acc,), (rd,))
        if kind == "dsp":
            rs1, rs2 = self.filler_source(bundle), self.filler_source(bundle)
            bundle.place(slot, f"{self.rng.choice(DSP_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        elif kind == "alu":
            rs1, rs2 = self.filler_source(bundle), self.filler_source(bundle)
            op = self.rng.choice(ALU_RR)
            bundle.place(slot, f"{op} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        self.count(f"producer_{kind}")
        return None

    # Consumers

    def consumer_kind(self, slot, operand):
        kinds = ["alu"]
        if slot == self.last and self.slots > 1:
            kinds += ["branch", "branch", "jalr"] if operand == "rs1" else ["branch", "branch"]
        if slot in self.mem_slots:
            kinds += ["address", "address"] if operand == "rs1" else ["store_data"]
        if slot in self.mul_slots:
            kinds += ["mul", "mac"]
        return self.rng.choice(kinds)

    def place_consumer(self, bundle, slot, operand, rd, kind, index):
        other = self.filler_source(bundle)
        pair = (rd, other) if operand == "rs1" else (other, rd)
        if kind == "alu":
            op = self.rng.choice(ALU_RR + DSP_RR) if self.rng.random() < 0.3 else self.rng.choice(ALU_RR)
            dest = self.filler_dest(bundle)
            bundle.place(slot, f"{op} {dest}, {pair[0]}, {pair[1]}", pair, (dest,))
        elif kind == "branch":
            label = self.new_label()
            self.follow.setdefault(index + 2, []).append(label)
            bundle.place(slot, f"{self.rng.choice(BRANCHES)} {pair[0]}, {pair[1]}, {label}", pair, ())
        elif kind == "store_data":
            op, size = self.rng.choice(list(STORES.items()))
            bundle.place(slot, f"{op} {rd}, {self.rng.randrange(0, WINDOW_BYTES, size)}({BASE})", (rd, BASE), ())
        elif kind == "address":
            op, size = self.rng.choice(list(LOADS.items()) + list(STORES.items()))
            offset = self.rng.randrange(0, 64, size)
            if op in STORES:
                data = self.filler_source(bundle)
                bundle.place(slot, f"{op} {data}, {offset}({rd})", (data, rd), ())
            else:
                dest = self.filler_dest(bundle)
                bundle.place(slot, f"{op} {dest}, {offset}({rd})", (rd,), (dest,))
        elif kind == "mul":
            op = self.rng.choice(MUL_RR + DSP_MULQ)
            dest = self.filler_dest(bundle)
            bundle.place(slot, f"{op} {dest}, {pair[0]}, {pair[1]}", pair, (dest,))
        elif kind == "mac":
            accs = [a for a in ACCS if self.acc_busy.get(a, -1) < self.index and self.acc_free(bundle, a)]
            if not accs:
                dest = self.filler_dest(bundle)
                bundle.place(slot, f"add {dest}, {pair[0]}, {pair[1]}", pair, (dest,))
                kind = "alu"
            else:
                acc = self.rng.choice(accs)
                bundle.place(slot, f"{self.rng.choice(ACC_MAC)} {acc}, {pair[0]}, {pair[1]}", pair + (acc,), (acc,))
        self.count(f"consumer_{kind}")

    # Motifs

    def start_motif(self, combo, index):
        kind, producer, consumer, operand, distance = combo
        bundle = self.bundle_at(index)
        target = self.bundle_at(index + distance)
        if not bundle.free(producer) or not target.free(consumer) or bundle.filler_only or target.filler_only:
            return False
        if kind == "acc":
            accs = [a for a in ACCS if self.acc_busy.get(a, -1) < index and self.acc_free(bundle, a)
                    and self.acc_free(target, a)]
            if not accs:
                return False
            acc = self.rng.choice(accs)
            self.acc_busy[acc] = index + distance
            rs1, rs2 = self.filler_source(bundle), self.filler_source(bundle)
            choice = self.rng.random()
            if choice < 0.7:
                bundle.place(producer, f"{self.rng.choice(ACC_MAC)} {acc}, {rs1}, {rs2}", (rs1, rs2, acc), (acc,))
            elif choice < 0.9:
                bundle.place(producer, f"accwr {acc}, {rs1}, {rs2}", (rs1, rs2), (acc,))
            else:
                bundle.place(producer, f"accclr {acc}", (), (acc,))
            rs1, rs2 = self.filler_source(target), self.filler_source(target)
            if self.rng.random() < 0.7:
                target.place(consumer, f"{self.rng.choice(ACC_MAC)} {acc}, {rs1}, {rs2}", (rs1, rs2, acc), (acc,))
                self.count("consumer_mac_acc")
            else:
                dest = self.filler_dest(target)
                target.place(consumer, f"accrd {dest}, {acc}, {self.rng.randint(0, 40)}", (acc,), (dest,))
                self.count("consumer_accrd")
            bundle.motif = target.motif = True
            self.count(f"motif_acc_d{distance}")
            return True
        if kind == "double":
            second = consumer
            slot = self.rng.choice([s for s in range(self.slots) if s != producer or self.slots == 1])
            if not bundle.free(second):
                return False
            rd = self.free_register(HAZARD_MOTIF, index, index + distance)
            if rd is None or not bundle.can_write(rd) or not target.can_read(rd) or not target.free(slot):
                return False
            # Neither writer may read rd, which the other one writes
            bundle.writes.add(rd)
            self.place_producer(bundle, producer, rd, False)
            self.place_producer(bundle, second, rd, False)
            reader = self.consumer_kind(slot, "rs1")
            if reader in ("address", "jalr", "branch"):
                reader = "alu"
            self.place_consumer(target, slot, "rs1", rd, reader, index + distance)
            bundle.motif = target.motif = True
            self.count("motif_double")
            return True
        consumer_kind = self.consumer_kind(consumer, operand)
        if consumer_kind in ("branch", "jalr"):
            after = self.bundle_at(index + distance + 1)
            if after.motif:
                consumer_kind = "alu"
        pool = HAZARD_ADDRESS if consumer_kind == "address" else HAZARD_MOTIF
        rd = self.free_register(pool, index, index + distance)
        if rd is None:
            return False
        if not bundle.can_write(rd) or not target.can_read(rd):
            self.busy[rd] = index - 1
            return False
        if consumer_kind == "jalr":
            label = f".Lhz_jump{index + distance}"
            base = self.place_producer(bundle, producer, rd, False, jump_label=label)
            offset = (distance + 2) * 4 * self.slots - 4 * producer if base else 0
            target.place(consumer, f"jalr x0, {offset}({rd})", (rd,), ())
            self.follow.setdefault(index + distance + 2, []).append(label)
            self.bundle_at(index + distance + 1).filler_only = True
            self.bundle_at(index + distance + 2)
            self.count("consumer_jalr")
        else:
            self.place_producer(bundle, producer, rd, consumer_kind == "address")
            self.place_consumer(target, consumer, operand, rd, consumer_kind, index + distance)
            if consumer_kind == "branch":
                self.bundle_at(index + distance + 1).filler_only = True
                self.bundle_at(index + distance + 2)
        bundle.motif = target.motif = True
        self.count(f"motif_gpr_d{distance}")
        return True

    # Holds

    def holds(self, bundle, index):
        """Divides, bank conflicts, partial overlaps and store bursts in the free slots."""
        free_mem = [s for s in self.mem_slots if bundle.free(s)]
        if self.burst:
            for slot in free_mem:
                op, size = self.rng.choice([("sb", 1), ("sh", 2), ("sb", 1)])
                data = self.filler_source(bundle)
                bundle.place(slot, f"{op} {data}, {self.rng.randrange(0, WINDOW_BYTES, size)}({BASE})", (data, BASE), ())
                self.count("burst_store")
            self.burst -= 1
            return
        choice = self.rng.random()
        free_mul = [s for s in self.mul_slots if bundle.free(s)]
        if choice < 0.25 and free_mul:
            slot = self.rng.choice(free_mul)
            rd = self.filler_dest(bundle)
            rs1, rs2 = self.filler_source(bundle), self.filler_source(bundle)
            bundle.place(slot, f"{self.rng.choice(DIV_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
            self.count(f"hold_divide_slot{slot}")
        elif choice < 0.35 and len(free_mem) > 1:
            word = self.rng.randrange(0, WINDOW_BYTES - 32, 4)
            first, second = self.filler_dest(bundle), None
            bundle.place(0, f"lw {first}, {word}({BASE})", (BASE,), (first,))
            second = self.filler_dest(bundle)
            bundle.place(1, f"lw {second}, {word + 32}({BASE})", (BASE,), (second,))
            self.count("hold_bank_conflict")
        elif choice < 0.45 and free_mem and 0 in free_mem:
            word = self.rng.randrange(0, WINDOW_BYTES, 4)
            data = self.filler_source(bundle)
            bundle.place(0, f"sb {data}, {word + self.rng.randrange(4)}({BASE})", (data, BASE), ())
            after = self.bundle_at(index + 1)
            if after.free(0) and not after.filler_only:
                rd = self.filler_dest(after)
                after.place(0, f"lw {rd}, {word}({BASE})", (BASE,), (rd,))
                self.count("hold_partial_overlap")
        elif choice < 0.5:
            self.burst = self.rng.randint(4, 10)
            self.count("hold_store_burst")

    def split_chain(self, index):
        """MACs into one accumulator in alternate halves, so the links fall in split groups."""
        acc = self.rng.choice(ACCS)
        if self.acc_busy.get(acc, -1) >= index:
            return
        length = self.rng.randint(3, 6)
        halves = [s for s in self.mul_slots if s < self.slots]
        placed = 0
        for step in range(length):
            bundle = self.bundle_at(index + step)
            slots = [s for s in halves if bundle.free(s) and ((s >= self.slots // 2) == (step % 2 == 1))]
            slots = slots or [s for s in halves if bundle.free(s)]
            if not slots or not self.acc_free(bundle, acc):
                break
            rs1, rs2 = self.filler_source(bundle), self.filler_source(bundle)
            bundle.place(self.rng.choice(slots), f"{self.rng.choice(ACC_MAC)} {acc}, {rs1}, {rs2}", (rs1, rs2, acc), (acc,))
            placed += 1
        self.acc_busy[acc] = index + placed
        self.count("mac_chain")

    def filler(self, bundle, density):
        for slot in range(self.slots):
            if not bundle.free(slot) or self.rng.random() > density:
                continue
            rd = self.filler_dest(bundle)
            rs1, rs2 = self.filler_source(bundle), self.filler_source(bundle)
            if self.upper_pool and self.rng.random() < 0.15:
                rd = self.rng.choice([r for r in self.upper_pool if bundle.can_write(r)])
                bundle.place(slot, f"{self.rng.choice(DSP_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
            elif self.rng.random() < 0.7:
                bundle.place(slot, f"{self.rng.choice(ALU_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
            else:
                bundle.place(slot, f"addi {rd}, {rs1}, {self.rng.randint(-2048, 2047)}", (rs1,), (rd,))
            self.count("filler")

    def body(self):
        queue = list(self.combos)
        self.index = 0
        while queue or any(index >= self.index for index in self.future):
            index = self.index
            bundle = self.bundle_at(index)
            if not bundle.filler_only:
                self.holds(bundle, index)
                started = 0
                for combo in list(queue):
                    if started >= 3:
                        break
                    if self.start_motif(combo, index):
                        queue.remove(combo)
                        started += 1
                if self.rng.random() < 0.08:
                    self.split_chain(index)
            self.filler(bundle, self.rng.choice([0.3, 0.6, 1.0]))
            bundle.labels.setdefault(0, []).extend(self.follow.pop(index, []))
            self.flush(bundle)
            del self.future[index]
            self.index += 1
            if not queue and index > max(self.future, default=index):
                break

    def program(self):
        self.emit("  la32 x8, rand_window")
        self.emit(f"  la32 {HAZARD_TABLE}, hazard_table")
        self.emit(f"  op1 addi {COUNT}, x0, 2")
        registers = HAZARD_MOTIF + HAZARD_FILLER
        for group in range(0, len(registers), self.slots):
            chunk = registers[group:group + self.slots]
            self.emit("  bundle")
            for register in chunk:
                self.emit(f"  lui {register}, 0x{self.rng.randint(0, 0xFFFFF):x}")
            self.emit("  endb")
        for register in HAZARD_ADDRESS:
            self.emit(f"  op1 addi {register}, x8, {4 * self.rng.randrange(48)}")
        for register in self.upper_pool:
            self.emit(f"  op1 mov {register}, {self.rng.choice(HAZARD_FILLER)}")
        for acc in ACCS:
            self.emit(f"  op1 accwr {acc}, {self.rng.choice(HAZARD_FILLER)}, {self.rng.choice(HAZARD_MOTIF)}")

        # Two passes, the second with other values, so branches meet a trained BTB
        self.emit(".Lhazard_pass:")
        self.body()
        self.emit(f"  op1 addi {COUNT}, {COUNT}, -1")
        for register in HAZARD_FILLER:
            self.emit(f"  op1 xori {register}, {register}, {self.rng.randint(1, 2047)}")
        self.emit(f"  opl beq {COUNT}, x0, .Lhazard_done")
        self.emit("  opl j .Lhazard_pass")
        self.emit(".Lhazard_done:")
        self.emit("  test_pass")

    def text(self):
        self.program()
        words = [self.rng.getrandbits(32) for _ in range(WINDOW_BYTES // 4 + 16)]
        out = [
            f"/* Dense-hazard program, {self.build} build, seed {self.seed} */",
            "",
            '#include "bundle.h"',
            "",
            "  .data",
            "  .balign 16",
            "rand_window:",
        ]
        for start in range(0, len(words), 4):
            out.append("  .word " + ", ".join(f"0x{w:08x}" for w in words[start:start + 4]))
        out += ["", "  .balign 4", "hazard_table:"]
        out += [f"  .word rand_window + {4 * self.rng.randrange(48)}" for _ in range(HAZARD_POINTERS)]
        out += [f"  .word {label}" for label in self.jumps]
        out += ["", "  .text", "  .globl test_main", "test_main:"]
        out += self.lines
        return "\n".join(out) + "\n"


# Pipeline programs: last writers, bypass across holds, accumulator edges, JALR, CSR and window
# writes, and divides in both halves of split bundles

PIPE_MOTIF = [f"x{n}" for n in (1, 3, 4, 5, 6, 10, 11, 12, 13, 14, 15, 16, 17)]
PIPE_FILLER = [f"x{n}" for n in (2, 24, 25, 28, 29)]
PIPE_EDGE = ["x20", "x21", "x22", "x23"]
PIPE_UPSET = "x7"
PIPE_PARITY = "x18"
PIPE_ONE = "x19"
PIPE_TABLE = "x26"
PIPE_WINDOW = "x27"
PIPE_PASSES = 3

# Motifs and their weights, which --motifs can narrow
PIPE_MOTIFS = [
    ("writers", 5), ("acc_writers", 1), ("held", 5), ("chain", 2), ("jalr", 2), ("branch", 1),
    ("csr", 1), ("window", 1), ("divides", 2), ("upset", 1),
]
PIPE_POINTERS = 48
PIPE_EDGE_WORDS = [
    0x00000000, 0x00000001, 0xffffffff, 0x7fffffff, 0x80000000, 0x80000001, 0x00008000,
    0xffff8000, 0x00007fff, 0x00004000, 0xffffc000, 0xffffbfff, 0x40000000, 0xc0000000,
    0x0000ffff, 0x00010000, 0x3fffffff, 0xfffffffe, 0x00018000, 0x7fff8000,
]
ACCRD_SHIFTS = [0, 1, 15, 16, 31, 32, 33, 62, 63]
LRW_BASE = 0x00200000


class PipelineGenerator(Generator):
    """Overlapping motifs aimed at the last-writer marks, one-hot bypass, holds and branch parts."""

    def __init__(self, build, seed, bundles, motifs=None):
        super().__init__(build, seed, False, bundles, True)
        self.rng = random.Random(f"{build}-{seed}-pipeline")
        self.motifs = motifs
        self.half = self.slots // 2
        self.paired = build in PHASE_ENTRIES
        self.upper_pool = [f"x{n}" for n in range(32, self.num_regs)]
        self.future = {}
        self.busy = {}
        self.acc_busy = {}
        self.jumps = []
        self.labels_at = {}

        # The first four edge words are the edge registers: -1, the largest, the smallest and one more
        extra = [self.rng.getrandbits(32) for _ in range(4)]
        self.edge_words = [0xffffffff, 0x7fffffff, 0x80000000, self.rng.choice(PIPE_EDGE_WORDS)] + PIPE_EDGE_WORDS + extra
        self.jump_base = 4 * (PIPE_POINTERS + len(self.edge_words))

    # Bundles ahead of the current one

    def bundle_at(self, index):
        if index not in self.future:
            bundle = Bundle(self.slots)
            bundle.filler_only = False
            bundle.motif = False
            self.future[index] = bundle
        return self.future[index]

    def open_window(self, first, last):
        """True when bundles first to last may take motif operations."""
        return all(not self.bundle_at(index).filler_only for index in range(first, last + 1))

    def quiet(self, first, last):
        """Mark bundles that a jump skips or enters in the middle, which must hold no motif."""
        if any(self.bundle_at(index).motif for index in range(first, last + 1)):
            return False
        for index in range(first, last + 1):
            self.bundle_at(index).filler_only = True
        return True

    def take(self, pool, index, until):
        choices = [r for r in pool if self.busy.get(r, -1) < index]
        if not choices:
            return None
        register = self.rng.choice(choices)
        self.busy[register] = until
        return register

    def take_acc(self, index, until):
        choices = [a for a in ACCS if self.acc_busy.get(a, -1) < index]
        if not choices:
            return None
        acc = self.rng.choice(choices)
        self.acc_busy[acc] = until
        return acc

    def label_at(self, index, slot):
        self.bundle_at(index)
        label = self.new_label()
        self.labels_at.setdefault(index, []).append((slot, label))
        return label

    def readable(self, bundle, avoid=(), wide=False):
        pool = PIPE_FILLER + PIPE_MOTIF + PIPE_EDGE + [PIPE_ONE, PIPE_PARITY, BASE, "x0"]
        if wide:
            pool = pool + self.upper_pool
        return [r for r in pool if bundle.can_read(r) and r not in avoid]

    def operand(self, bundle, avoid=(), wide=False, edge=0.4):
        edges = [r for r in PIPE_EDGE + ["x0"] if bundle.can_read(r) and r not in avoid]
        if edges and self.rng.random() < edge:
            return self.rng.choice(edges)
        return self.rng.choice(self.readable(bundle, avoid, wide))

    def filler_dest(self, bundle):
        choices = [r for r in PIPE_FILLER if bundle.can_write(r)]
        return self.rng.choice(choices) if choices else "x0"

    def free_slots(self, bundle, slots=None):
        return [s for s in (range(self.slots) if slots is None else slots) if bundle.free(s)]

    @staticmethod
    def wide(register):
        return int(register[1:]) >= 32

    # Producers of a register

    def produce(self, bundle, slot, rd, avoid=(), address=False, kinds=None):
        """Write rd from slot with an operation that the slot can run, and return its kind."""
        avoid = set(avoid) | {rd}
        if address:
            options = ["addi", "table"] if slot in self.mem_slots else ["addi"]
            if slot in self.mul_slots:
                options += ["mul", "divu"]
            options.append("mov")
        elif self.wide(rd):
            options = ["dsp", "dsp"]
            if slot in self.mul_slots:
                options += ["mulq", "accrd"]
        else:
            options = ["alu", "alu", "imm", "dsp", "upper"]
            if slot in self.mem_slots:
                options += ["load", "load"]
            if slot in self.mul_slots:
                options += ["mul", "mulq", "accrd", "div"]
            if slot == self.last and self.slots > 1:
                options.append("csr")
        if kinds:
            options = [k for k in options if k in kinds] or options
        kind = self.rng.choice(options)
        offset = 4 * self.rng.randrange(48)
        if kind == "addi":
            bundle.place(slot, f"addi {rd}, {BASE}, {offset}", (BASE,), (rd,))
        elif kind == "table":
            bundle.place(slot, f"lw {rd}, {4 * self.rng.randrange(PIPE_POINTERS)}({PIPE_TABLE})", (PIPE_TABLE,), (rd,))
        elif kind == "mul" and address:
            bundle.place(slot, f"mul {rd}, {BASE}, {PIPE_ONE}", (BASE, PIPE_ONE), (rd,))
        elif kind == "divu":
            bundle.place(slot, f"divu {rd}, {BASE}, {PIPE_ONE}", (BASE, PIPE_ONE), (rd,))
        elif kind == "mov":
            bundle.place(slot, f"mov {rd}, {BASE}", (BASE,), (rd,))
        elif kind == "alu":
            rs1, rs2 = self.operand(bundle, avoid), self.operand(bundle, avoid)
            bundle.place(slot, f"{self.rng.choice(ALU_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        elif kind == "imm":
            rs1 = self.operand(bundle, avoid)
            if self.rng.random() < 0.6:
                text = f"{self.rng.choice(ALU_RI)} {rd}, {rs1}, {self.rng.randint(-2048, 2047)}"
            else:
                text = f"{self.rng.choice(SHIFT_RI)} {rd}, {rs1}, {self.rng.randint(0, 31)}"
            bundle.place(slot, text, (rs1,), (rd,))
        elif kind == "upper":
            if self.rng.random() < 0.5:
                bundle.place(slot, f"lui {rd}, 0x{self.rng.getrandbits(20):x}", (), (rd,))
            else:
                bundle.place(slot, f"auipc {rd}, 0x{self.rng.getrandbits(8):x}", (), (rd,))
        elif kind == "dsp":
            wide = bool(self.upper_pool)
            rs1, rs2 = self.operand(bundle, avoid, wide), self.operand(bundle, avoid, wide)
            choice = self.rng.random()
            if choice < 0.5:
                text, reads = f"{self.rng.choice(DSP_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2)
            elif choice < 0.8:
                text, reads = f"{self.rng.choice(DSP_R)} {rd}, {rs1}", (rs1,)
            else:
                text, reads = f"{self.rng.choice(DSP_RI)} {rd}, {rs1}, {self.rng.randint(0, 31)}", (rs1,)
            bundle.place(slot, text, reads, (rd,))
        elif kind == "load":
            op, size = self.rng.choice(list(LOADS.items()))
            bundle.place(slot, f"{op} {rd}, {self.rng.randrange(0, WINDOW_BYTES, size)}({BASE})", (BASE,), (rd,))
        elif kind in ("mul", "mulq"):
            wide = self.wide(rd) or kind == "mulq"
            rs1, rs2 = self.operand(bundle, avoid, wide, 0.7), self.operand(bundle, avoid, wide, 0.7)
            if kind == "mul" and not self.wide(rs1) and not self.wide(rs2):
                op = self.rng.choice(MUL_RR)
            else:
                op, kind = self.rng.choice(DSP_MULQ), "mulq"
            bundle.place(slot, f"{op} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        elif kind == "div":
            rs1, rs2 = self.operand(bundle, avoid, False, 0.5), self.operand(bundle, avoid, False, 0.5)
            bundle.place(slot, f"{self.rng.choice(DIV_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        elif kind == "accrd":
            accs = [a for a in ACCS if bundle.can_read(a)]
            acc = self.rng.choice(accs)
            choice = self.rng.random()
            if choice < 0.6:
                text = f"accrd {rd}, {acc}, {self.rng.choice(ACCRD_SHIFTS + [self.rng.randint(0, 63)])}"
            else:
                text = f"{'accrdl' if choice < 0.8 else 'accrdh'} {rd}, {acc}"
            bundle.place(slot, text, (acc,), (rd,))
        elif kind == "csr":
            if self.rng.random() < 0.5:
                bundle.place(slot, f"csrr {rd}, minstret", (), (rd,))
            else:
                source = self.operand(bundle, avoid)
                bundle.place(slot, f"csrrw {rd}, mscratch, {source}", (source,), (rd,))
        self.count(f"producer_{kind}")
        return kind

    # Consumers of a register

    def consume(self, bundle, slot, register, address=False, index=None):
        """Read register in slot, as rs1 or rs2 of whatever the slot can run."""
        wide = self.wide(register)
        if address:
            options = ["address"] if slot in self.mem_slots else []
            options += ["alu"] if not wide else []
        elif wide:
            options = ["dsp"]
            if slot in self.mul_slots:
                options += ["mulq", "mac", "accwr"]
        else:
            options = ["alu", "alu", "dsp", "imm"]
            if slot in self.mem_slots:
                options += ["store"]
            if slot in self.mul_slots:
                options += ["mul", "mac", "div", "accwr"]
            if slot == self.last and self.slots > 1 and index is not None:
                options += ["branch", "branch"]
        if slot in self.mul_slots:
            accs = [a for a in ACCS if self.acc_busy.get(a, -1) < self.index and bundle.acc_ok(a)]
            if not accs:
                options = [k for k in options if k not in ("mac", "accwr")] or ["dsp"]
        if not options:
            return None
        kind = self.rng.choice(options)
        other = self.operand(bundle, (), wide)
        pair = (register, other) if self.rng.random() < 0.5 else (other, register)
        if kind in ("alu", "dsp", "mul", "mulq", "div") and self.wide(pair[0]) + self.wide(pair[1]) and kind != "dsp":
            kind = "mulq" if slot in self.mul_slots else "dsp"
        if kind == "address":
            op, size = self.rng.choice(list(LOADS.items()) + list(STORES.items()))
            offset = self.rng.randrange(0, 64, size)
            if op in STORES:
                data = self.operand(bundle)
                bundle.place(slot, f"{op} {data}, {offset}({register})", (data, register), ())
            else:
                dest = self.filler_dest(bundle)
                bundle.place(slot, f"{op} {dest}, {offset}({register})", (register,), (dest,))
        elif kind == "alu":
            if self.wide(other):
                other = "x0"
                pair = (register, other)
            dest = self.filler_dest(bundle)
            bundle.place(slot, f"{self.rng.choice(ALU_RR)} {dest}, {pair[0]}, {pair[1]}", pair, (dest,))
        elif kind == "imm":
            dest = self.filler_dest(bundle)
            bundle.place(slot, f"{self.rng.choice(ALU_RI)} {dest}, {register}, {self.rng.randint(-2048, 2047)}",
                         (register,), (dest,))
        elif kind == "dsp":
            dest = self.filler_dest(bundle)
            bundle.place(slot, f"{self.rng.choice(DSP_RR)} {dest}, {pair[0]}, {pair[1]}", pair, (dest,))
        elif kind == "store":
            op, size = self.rng.choice(list(STORES.items()))
            bundle.place(slot, f"{op} {register}, {self.rng.randrange(0, WINDOW_BYTES, size)}({BASE})",
                         (register, BASE), ())
        elif kind in ("mul", "mulq", "div"):
            dest = self.filler_dest(bundle)
            op = {"mul": MUL_RR, "mulq": DSP_MULQ, "div": DIV_RR}[kind]
            bundle.place(slot, f"{self.rng.choice(op)} {dest}, {pair[0]}, {pair[1]}", pair, (dest,))
        elif kind in ("mac", "accwr"):
            accs = [a for a in ACCS if self.acc_busy.get(a, -1) < self.index and bundle.acc_ok(a)]
            acc = self.rng.choice(accs)
            if kind == "mac":
                bundle.place(slot, f"{self.rng.choice(ACC_MAC)} {acc}, {pair[0]}, {pair[1]}", pair + (acc,), (acc,))
            else:
                bundle.place(slot, f"accwr {acc}, {pair[0]}, {pair[1]}", pair, (acc,))
        elif kind == "branch":
            after = index + 2
            if not self.quiet(index + 1, index + 1):
                dest = self.filler_dest(bundle)
                bundle.place(slot, f"add {dest}, {pair[0]}, {pair[1]}", pair, (dest,))
                kind = "alu"
            else:
                target_slot = self.rng.randrange(self.slots) if self.rng.random() < 0.25 else 0
                if target_slot and not self.quiet(after, after):
                    target_slot = 0
                label = self.label_at(after, target_slot)
                bundle.place(slot, f"{self.rng.choice(BRANCHES)} {pair[0]}, {pair[1]}, {label}", pair, ())
        self.count(f"consumer_{kind}")
        return kind

    # Holds placed between a producer and its consumer

    def hold(self, index, kind=None):
        bundle = self.bundle_at(index)
        if bundle.filler_only:
            return None
        kinds = ["bank", "overlap", "burst", "window"]
        if self.free_slots(bundle, self.mul_slots):
            kinds += ["divide", "divide"]
        kind = kind or self.rng.choice(kinds)
        mem = self.free_slots(bundle, self.mem_slots)
        if kind == "divide":
            slots = self.free_slots(bundle, self.mul_slots)
            if not slots:
                return None
            rs1, rs2 = self.operand(bundle, (), False, 0.5), self.operand(bundle, (), False, 0.5)
            rd = self.filler_dest(bundle)
            bundle.place(self.rng.choice(slots), f"{self.rng.choice(DIV_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        elif kind == "bank" and len(mem) > 1:
            word = self.rng.randrange(0, WINDOW_BYTES - 32, 4)
            first = self.filler_dest(bundle)
            bundle.place(0, f"lw {first}, {word}({BASE})", (BASE,), (first,))
            second = self.filler_dest(bundle)
            bundle.place(1, f"lw {second}, {word + 32}({BASE})", (BASE,), (second,))
        elif kind in ("overlap", "bank") and 0 in mem:
            # A byte store and a word load of one word in the next bundle wait for the drain
            after = self.bundle_at(index + 1)
            if after.filler_only or not after.free(0):
                return None
            word = self.rng.randrange(0, WINDOW_BYTES, 4)
            data = self.operand(bundle)
            bundle.place(0, f"sb {data}, {word + self.rng.randrange(4)}({BASE})", (data, BASE), ())
            rd = self.filler_dest(after)
            after.place(0, f"lw {rd}, {word}({BASE})", (BASE,), (rd,))
            kind = "overlap"
        elif kind == "burst":
            for step in range(self.rng.randint(2, 5)):
                target = self.bundle_at(index + step)
                if target.filler_only:
                    break
                for slot in self.free_slots(target, self.mem_slots):
                    op, size = self.rng.choice([("sb", 1), ("sh", 2), ("sb", 1), ("sw", 4)])
                    data = self.operand(target)
                    target.place(slot, f"{op} {data}, {self.rng.randrange(0, WINDOW_BYTES, size)}({BASE})",
                                 (data, BASE), ())
        elif kind == "window" and mem:
            rd = self.filler_dest(bundle)
            offset = self.rng.choice([0, 4])
            bundle.place(mem[0], f"lw {rd}, {offset}({PIPE_WINDOW})", (PIPE_WINDOW,), (rd,))
        else:
            return None
        self.count(f"hold_{kind}")
        return kind

    # Motifs

    def motif_writers(self, index):
        """Several slots of one bundle write one register, read 1 to 4 bundles later."""
        distance = self.rng.randint(1, 4)
        address = self.rng.random() < 0.25
        pool = PIPE_MOTIF + (self.upper_pool if not address and self.rng.random() < 0.3 else [])
        if not self.open_window(index, index + distance):
            return False
        bundle, target = self.bundle_at(index), self.bundle_at(index + distance)
        slots = self.free_slots(bundle)
        if len(slots) < 2:
            return False
        rd = self.take(pool, index, index + distance)
        if rd is None:
            return False
        if not bundle.can_write(rd) or not target.can_read(rd):
            self.busy[rd] = index - 1
            return False
        writers = sorted(self.rng.sample(slots, self.rng.randint(2, min(4, len(slots)))))
        inside = not bundle.motif and self.rng.random() < 0.3
        bundle.writes.add(rd)
        for slot in writers:
            self.produce(bundle, slot, rd, address=address)

        # Enter the bundle between two writers, so that only the issued ones count
        before = self.bundle_at(index - 1)
        if inside and before.free(self.last) and not before.filler_only:
            entry = self.rng.randint(writers[0] + 1, writers[-1])
            label = self.label_at(index, entry)
            before.place(self.last, f"jal x0, {label}" if self.rng.random() < 0.5 else f"beq x0, x0, {label}")
            bundle.filler_only = True
            self.count("writers_entered_inside")

        consumers = self.free_slots(target)
        if address:
            consumers = self.free_slots(target, self.mem_slots) or consumers
        if consumers:
            slot = self.rng.choice(consumers)
            self.consume(target, slot, rd, address=address, index=index + distance)
        bundle.motif = target.motif = True
        self.count(f"writers_{len(writers)}_d{distance}")
        return True

    def motif_acc_writers(self, index):
        """Two accumulator writers in one bundle, read by a MAC or an ACCRD later."""
        slots = [s for s in self.mul_slots if s < self.slots]
        distance = self.rng.randint(1, 3)
        if len(slots) < 2 or not self.open_window(index, index + distance):
            return False
        bundle, target = self.bundle_at(index), self.bundle_at(index + distance)
        free = self.free_slots(bundle, slots)
        if len(free) < 2:
            return False
        acc = self.take_acc(index, index + distance)
        if acc is None or not bundle.can_write(acc) or not target.can_read(acc):
            return False
        for slot in sorted(self.rng.sample(free, 2)):
            if self.rng.random() < 0.8:
                low, high = self.operand(bundle, (), True, 0.8), self.operand(bundle, (), True, 0.8)
                bundle.place(slot, f"accwr {acc}, {low}, {high}", (low, high), (acc,))
            else:
                bundle.place(slot, f"accclr {acc}", (), (acc,))
        free = self.free_slots(target, slots)
        if free and target.acc_ok(acc):
            slot = self.rng.choice(free)
            if self.rng.random() < 0.5:
                rs1, rs2 = self.operand(target, (), True, 0.8), self.operand(target, (), True, 0.8)
                target.place(slot, f"{self.rng.choice(ACC_MAC)} {acc}, {rs1}, {rs2}", (rs1, rs2, acc), (acc,))
            else:
                dest = self.filler_dest(target)
                target.place(slot, f"accrd {dest}, {acc}, {self.rng.choice(ACCRD_SHIFTS)}", (acc,), (dest,))
        bundle.motif = target.motif = True
        self.count("acc_writers")
        return True

    def motif_held(self, index):
        """A producer and its consumer with a divide, bank, drain or window hold between them."""
        distance = self.rng.randint(1, 5)
        address = self.rng.random() < 0.25
        if not self.open_window(index, index + distance):
            return False
        bundle, target = self.bundle_at(index), self.bundle_at(index + distance)
        slots, consumers = self.free_slots(bundle), self.free_slots(target)
        if not slots or not consumers:
            return False
        rd = self.take(PIPE_MOTIF, index, index + distance)
        if rd is None:
            return False
        if not bundle.can_write(rd) or not target.can_read(rd):
            self.busy[rd] = index - 1
            return False
        slot = self.rng.choice(slots)
        kinds = ["div", "load", "mul", "accrd"] if self.rng.random() < 0.5 else None
        self.produce(bundle, slot, rd, address=address, kinds=kinds)
        self.hold(self.rng.randint(index, index + distance))
        consumers = self.free_slots(target)
        if address:
            consumers = self.free_slots(target, self.mem_slots) or consumers
        if consumers:
            self.consume(target, self.rng.choice(consumers), rd, address=address, index=index + distance)
        bundle.motif = target.motif = True
        self.count(f"held_d{distance}")
        return True

    def motif_chain(self, index):
        """Accumulator chain with edge operands across the halves, and its reads."""
        slots = [s for s in self.mul_slots if s < self.slots]
        length = self.rng.randint(2, 6)
        reads = self.rng.randint(1, 2)
        last = index + length + reads
        if not self.open_window(index, last):
            return False
        acc = self.take_acc(index, last)
        if acc is None:
            return False
        start = self.bundle_at(index)
        free = self.free_slots(start, slots)
        if not free or not start.can_write(acc):
            self.acc_busy[acc] = index - 1
            return False
        low, high = self.operand(start, (), False, 0.9), self.operand(start, (), False, 0.9)
        if self.rng.random() < 0.85:
            start.place(self.rng.choice(free), f"accwr {acc}, {low}, {high}", (low, high), (acc,))
        else:
            start.place(self.rng.choice(free), f"accclr {acc}", (), (acc,))
        start.motif = True
        step = index + 1
        for link in range(length):
            bundle = self.bundle_at(step)
            upper = link % 2 == 1
            free = [s for s in self.free_slots(bundle, slots) if (s >= self.half) == upper] or self.free_slots(bundle, slots)
            if not free or not bundle.acc_ok(acc):
                break
            rs1, rs2 = self.operand(bundle, (), True, 0.8), self.operand(bundle, (), True, 0.8)
            bundle.place(self.rng.choice(free), f"{self.rng.choice(ACC_MAC)} {acc}, {rs1}, {rs2}", (rs1, rs2, acc), (acc,))
            bundle.motif = True
            self.count("chain_link")

            # A multiply beside the chain, read by the next link or by an ALU
            free = self.free_slots(bundle, slots)
            if free and self.rng.random() < 0.3:
                rd = self.take(PIPE_MOTIF, step, step + 1)
                after = self.bundle_at(step + 1)
                if rd and bundle.can_write(rd) and after.can_read(rd):
                    rs1, rs2 = self.operand(bundle, (rd,), True, 0.9), self.operand(bundle, (rd,), True, 0.9)
                    bundle.place(self.rng.choice(free), f"{self.rng.choice(DSP_MULQ)} {rd}, {rs1}, {rs2}",
                                 (rs1, rs2), (rd,))
                    consumers = self.free_slots(after)
                    if consumers and not after.filler_only:
                        self.consume(after, self.rng.choice(consumers), rd)
                    self.count("chain_mulq")
            step += 1 + (self.rng.random() < 0.2)
        for read in range(reads):
            bundle = self.bundle_at(step + read)
            free = self.free_slots(bundle, slots)
            if not free or not bundle.can_read(acc):
                break
            rd = self.take(PIPE_MOTIF + self.upper_pool, step + read, step + read + 1)
            if rd is None or not bundle.can_write(rd):
                rd = self.filler_dest(bundle)
            choice = self.rng.random()
            if choice < 0.6:
                text = f"accrd {rd}, {acc}, {self.rng.choice(ACCRD_SHIFTS)}"
            else:
                text = f"{'accrdl' if choice < 0.8 else 'accrdh'} {rd}, {acc}"
            bundle.place(self.rng.choice(free), text, (acc,), (rd,))
            bundle.motif = True
            after = self.bundle_at(step + read + 1)
            consumers = self.free_slots(after)
            if rd in PIPE_MOTIF + self.upper_pool and consumers and after.can_read(rd) and not after.filler_only:
                self.consume(after, self.rng.choice(consumers), rd)
        self.acc_busy[acc] = step + reads
        self.count(f"chain_{length}")
        return True

    def motif_jalr(self, index):
        """JALR whose target comes from auipc, the table or a unit, predicted or not."""
        distance = self.rng.randint(1, 3)
        land = index + distance + self.rng.randint(1, 2)
        if self.slots == 1 or not self.open_window(index, index + distance):
            return False
        bundle, jump = self.bundle_at(index), self.bundle_at(index + distance)
        if not jump.free(self.last) or not self.quiet(index + distance + 1, land):
            return False
        slots = self.free_slots(bundle)
        if not slots:
            return False
        rd = self.take(PIPE_MOTIF, index, index + distance)
        if rd is None:
            return False
        if not bundle.can_write(rd) or not jump.can_read(rd):
            self.busy[rd] = index - 1
            return False
        entry = self.rng.randrange(self.slots) if self.rng.random() < 0.3 else 0
        kind = self.rng.choice(["auipc", "table", "alternate", "unit"])
        if kind in ("table", "alternate", "unit") and not self.free_slots(bundle, self.mem_slots):
            kind = "auipc"
        offset = 0
        if kind == "auipc":
            slot = self.rng.choice(slots)
            bundle.place(slot, f"auipc {rd}, 0", (), (rd,))
            offset = (land - index) * 4 * self.slots + 4 * entry - 4 * slot
            label = self.label_at(land, entry)
        elif kind == "alternate":
            # The target follows the pass parity, so the BTB mispredicts on every later pass
            first = self.label_at(land, entry)
            other = self.label_at(land - 1, 0) if land - 1 > index + distance else first
            table = self.jump_base + 4 * len(self.jumps)
            self.jumps += [other, first]
            pointer = self.take(PIPE_MOTIF, index - 1, index)
            before = self.bundle_at(index - 1)
            if pointer and before.free(0) and not before.filler_only \
                    and before.can_write(pointer) and bundle.can_read(pointer):
                before.place(0, f"add {pointer}, {PIPE_TABLE}, {PIPE_PARITY}", (PIPE_TABLE, PIPE_PARITY), (pointer,))
                before.motif = True
                slot = self.rng.choice(self.free_slots(bundle, self.mem_slots))
                bundle.place(slot, f"lw {rd}, {table}({pointer})", (pointer,), (rd,))
            else:
                slot = self.rng.choice(self.free_slots(bundle, self.mem_slots))
                bundle.place(slot, f"lw {rd}, {table + 4}({PIPE_TABLE})", (PIPE_TABLE,), (rd,))
            label = first
        else:
            label = self.label_at(land, entry)
            table = self.jump_base + 4 * len(self.jumps)
            self.jumps.append(label)
            slot = self.rng.choice(self.free_slots(bundle, self.mem_slots))
            bundle.place(slot, f"lw {rd}, {table}({PIPE_TABLE})", (PIPE_TABLE,), (rd,))
            if kind == "unit" and distance > 1:
                # Pass the target through a multiply, a divide or a DSP move on its way
                middle = self.bundle_at(index + 1)
                hop = self.take(PIPE_MOTIF, index + 1, index + distance)
                units = self.free_slots(middle, self.mul_slots)
                if hop and middle.can_read(rd) and middle.can_write(hop) and jump.can_read(hop):
                    op = self.rng.choice(["mul", "divu", "mov", "addi"] if units else ["mov", "addi"])
                    unit_slot = self.rng.choice(units) if op in ("mul", "divu") else self.rng.choice(self.free_slots(middle) or [None])
                    if unit_slot is not None:
                        text = {"mul": f"mul {hop}, {rd}, {PIPE_ONE}", "divu": f"divu {hop}, {rd}, {PIPE_ONE}",
                                "mov": f"mov {hop}, {rd}", "addi": f"addi {hop}, {rd}, 0"}[op]
                        middle.place(unit_slot, text, (rd, PIPE_ONE) if op in ("mul", "divu") else (rd,), (hop,))
                        middle.motif = True
                        rd = hop
                        self.count(f"jalr_through_{op}")

        # Misaligned targets trap, offsets of 1 are cleared to the word
        skew = self.rng.choice([0, 0, 0, 1, 2, 3])
        link = self.take(PIPE_MOTIF, index + distance, land) if self.rng.random() < 0.4 else None
        if link and not jump.can_write(link):
            link = None
        jump.place(self.last, f"jalr {link or 'x0'}, {offset + skew}({rd})", (rd,), (link,) if link else ())
        if self.rng.random() < 0.5:
            self.hold(index + distance - 1 if distance > 1 else index)
        if link:
            landing = self.bundle_at(land)
            self.busy[link] = land
            slots = [s for s in self.free_slots(landing) if s >= entry]
            if slots and landing.can_read(link):
                landing.filler_only = False
                self.consume(landing, self.rng.choice(slots), link)
                landing.filler_only = True
        bundle.motif = jump.motif = True
        self.count(f"jalr_{kind}{'_misaligned' if skew >= 2 else ''}")
        return True

    def motif_branch(self, index):
        """Branch on the pass parity or a fresh value behind a held group."""
        if self.slots == 1 or not self.open_window(index, index + 1):
            return False
        held, branch = self.bundle_at(index), self.bundle_at(index + 1)
        if not branch.free(self.last) or not self.quiet(index + 2, index + 2):
            return False
        self.hold(index, self.rng.choice(["divide", "divide", "bank", "overlap", "window"]))
        rs1, rs2 = PIPE_PARITY, "x0"
        free = self.free_slots(held, self.mul_slots)
        if free and self.rng.random() < 0.4:
            rd = self.take(PIPE_MOTIF, index, index + 1)
            if rd and held.can_write(rd) and branch.can_read(rd):
                op = self.rng.choice(["divu", "remu", "mul"])
                held.place(self.rng.choice(free), f"{op} {rd}, {PIPE_PARITY}, {PIPE_ONE}", (PIPE_PARITY, PIPE_ONE), (rd,))
                rs1 = rd
        entry = self.rng.randrange(self.slots) if self.rng.random() < 0.3 else 0
        label = self.label_at(index + 3 if self.quiet(index + 3, index + 3) else index + 2, entry)
        op = self.rng.choice(["beq", "bne"])
        branch.place(self.last, f"{op} {rs1}, {rs2}, {label}", (rs1, rs2), ())
        held.motif = branch.motif = True
        self.count("branch_held")
        return True

    def motif_csr(self, index):
        """CSR write read back at once, and minstret after a split bundle."""
        if self.slots == 1 or not self.open_window(index, index + 2):
            return False
        first, second, third = (self.bundle_at(index + step) for step in range(3))
        if not first.free(self.last) or not second.free(self.last):
            return False
        rd = self.take(PIPE_MOTIF, index, index + 2)
        if rd is None or not second.can_write(rd) or not third.can_read(rd):
            if rd:
                self.busy[rd] = index - 1
            return False
        source = self.operand(first)
        csr = self.rng.choice(["mscratch", "mscratch", "minstret", "mepc", "mtval", "mcause"])
        first.place(self.last, f"csrw {csr}, {source}", (source,), ())
        second.place(self.last, f"csrr {rd}, {csr}", (), (rd,))
        consumers = self.free_slots(third)
        if consumers:
            self.consume(third, self.rng.choice(consumers), rd, index=index + 2)
        first.motif = second.motif = third.motif = True
        self.count(f"csr_{csr}")
        return True

    def motif_window(self, index):
        """Window store read back in the same group, the next bundle and the one after."""
        if not self.open_window(index, index + 2):
            return False
        first = self.bundle_at(index)
        if not first.free(0):
            return False
        if self.paired:
            entry = PHASE_ENTRIES[self.build] - 1
            offset = PH_BASE + PH_STRIDE * entry + self.rng.choice([0, 4, 8])
            source = self.operand(first)
            if offset % 16 == 8:
                # Keep the entry not valid, so no bundle changes its mode
                value = self.take(PIPE_MOTIF, index - 1, index)
                before = self.bundle_at(index - 1)
                if not value or before.filler_only or not before.free(0) or not before.can_write(value):
                    if value:
                        self.busy[value] = index - 2
                    return False
                before.place(0, f"andi {value}, {source}, -2", (source,), (value,))
                before.motif = True
                source = value
            first.place(0, f"sw {source}, {offset}({PIPE_WINDOW})", (source, PIPE_WINDOW), ())
        else:
            # CFG_MODE written back with the value it holds
            value = self.take(PIPE_MOTIF, index - 1, index)
            before = self.bundle_at(index - 1)
            if not value or before.filler_only or not before.free(0) or not before.can_write(value):
                if value:
                    self.busy[value] = index - 2
                return False
            before.place(0, f"lw {value}, 0({PIPE_WINDOW})", (PIPE_WINDOW,), (value,))
            before.motif = True
            offset = 0
            first.place(0, f"sw {value}, 0({PIPE_WINDOW})", (value, PIPE_WINDOW), ())
        readers = [(index, 1)] if 1 in self.mem_slots and first.free(1) else []
        readers += [(index + 1, 0), (index + 2, 0)]
        for where, slot in readers[:self.rng.randint(1, len(readers))]:
            bundle = self.bundle_at(where)
            if bundle.free(slot):
                rd = self.filler_dest(bundle)
                bundle.place(slot, f"lw {rd}, {offset}({PIPE_WINDOW})", (PIPE_WINDOW,), (rd,))
                bundle.motif = True
        first.motif = True
        self.count("window_store")
        return True

    def motif_divides(self, index):
        """Divides in both halves of a bundle, maybe behind a waiting slot-0 load, and their readers."""
        slots = [s for s in self.mul_slots if s < self.slots]
        distance = self.rng.randint(1, 3)
        if not self.open_window(index, index + distance):
            return False
        bundle = self.bundle_at(index)
        lower = [s for s in self.free_slots(bundle, slots) if s < self.half]
        upper = [s for s in self.free_slots(bundle, slots) if s >= self.half]
        picks = []
        if lower:
            picks.append(self.rng.choice(lower))
        if upper:
            picks.append(self.rng.choice(upper))
        rest = [s for s in self.free_slots(bundle, slots) if s not in picks]
        if rest and self.rng.random() < 0.5:
            picks.append(self.rng.choice(rest))
        if not picks:
            return False
        rs1, rs2 = self.operand(bundle, (), False, 0.6), self.operand(bundle, (), False, 0.6)
        results = []
        for slot in sorted(picks):
            rd = self.take(PIPE_MOTIF, index, index + distance)
            if rd is None or not bundle.can_write(rd) or rd in (rs1, rs2):
                continue
            if self.rng.random() < 0.4:
                rs1, rs2 = self.operand(bundle, (rd,), False, 0.6), self.operand(bundle, (rd,), False, 0.6)
            if not bundle.can_read(rs1) or not bundle.can_read(rs2):
                continue
            bundle.place(slot, f"{self.rng.choice(DIV_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
            results.append(rd)
        if not results:
            return False
        # A slot-0 load that waits for the drain of a byte store just before it
        before = self.bundle_at(index - 1)
        if 0 in self.mem_slots and bundle.free(0) and before.free(0) and not before.filler_only \
                and self.rng.random() < 0.5:
            word = self.rng.randrange(0, WINDOW_BYTES, 4)
            data = self.operand(before)
            before.place(0, f"sb {data}, {word + self.rng.randrange(4)}({BASE})", (data, BASE), ())
            rd = self.filler_dest(bundle)
            bundle.place(0, f"lw {rd}, {word}({BASE})", (BASE,), (rd,))
            self.count("divides_behind_drain")
        if self.slots > 1 and bundle.free(self.last) and self.rng.random() < 0.3 and self.quiet(index + 1, index + 1):
            label = self.label_at(index + 2, 0)
            bundle.place(self.last, f"bne {PIPE_PARITY}, x0, {label}", (PIPE_PARITY,), ())
        target = self.bundle_at(index + distance)
        for rd in results:
            consumers = self.free_slots(target)
            if consumers and target.can_read(rd) and not target.filler_only:
                self.consume(target, self.rng.choice(consumers), rd, index=None)
        bundle.motif = target.motif = True
        self.count(f"divides_{len(results)}")
        return True

    def motif_upset(self, index):
        """The marks that arm the testbench's register-file upsets, read by a later split bundle."""
        # The testbench flips the stored word one cycle after the write, so the reader must
        # read the file rather than the bypass: eight bundles leave room for that.
        gap = 8
        if not self.open_window(index, index + gap + 2):
            return False
        if self.busy.get(PIPE_UPSET, -1) >= index:
            return False
        use_acc = self.rng.random() < 0.4 and self.acc_busy.get("acc1", -1) < index
        first, second = self.bundle_at(index), self.bundle_at(index + 1)
        reader, after = self.bundle_at(index + gap), self.bundle_at(index + gap + 1)
        if not first.free(0) or not second.free(0) or not after.free(0):
            return False
        slots = [s for s in self.mul_slots if s < self.slots and reader.free(s)]
        high = [s for s in slots if s >= self.half] or slots
        if not high or not first.can_write(PIPE_UPSET) or not second.can_write(PIPE_UPSET):
            return False
        self.busy[PIPE_UPSET] = index + gap + 1
        mark = 0x5AFE0002 if use_acc else 0x5AFE0001
        first.place(0, f"lui {PIPE_UPSET}, 0x{mark >> 12:x}", (), (PIPE_UPSET,))
        second.place(0, f"addi {PIPE_UPSET}, {PIPE_UPSET}, {mark & 0xfff}", (PIPE_UPSET,), (PIPE_UPSET,))
        slot = self.rng.choice(high)
        if use_acc:
            self.acc_busy["acc1"] = index + gap + 1
            arm = self.bundle_at(index + 2)
            free = [s for s in self.mul_slots if s < self.slots and arm.free(s)]
            if not free or not arm.can_read(PIPE_UPSET) or not arm.acc_ok("acc1"):
                return False
            arm.place(free[0], f"accwr acc1, {PIPE_UPSET}, {PIPE_UPSET}", (PIPE_UPSET,), ("acc1",))
            arm.motif = True
            rs1, rs2 = self.operand(reader, (), False, 0.8), self.operand(reader, (), False, 0.8)
            reader.place(slot, f"{self.rng.choice(ACC_MAC)} acc1, {rs1}, {rs2}", (rs1, rs2, "acc1"), ("acc1",))
        else:
            rd = self.filler_dest(reader)
            rs2 = self.operand(reader, (), False, 0.5)
            reader.place(slot, f"{self.rng.choice(DIV_RR)} {rd}, {PIPE_UPSET}, {rs2}", (PIPE_UPSET, rs2), (rd,))
        lower = [s for s in self.mul_slots if s < self.half and reader.free(s)]
        if lower and self.rng.random() < 0.7:
            rd = self.filler_dest(reader)
            rs1, rs2 = self.operand(reader, (), False, 0.5), self.operand(reader, (), False, 0.5)
            reader.place(lower[0], f"{self.rng.choice(DIV_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
        if after.can_write(PIPE_UPSET):
            after.place(0, f"addi {PIPE_UPSET}, x0, {self.rng.randint(1, 2047)}", (), (PIPE_UPSET,))
        first.motif = second.motif = reader.motif = after.motif = True
        self.count(f"upset_{'acc' if use_acc else 'gpr'}")
        return True

    # Filler

    def filler(self, bundle, density):
        for slot in range(self.slots):
            if not bundle.free(slot) or self.rng.random() > density:
                continue
            if slot == self.last and self.rng.random() < 0.3:
                continue
            rd = self.filler_dest(bundle)
            choice = self.rng.random()
            if slot in self.mem_slots and choice < 0.15:
                if self.rng.random() < 0.5:
                    op, size = self.rng.choice(list(STORES.items()))
                    data = self.operand(bundle)
                    bundle.place(slot, f"{op} {data}, {self.rng.randrange(0, WINDOW_BYTES, size)}({BASE})", (data, BASE), ())
                else:
                    op, size = self.rng.choice(list(LOADS.items()))
                    bundle.place(slot, f"{op} {rd}, {self.rng.randrange(0, WINDOW_BYTES, size)}({BASE})", (BASE,), (rd,))
            elif self.upper_pool and choice < 0.3:
                rd = self.rng.choice([r for r in self.upper_pool if bundle.can_write(r) and self.busy.get(r, -1) < self.index] or ["x0"])
                rs1, rs2 = self.operand(bundle, (), True), self.operand(bundle, (), True)
                bundle.place(slot, f"{self.rng.choice(DSP_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
            elif choice < 0.8:
                rs1, rs2 = self.operand(bundle, (), False, 0.2), self.operand(bundle, (), False, 0.2)
                bundle.place(slot, f"{self.rng.choice(ALU_RR)} {rd}, {rs1}, {rs2}", (rs1, rs2), (rd,))
            else:
                rs1 = self.operand(bundle, (), False, 0.2)
                bundle.place(slot, f"addi {rd}, {rs1}, {self.rng.randint(-2048, 2047)}", (rs1,), (rd,))
            self.count("filler")

    # Program

    def body(self):
        weights = {name: weight for name, weight in PIPE_MOTIFS}
        chosen = self.motifs or list(weights)
        functions = [getattr(self, f"motif_{name}") for name in chosen for _ in range(weights[name])]
        self.index = 0
        while self.index < self.target_bundles or any(index >= self.index for index in self.future):
            index = self.index
            bundle = self.bundle_at(index)
            if index < self.target_bundles:
                for _ in range(self.rng.choice([1, 1, 2, 3])):
                    self.rng.choice(functions)(index + 1)
            self.filler(bundle, self.rng.choice([0.3, 0.6, 1.0]))
            for slot, label in self.labels_at.pop(index, []):
                bundle.labels.setdefault(slot, []).append(label)
            self.flush(bundle)
            del self.future[index]
            self.index += 1

    def program(self):
        self.emit("  la32 x8, rand_window")
        self.emit(f"  la32 {PIPE_TABLE}, pipe_table")
        self.emit(f"  li32 {PIPE_WINDOW}, 0x{LRW_BASE:08x}")
        self.emit(f"  op1 addi {PIPE_ONE}, x0, 1")
        self.emit(f"  op1 addi {COUNT}, x0, {PIPE_PASSES}")
        self.emit("  la32 x31, rand_trap")
        self.emit("  opl csrw mtvec, x31")
        registers = PIPE_MOTIF + PIPE_FILLER + [PIPE_UPSET]
        for group in range(0, len(registers), self.slots):
            chunk = registers[group:group + self.slots]
            self.emit("  bundle")
            for register in chunk:
                self.emit(f"  lui {register}, 0x{self.rng.getrandbits(20):x}")
            self.emit("  endb")
        edges = 4 * PIPE_POINTERS
        for number, register in enumerate(PIPE_EDGE):
            self.emit(f"  op1 lw {register}, {edges + 4 * number}({PIPE_TABLE})")
        for register in self.upper_pool:
            self.emit(f"  op1 mov {register}, {self.rng.choice(PIPE_FILLER + PIPE_EDGE)}")
        for acc in ACCS:
            self.emit(f"  op1 accwr {acc}, {self.rng.choice(PIPE_EDGE)}, {self.rng.choice(PIPE_EDGE)}")

        # Several passes, the branch and jump targets following the pass parity
        self.emit(".Lpipe_pass:")
        self.emit(f"  op1 andi {PIPE_PARITY}, {COUNT}, 1")
        self.emit(f"  op1 slli {PIPE_PARITY}, {PIPE_PARITY}, 2")
        self.body()
        self.emit(f"  op1 addi {COUNT}, {COUNT}, -1")
        for register in PIPE_FILLER:
            self.emit(f"  op1 xori {register}, {register}, {self.rng.randint(1, 2047)}")
        self.emit(f"  opl beq {COUNT}, x0, .Lpipe_done")
        self.emit("  opl j .Lpipe_pass")
        self.emit(".Lpipe_done:")
        self.emit("  test_pass")

    def text(self):
        self.program()
        words = [self.rng.getrandbits(32) for _ in range(WINDOW_BYTES // 4 + 16)]
        out = [
            f"/* Pipeline program, {self.build} build, seed {self.seed} */",
            "",
            '#include "bundle.h"',
            "",
            "  .data",
            "  .balign 16",
            "rand_window:",
        ]
        for start in range(0, len(words), 4):
            out.append("  .word " + ", ".join(f"0x{w:08x}" for w in words[start:start + 4]))
        out += ["", "  .balign 4", "pipe_table:"]
        out += [f"  .word rand_window + {4 * self.rng.randrange(48)}" for _ in range(PIPE_POINTERS)]
        out += [f"  .word 0x{word:08x}" for word in self.edge_words]
        out += [f"  .word {label}" for label in self.jumps]
        out += ["", "  .text", "  .globl test_main", "test_main:"]
        out += self.lines
        out += self.handler()
        return "\n".join(out) + "\n"


def text_bundles(lines):
    """Rough bundle count of the program, start-up and handler included."""
    count = 40
    for line in lines:
        word = line.split()[0] if line.split() else ""
        if word in ("bundle", "op1", "opl"):
            count += 1
        elif word == "la32":
            count += 2
    return count


def phase_table(build, seed, bundles):
    """Random phase entries over the program text, as configuration writes."""
    rng = random.Random(f"{build}-{seed}-phase")
    entries = PHASE_ENTRIES[build]
    bundle_bytes = 4 * BUILDS[build][0]
    span = bundles + bundles // 4
    indices = rng.sample(range(entries), rng.randint(1, min(entries, 6)))
    if rng.random() < 0.3 and entries - 1 not in indices:
        indices[-1] = entries - 1
    lines = [f"# Random phase table, {build} build, seed {seed}"]
    ranges = []
    for index in sorted(indices):
        kind = rng.random()
        if ranges and kind < 0.25:
            low, high = rng.choice(ranges)
            start = max(0, low + rng.randint(-4, 4))
            end = max(start + 1, high + rng.randint(-4, 4))
            note = "overlapping range"
        elif kind < 0.35:
            start, end = 0, span
            note = "whole program"
        elif kind < 0.45:
            start = rng.randrange(span)
            end = rng.randint(0, start)
            note = "empty range"
        else:
            start = rng.randrange(span)
            end = min(span, start + rng.randint(1, max(1, span // 3)))
            note = "range"
        ranges.append((start, end))
        mode = rng.choice([0, 0, 1, 1, 2, 2, 3])
        valid = rng.random() < 0.85
        base = PH_BASE + PH_STRIDE * index
        lines.append(f"# entry {index}: {note}, mode {mode}{'' if valid else ', not valid'}")
        lines.append(f"0x{base:03x} 0x{start * bundle_bytes:08x}")
        lines.append(f"0x{base + 4:03x} 0x{end * bundle_bytes:08x}")
        lines.append(f"0x{base + 8:03x} 0x{(mode << 1) | int(valid):08x}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, choices=sorted(BUILDS))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--iss", action="store_true",
                        help="no DSP operations, CSRs or traps, for the instruction-set simulator")
    parser.add_argument("--bundles", type=int, default=160)
    parser.add_argument("--no-exceptions", action="store_true")
    parser.add_argument("--device", action="store_true",
                        help="also load and store the testbench device (needs exceptions, not --iss)")
    parser.add_argument("--dma-window", action="store_true",
                        help="access only the lower halfword of each window word, for DMA into the upper one")
    parser.add_argument("--hazard", type=int, metavar="SEEDS", default=0,
                        help="dense producer-consumer hazards, the seed's share of every combination out of SEEDS")
    parser.add_argument("--pipeline", action="store_true",
                        help="last writers, bypass across holds, accumulator edges, JALR, CSR and window writes")
    parser.add_argument("--motifs", help="comma-separated motifs of --pipeline, all of them unless given: "
                        + ", ".join(name for name, _ in PIPE_MOTIFS))
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--cfg", help="also write a random phase table here (paired builds)")
    parser.add_argument("--stats", action="store_true", help="print the operation counts")
    args = parser.parse_args()

    if args.hazard:
        generator = HazardGenerator(args.build, args.seed, args.bundles, args.hazard)
    elif args.pipeline:
        motifs = args.motifs.split(",") if args.motifs else None
        unknown = [name for name in motifs or [] if name not in dict(PIPE_MOTIFS)]
        if unknown:
            parser.error("unknown motifs: " + ", ".join(unknown))
        generator = PipelineGenerator(args.build, args.seed, args.bundles, motifs)
    else:
        generator = Generator(args.build, args.seed, args.iss, args.bundles, not args.no_exceptions, args.device,
                              args.dma_window)
    text = generator.text()
    with open(args.output, "w") as handle:
        handle.write(text)
    print(f"gen_random: {args.output}: {args.build} seed {args.seed}, "
          f"{generator.index} bundles{' (simulator variant)' if args.iss else ''}")
    if args.cfg:
        if args.build not in PHASE_ENTRIES:
            print(f"gen_random: the {args.build} build has no phase table")
            return 1
        with open(args.cfg, "w") as handle:
            handle.write(phase_table(args.build, args.seed, text_bundles(generator.lines)))
        print(f"gen_random: {args.cfg}: phase table")
    if args.stats:
        for key in sorted(generator.stats):
            print(f"  {key}: {generator.stats[key]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
