#!/usr/bin/env python3
# Bundle rule check of a linked test program

import argparse
import struct
import sys

BUILDS = {
    # slots, memory slots, multiply slots, registers
    "large": (8, {0, 1}, {0, 1, 4, 5}, 64),
    "p8": (8, {0, 1}, {0, 1, 4, 5}, 64),
    "small": (4, {0, 1}, {0, 1}, 32),
    "p2": (2, {0}, {0, 1}, 32),
    "d2": (2, {0, 1}, {0, 1}, 32),
}

NOP = 0x00000013
SHF_EXECINSTR = 0x4
SHT_SYMTAB = 2

CUSTOM0_TWO = {0x00, 0x01, 0x04, 0x06, 0x07, 0x08, 0x09, 0x10, 0x11}
CUSTOM0_ONE = {0x02, 0x03, 0x0B, 0x0C}
CUSTOM0_IMM = {0x05, 0x0A}
CUSTOM0_MUL = {0x10, 0x11}
CUSTOM1_MAC = {0x00, 0x01, 0x02, 0x03}


class Operation:
    def __init__(self):
        self.reads = set()
        self.writes = set()
        self.kind = "alu"
        self.fault = None


def decode(word, num_regs):
    op = Operation()
    opcode = word & 0x7F
    rd = (word >> 7) & 0x1F
    funct3 = (word >> 12) & 0x7
    rs1 = (word >> 15) & 0x1F
    rs2 = (word >> 20) & 0x1F
    funct7 = word >> 25

    def gpr(number):
        return {f"x{number}"} if number else set()

    if opcode in (0x37, 0x17):
        op.writes = gpr(rd)
    elif opcode == 0x6F:
        op.writes, op.kind = gpr(rd), "branch"
    elif opcode == 0x67:
        op.reads, op.writes, op.kind = gpr(rs1), gpr(rd), "branch"
    elif opcode == 0x63:
        op.reads, op.kind = gpr(rs1) | gpr(rs2), "branch"
    elif opcode == 0x03:
        op.reads, op.writes, op.kind = gpr(rs1), gpr(rd), "mem"
    elif opcode == 0x23:
        op.reads, op.kind = gpr(rs1) | gpr(rs2), "mem"
    elif opcode == 0x13:
        op.reads, op.writes = gpr(rs1), gpr(rd)
    elif opcode == 0x33:
        op.reads, op.writes = gpr(rs1) | gpr(rs2), gpr(rd)
        if funct7 == 0x01:
            op.kind = "mul"
    elif opcode == 0x0F:
        op.kind = "system"
    elif opcode == 0x73:
        op.kind = "system"
        if funct3 in (1, 2, 3):
            op.reads = gpr(rs1)
        if funct3 != 0:
            op.writes = gpr(rd)
    elif opcode in (0x0B, 0x2B):
        decode_dsp(word, opcode, num_regs, op)
    else:
        op.fault = "unknown opcode"
    return op


