#!/usr/bin/env python3
"""Triplicated registers in the synthesized netlist."""

import re
import sys
from collections import defaultdict

# Triplicated registers by source name, a pattern each
TRIPLICATED = [
    r"u_core[./]u_front[./]u_fetch[./](pc_q|started_q|stopped_q|f2_valid_q|skid_count_q)",
    r"u_core[./]u_lsu[./]u_store_buffer[./](head_q|tail_q|cmt_q|valid_q|committed_q)",
    r"u_core[./]u_check_commit[./]u_gate[./](pc_q|started_q|replay_q|deferred_q)",
    r".*[./]copy_q",
]
COPIES = 3

# Registers held twice, each pair apart
PAIRS = [
    ("u_core.u_front.u_fetch.f2_fault_q", "u_core.u_front.u_fetch.f2_fault_copy_q"),
]


def fail(message):
    print(f"tmr: FAIL: {message}")
    sys.exit(1)


def read_record(path):
    bits = defaultdict(dict)
    singles = {}
    patterns = [re.compile(rf"^({pattern})((?:\[\d+\])+)$") for pattern in TRIPLICATED]
    with open(path) as record:
        for line in record:
            if line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 6:
                fail(f"unreadable line in {path}: {line.strip()}")
            source, fate, instance = fields[0], fields[1], fields[2]
            singles[source] = (fate, instance)
            for pattern in patterns:
                match = pattern.match(source)
                if match:
                    indexes = tuple(int(i) for i in re.findall(r"\d+", match.group(match.lastindex)))
                    bits[match.group(1)][indexes] = (fate, instance, fields[5])
                    break
    return bits, singles


def read_flops(path):
    flops = set()
    cell = re.compile(r"^\s*(\S*DFF\S*)\s+\\?(\S+)\s*\(")
    with open(path) as netlist:
        for line in netlist:
            match = cell.match(line)
            if match:
                flops.add(match.group(2))
    return flops


def check_register(name, bits, netlist_flops):
    # Split the bits into three copies, by the first index or by the width of one copy
    if all(len(index) == 2 for index in bits):
        by_copy = {(index[0], index[1]): value for index, value in bits.items()}
    else:
        total = len(bits)
        if total % COPIES:
            fail(f"{name} has {total} bits, not a multiple of {COPIES}")
        width = total // COPIES
        by_copy = {}
        for index, value in bits.items():
            flat = index[-1]
            by_copy[(flat // width, flat % width)] = value
    positions = sorted({position for _, position in by_copy})
    if sorted({copy for copy, _ in by_copy}) != list(range(COPIES)):
        fail(f"{name} does not hold {COPIES} copies")

    rtl_bits = len(by_copy)
    missing = [instance for fate, instance, _ in by_copy.values()
               if fate == "kept" and instance not in netlist_flops]
    if missing:
        fail(f"{name}: {len(missing)} flops of the record are not in the netlist, such as {missing[0]}")
    flops = set()
    merged = []
    removed_alike = 0
    removed_apart = []
    for position in positions:
        fates = [by_copy[(copy, position)] for copy in range(COPIES)]
        instances = [instance for fate, instance, _ in fates if fate == "kept"]
        flops.update(instances)
        if len(set(instances)) != len(instances):
            merged.append(position)
        if any(fate == "merged" for fate, _, _ in fates):
            merged.append(position)
        kinds = {fate for fate, _, _ in fates}
        if kinds == {"removed"}:
            removed_alike += COPIES
        elif "removed" in kinds:
            removed_apart.append(position)
    return rtl_bits, len(flops), sorted(set(merged)), removed_alike, removed_apart


def main():
    if len(sys.argv) != 3:
        print("usage: tmr_check.py REGISTER_RECORD NETLIST")
        sys.exit(2)
    print(f"tmr: reading {sys.argv[1]}")
    bits, singles = read_record(sys.argv[1])
    print(f"tmr: reading {sys.argv[2]}")
    netlist_flops = read_flops(sys.argv[2])
    if not netlist_flops:
        fail(f"no flip-flop in {sys.argv[2]}")
    for pattern in TRIPLICATED[:-1]:
        for name in re.findall(r"\(([^)]*)\)", pattern)[0].split("|"):
            if not any(re.search(rf"[./]{name}$", found) for found in bits):
                fail(f"no register {name} in the record for {pattern}")

    print(f"{'register':64} {'RTL bits':>8} {'flops':>6} {'unused':>6} {'merged':>6}")
    apart = True
    for name in sorted(bits):
        rtl_bits, flops, merged, removed_alike, removed_apart = check_register(name, bits[name], netlist_flops)
        print(f"{name:64} {rtl_bits:8} {flops:6} {removed_alike:6} {len(merged):6}")
        if merged or removed_apart or flops + removed_alike != rtl_bits:
            apart = False
            print(f"tmr: {name}: bits merged at {merged}, copies removed unalike at {removed_apart}")
    for first, second in PAIRS:
        if first not in singles or second not in singles:
            fail(f"no register {first} or {second} in the record")
        fates = [singles[first], singles[second]]
        print(f"{first} and {second}: {fates[0][0]} and {fates[1][0]}")
        if ([fate for fate, _ in fates] != ["kept", "kept"] or fates[0][1] == fates[1][1]
                or not all(instance in netlist_flops for _, instance in fates)):
            apart = False
            print(f"tmr: {first} and {second} share a flop")
    if not apart:
        fail("synthesis merged copies of a triplicated or duplicated register")
    print(f"tmr: PASS: every copy of {len(bits)} triplicated registers and {len(PAIRS)} pair has flops of its own")


if __name__ == "__main__":
    main()
