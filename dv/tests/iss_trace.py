#!/usr/bin/env python3
# Commit trace from the user-mode instruction-set simulator

import argparse
import os
import re
import struct
import subprocess
import sys
import tempfile

# The ITCM base is 0, below the host's lowest mappable page, so the
# simulator places guest memory at this host offset instead.
GUEST_BASE = 0x10000000

PT_LOAD = 1

OPC_LOAD = 0x03
OPC_CUSTOM0 = 0x0B
OPC_OP_IMM = 0x13
OPC_AUIPC = 0x17
OPC_STORE = 0x23
OPC_CUSTOM1 = 0x2B
OPC_OP = 0x33
OPC_LUI = 0x37
OPC_JALR = 0x67
OPC_JAL = 0x6F
OPC_SYSTEM = 0x73

WRITES_RD = {OPC_LOAD, OPC_OP_IMM, OPC_AUIPC, OPC_OP, OPC_LUI, OPC_JALR, OPC_JAL}
STORE_BYTES = {0: 1, 1: 2, 2: 4}


class TraceError(Exception):
    pass


def load_image(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 1 or data[5] != 1:
        raise TraceError(f"{path}: not a little-endian ELF32 file")
    phoff, = struct.unpack_from("<I", data, 0x1C)
    phentsize, phnum = struct.unpack_from("<HH", data, 0x2A)
    image = {}
    for index in range(phnum):
        fields = struct.unpack_from("<IIIIIIII", data, phoff + index * phentsize)
        kind, offset, vaddr, _, filesz, _, _, _ = fields
        if kind != PT_LOAD:
            continue
        for position in range(0, filesz - filesz % 4, 4):
            image[vaddr + position] = struct.unpack_from("<I", data, offset + position)[0]
    return image


def sign(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def parse_states(log_path):
    states = []
    pc = None
    regs = {}
    pc_line = re.compile(r"^\s*pc\s+([0-9a-fA-F]+)")
    reg_item = re.compile(r"x(\d+)/\S+\s+([0-9a-fA-F]+)")
    with open(log_path) as handle:
        for line in handle:
            match = pc_line.match(line)
            if match:
                if pc is not None:
                    states.append((pc, regs))
                pc = int(match.group(1), 16)
                regs = {}
                continue
            for number, value in reg_item.findall(line):
                regs[int(number)] = int(value, 16)
    if pc is not None:
        states.append((pc, regs))
    for pc_value, regs_value in states:
        if len(regs_value) != 32:
            raise TraceError(f"incomplete register dump at pc {pc_value:08x}")
    return states


def convert(states, image):
    lines = []
    for step, (pc, regs) in enumerate(states):
        if pc not in image:
            raise TraceError(f"pc {pc:08x} outside the loaded image")
        word = image[pc]
        opcode = word & 0x7F
        rd = (word >> 7) & 0x1F
        funct3 = (word >> 12) & 0x7
        rs1 = (word >> 15) & 0x1F
        rs2 = (word >> 20) & 0x1F
        if opcode in (OPC_CUSTOM0, OPC_CUSTOM1):
            raise TraceError(f"DSP operation {word:08x} at pc {pc:08x}")
        if opcode == OPC_STORE:
            if funct3 not in STORE_BYTES:
                raise TraceError(f"bad store {word:08x} at pc {pc:08x}")
            size = STORE_BYTES[funct3]
            offset = sign(((word >> 25) << 5) | rd, 12)
            address = (regs[rs1] + offset) & 0xFFFFFFFF
            data = regs[rs2] & ((1 << (8 * size)) - 1)
            lines.append(f"pc={pc:08x} mem{size}[{address:08x}]={data:08x}")
            continue
        writes = opcode in WRITES_RD or (opcode == OPC_SYSTEM and funct3 != 0)
        if not writes or rd == 0:
            continue
        if step + 1 >= len(states):
            raise TraceError(f"no state after the write at pc {pc:08x}")
        value = states[step + 1][1][rd]
        lines.append(f"pc={pc:08x} x{rd}={value:08x}")
    return lines


def run(elf, qemu, timeout, log_path):
    command = [
        qemu,
        "-B", f"0x{GUEST_BASE:x}",
        "-one-insn-per-tb",
        "-d", "cpu,nochain",
        "-D", log_path,
        elf,
    ]
    try:
        result = subprocess.run(command, timeout=timeout, capture_output=True, text=True)
    except subprocess.TimeoutExpired:
        raise TraceError(f"{elf}: simulator timed out after {timeout} s")
    if result.stderr.strip():
        sys.stderr.write(result.stderr)
    return result.returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf", help="program linked for the user-mode simulator")
    parser.add_argument("-o", "--output", help="trace file, standard output if absent")
    parser.add_argument("--qemu", default=os.environ.get("QEMU_RISCV32", "qemu-riscv32"))
    parser.add_argument("--timeout", type=float, default=60.0)
    parser.add_argument("--keep-log", help="keep the simulator's register log here")
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args()

    try:
        image = load_image(args.elf)
        with tempfile.TemporaryDirectory() as scratch:
            log_path = args.keep_log or os.path.join(scratch, "cpu.log")
            code = run(args.elf, args.qemu, args.timeout, log_path)
            states = parse_states(log_path)
        if not states:
            raise TraceError(f"{args.elf}: simulator logged no instructions")
        last_pc = states[-1][0]
        if image.get(last_pc) != 0x00000073:
            raise TraceError(f"{args.elf}: ended at pc {last_pc:08x}, not at an ECALL")
        lines = convert(states, image)
    except (TraceError, OSError) as error:
        print(f"iss_trace: FAIL {error}", file=sys.stderr)
        return 2

    text = "".join(line + "\n" for line in lines)
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    if not args.quiet:
        print(f"iss_trace: {args.elf}: {len(states)} steps, {len(lines)} commits, exit code {code}",
              file=sys.stderr)
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