def decode_dsp(word, opcode, num_regs, op):
    funct7 = word >> 25
    rs2 = (word >> 19) & 0x3F
    rs1 = (word >> 13) & 0x3F
    rd = (word >> 7) & 0x3F

    def gpr(number):
        if number >= num_regs:
            op.fault = f"x{number} beyond the register file"
        return {f"x{number}"} if number else set()

    def acc(field):
        if field & 0x3C:
            op.fault = "accumulator field bits 5:2 set"
        return {f"acc{field & 3}"}

    if opcode == 0x0B:
        if funct7 in CUSTOM0_TWO:
            op.reads = gpr(rs1) | gpr(rs2)
        elif funct7 in CUSTOM0_ONE:
            op.reads = gpr(rs1)
            if rs2:
                op.fault = "rs2 field not zero"
        elif funct7 in CUSTOM0_IMM:
            op.reads = gpr(rs1)
        else:
            op.fault = "unlisted custom-0 funct7"
        op.writes = gpr(rd)
        if funct7 in CUSTOM0_MUL:
            op.kind = "mul"
        return

    op.kind = "mul"
    if funct7 in CUSTOM1_MAC:
        op.reads = gpr(rs1) | gpr(rs2) | acc(rd)
        op.writes = acc(rd)
    elif funct7 == 0x08:
        op.reads, op.writes = acc(rs1), gpr(rd)
    elif funct7 in (0x09, 0x0A):
        op.reads, op.writes = acc(rs1), gpr(rd)
        if rs2:
            op.fault = "rs2 field not zero"
    elif funct7 == 0x0C:
        op.reads, op.writes = gpr(rs1) | gpr(rs2), acc(rd)
    elif funct7 == 0x0D:
        op.writes = acc(rd)
        if rs1 or rs2:
            op.fault = "rs1 or rs2 field not zero"
    elif funct7 == 0x10:
        op.kind = "system"
        op.reads = gpr(rs1)
        if rd > 1:
            op.fault = "LPSETUP loop field above 1"
    else:
        op.fault = "unlisted custom-1 funct7"


def read_elf(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 1:
        raise ValueError(f"{path}: not an ELF32 file")
    shoff, = struct.unpack_from("<I", data, 0x20)
    shentsize, shnum, _ = struct.unpack_from("<HHH", data, 0x2E)
    sections = [struct.unpack_from("<IIIIIIIIII", data, shoff + i * shentsize)
                for i in range(shnum)]
    text = {}
    marks = []
    for _, kind, flags, addr, offset, size, link, _, _, entsize in sections:
        if flags & SHF_EXECINSTR and kind == 1:
            for position in range(0, size, 4):
                text[addr + position] = struct.unpack_from("<I", data, offset + position)[0]
        if kind == SHT_SYMTAB:
            strtab = sections[link]
            for index in range(size // entsize):
                name_off, value, _, _, _, _ = struct.unpack_from("<IIIBBH", data,
                                                                offset + index * entsize)
                start = strtab[4] + name_off
                name = data[start:data.index(b"\0", start)].decode()
                if name.startswith("illegal_"):
                    marks.append(value)
    return text, marks


def check(path, build):
    slots, mem_slots, mul_slots, num_regs = BUILDS[build]
    text, marks = read_elf(path)
    bundle_bytes = 4 * slots
    excused = {mark - mark % bundle_bytes for mark in marks}
    problems = []
    bases = sorted({addr - addr % bundle_bytes for addr in text})
    for base in bases:
        if base in excused:
            continue
        words = [text.get(base + 4 * s, NOP) for s in range(slots)]
        ops = {s: decode(w, num_regs) for s, w in enumerate(words) if w != NOP}
        for s, op in ops.items():
            where = f"{base + 4 * s:08x} slot {s} ({words[s]:08x})"
            if op.fault:
                problems.append(f"{where}: {op.fault}")
            if op.kind in ("branch", "system") and s != slots - 1:
                problems.append(f"{where}: rule 3, {op.kind} outside the last slot")
            if op.kind == "mem" and s not in mem_slots:
                problems.append(f"{where}: rule 4, memory access outside the memory slots")
            if op.kind == "mul" and s not in mul_slots:
                problems.append(f"{where}: rule 5, multiply outside the multiply slots")
            for t, other in ops.items():
                if t != s and op.reads & other.writes:
                    shared = ",".join(sorted(op.reads & other.writes))
                    problems.append(f"{where}: rule 1, reads {shared} written by slot {t}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, choices=sorted(BUILDS))
    parser.add_argument("elf", nargs="+")
    args = parser.parse_args()
    failed = 0
    for path in args.elf:
        problems = check(path, args.build)
        for problem in problems[:20]:
            print(f"{path}: {problem}")
        status = "FAIL" if problems else "ok"
        print(f"{status} {args.build} {path}: {len(problems)} rule problems")
        failed += bool(problems)
    print("PASS" if not failed else f"FAIL {failed} programs")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
