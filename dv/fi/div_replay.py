#!/usr/bin/env python3
"""Directed upsets of split divide bundles in every cycle, with the replay target"""

import argparse
import collections
import concurrent.futures
import csv
import json
import os
import re
import subprocess
import sys

LANE = r"u_core\.u_execute\.g_lane(\[{lane}\]|__BRA__{lane}__KET__)\.u_lane"
DIV_UNIT = LANE + r"\.gen_div\.u_div"


def log(message):
    print(f"div-replay: {message}", flush=True)


class Layout:
    """Bit positions of packed struct members, from the simulator's parse tree"""

    def __init__(self, path):
        with open(path) as handle:
            tree = json.load(handle)
        self.nodes = {}
        self.typedefs = {}
        stack = [tree]
        while stack:
            node = stack.pop()
            if not isinstance(node, dict):
                continue
            if "addr" in node:
                self.nodes[node["addr"]] = node
            if node.get("type") == "TYPEDEF":
                self.typedefs[node["name"]] = node
            for value in node.values():
                if isinstance(value, list):
                    stack.extend(value)

    def struct(self, address):
        node = self.nodes[address]
        while node.get("type") != "STRUCTDTYPE":
            following = node.get("refDTypep") or node.get("dtypep")
            if not following or following == node.get("addr"):
                raise KeyError(f"no struct behind {address}")
            node = self.nodes[following]
        return node

    def field(self, typedef, path, width):
        """Lowest bit and width of a member path such as dec.op inside a struct of the given width"""
        node = self.struct(self.typedefs[typedef]["dtypep"])
        low = 0
        for name in path:
            members = node["membersp"]
            position = [member["name"] for member in members].index(name)
            member_low = int(members[position].get("lsb", "0"))
            member_high = width if position == 0 else int(members[position - 1].get("lsb", "0"))
            low += member_low
            width = member_high - member_low
            if name != path[-1]:
                node = self.struct(members[position]["dtypep"])
        return low, width


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--flops", required=True)
    parser.add_argument("--tree", required=True, help="parse tree of the injection build (.tree.json)")
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--replay-limit", type=int, default=10)
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)

    # Find the flops and their widths
    with open(args.flops) as handle:
        widths = {}
        for line in handle:
            if line.strip():
                name, width, _ = line.split()
                widths[name] = int(width)

    def flop(pattern):
        found = [name for name in widths if re.search(pattern + "$", name)]
        if len(found) != 1:
            raise KeyError(f"expected one flop for {pattern}, found {len(found)}")
        return found[0]

    layout = Layout(args.tree)
    records = flop(r"u_core\.u_execute\.u_rr_stage\.ex1_data_q")
    lanes = 2 * 4
    lane_width = widths[records] // lanes
    op_low, _ = layout.field("lane_rec_t", ["dec", "op"], lane_width)
    ck_width = widths[flop(LANE.format(lane=0) + r"\.u_ex2\.ck_payload_q")]
    result_low, _ = layout.field("ck_rec_t", ["result"], ck_width + 1)
    operands = flop(r"u_core\.u_execute\.u_rr_stage\.a_q")
    operand_width = widths[operands] // lanes
    registers = flop(r"u_core\.u_execute\.u_regfile\.regs_q")
    tag_width = widths[flop(DIV_UNIT.format(lane=0) + r"\.pending_q")] // 2
    word_width = tag_width // 3

    # Upsets: name, flop, bit. Lane 0 runs both groups' divides, lane 4 their shadows.
    targets = [
        ("CK result bit 0, lane 0", flop(LANE.format(lane=0) + r"\.u_ex2\.ck_payload_q"), result_low),
        ("CK result bit 7, lane 0", flop(LANE.format(lane=0) + r"\.u_ex2\.ck_payload_q"), result_low + 7),
        ("register file a1 bit 3", registers, (11 - 1) * 39 + 3),
        ("register file a2 bit 30", registers, (12 - 1) * 39 + 30),
        ("register file a3 bit 12", registers, (13 - 1) * 39 + 12),
        ("decode op bit 0, lane 0", records, 0 * lane_width + op_low),
        ("decode op bit 1, lane 4", records, 4 * lane_width + op_low + 1),
        ("EX1 operand a bit 5, lane 0", operands, 0 * operand_width + 5),
        ("EX1 operand b bit 2, lane 4", flop(r"u_core\.u_execute\.u_rr_stage\.b_q"), 4 * operand_width + 2),
        ("EX2 divisor bit 1, lane 0 engine 0",
         flop(DIV_UNIT.format(lane=0) + r"\.gen_engine\[0\]\.u_engine\.divisor_q"), 1),
        ("EX2 dividend bit 9, lane 4 engine 1",
         flop(DIV_UNIT.format(lane=4) + r"\.gen_engine\[1\]\.u_engine\.quotient_q"), 9),
        ("tag operand a bit 4, lane 0 engine 0", flop(DIV_UNIT.format(lane=0) + r"\.pending_q"), word_width + 4),
        ("tag operand b bit 0, lane 4 engine 1", flop(DIV_UNIT.format(lane=4) + r"\.pending_q"), tag_width),
        ("kept result bit 3, lane 0 engine 1", flop(DIV_UNIT.format(lane=0) + r"\.keep_q"),
         tag_width + word_width + 3),
    ]

    # Golden run
    golden = os.path.join(args.out_dir, "golden.gold")
    command = [args.harness, f"+elf={args.elf}", "+mode=mand", f"+fi_golden_out={golden}"]
    with open(golden + ".log", "w") as handle:
        if subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode != 0:
            log(f"FAIL: golden run failed, see {golden}.log")
            return 1
    fields = {}
    with open(golden) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) == 2 and parts[0] in ("first_commit", "last_commit"):
                fields[parts[0]] = int(parts[1])
    if len(fields) != 2:
        log("FAIL: golden run has no commit window")
        return 1
    cycles = range(fields["first_commit"], fields["last_commit"] + 1)
    log(f"golden run commits from cycle {cycles[0]} to {cycles[-1]}, {len(targets)} upsets in every cycle")

    # One flip per cycle and target, split over the harness processes
    names = {}
    lines = []
    for number, (name, target, bit) in enumerate(targets):
        for cycle in cycles:
            key = f"t{number}c{cycle}"
            names[key] = name
            lines.append((cycle, f"{key} {target} {bit} {cycle}\n"))
    lines.sort()
    chunks = [lines[start::args.jobs] for start in range(args.jobs)]

    def run_chunk(index):
        base = os.path.join(args.out_dir, f"injections_{index}")
        with open(base + ".list", "w") as handle:
            handle.writelines(line for _, line in chunks[index])
        command = [args.harness, f"+elf={args.elf}", "+mode=mand", f"+fi_golden={golden}",
                   f"+fi_list={base}.list", f"+fi_out={base}.csv"]
        with open(base + ".log", "w") as handle:
            status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
        rows = []
        if os.path.exists(base + ".csv"):
            with open(base + ".csv") as handle:
                rows = list(csv.reader(handle))
        return index, status, rows

    log(f"{len(lines)} injections on {args.jobs} harness processes")
    rows = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for index, status, chunk_rows in pool.map(run_chunk, range(len(chunks))):
            if status != 0:
                log(f"FAIL: harness process {index} ended with status {status}")
                return 1
            rows.extend(chunk_rows)
            log(f"harness process {index} done, {len(rows)} of {len(lines)} runs")

    # Classify per target
    outcomes = collections.defaultdict(collections.Counter)
    replays = collections.defaultdict(list)
    failures = []
    for row in rows:
        if len(row) < 13 or row[0] not in names:
            failures.append(("unparsed row", row))
            continue
        name = names[row[0]]
        outcome = row[4]
        outcomes[name][outcome] += 1
        if outcome not in ("masked", "corrected"):
            failures.append((outcome, row))
        for item in row[11].split():
            cycles_text, cause = item.split(":", 1)
            if cycles_text == "open":
                failures.append(("replay without a commit", row))
                continue
            replays[name].append((int(cycles_text), "d" in cause, row[0]))

    divide_replays = 0
    over = []
    for name, _, _ in targets:
        seen = replays[name]
        divides = [item for item in seen if item[1]]
        divide_replays += len(divides)
        worst = max(seen)[0] if seen else 0
        over += [(cycles, key, name) for cycles, _, key in seen if cycles > args.replay_limit]
        counts = ", ".join(f"{outcome} {value}" for outcome, value in sorted(outcomes[name].items()))
        log(f"{name}: {counts}; {len(seen)} replays, {len(divides)} of divide bundles, worst {worst} cycles")
    every = [cycles for name in replays for cycles, _, _ in replays[name]]
    if every:
        log(f"worst replay {max(every)} cycles over {len(every)} replays")

    reasons = []
    if len(rows) != len(lines):
        reasons.append(f"{len(lines) - len(rows)} injections without a verdict")
    if failures:
        reasons.append(f"{len(failures)} runs failed, first {failures[0][0]}: {','.join(failures[0][1])}")
    if not divide_replays:
        reasons.append("no divide bundle was replayed")
    for name in ("CK result bit 0, lane 0", "register file a1 bit 3", "decode op bit 0, lane 0",
                 "EX1 operand a bit 5, lane 0"):
        if not any(item[1] for item in replays[name]):
            reasons.append(f"{name} never replayed a divide bundle")
    if over:
        worst = max(over)
        reasons.append(f"{len(over)} replays over {args.replay_limit} cycles, worst {worst[0]} ({worst[2]}, {worst[1]})")
    if reasons:
        for reason in reasons:
            log("FAIL: " + reason)
        return 1
    log("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
