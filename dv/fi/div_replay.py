#!/usr/bin/env python3
"""Directed replay of split divide bundles: flip a CK result bit of lane 0 in every cycle."""

import argparse
import csv
import os
import re
import subprocess
import sys

# Result field of the CK record, counted from the low end of the payload without its valid bit
RESULT_OFFSET = 264


def log(message):
    print(f"div-replay: {message}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--flops", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--bits", default="0,7")
    parser.add_argument("--replay-limit", type=int, default=10)
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)

    # Find the CK register of lane 0 among the public flops
    with open(args.flops) as handle:
        names = [line.split()[0] for line in handle if line.strip()]
    pattern = re.compile(r"u_core\.u_execute\.g_lane(\[0\]|__BRA__0__KET__)\.u_lane\.u_ex2\.ck_payload_q$")
    targets = [name for name in names if pattern.search(name)]
    if len(targets) != 1:
        log(f"FAIL: expected one CK register of lane 0 in {args.flops}, found {len(targets)}")
        return 1
    target = targets[0]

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
    log(f"golden run commits from cycle {fields['first_commit']} to {fields['last_commit']}, target {target}")

    # One flip per cycle and bit
    bits = [RESULT_OFFSET + int(bit) for bit in args.bits.split(",")]
    listing = os.path.join(args.out_dir, "injections.list")
    count = 0
    with open(listing, "w") as handle:
        for cycle in range(fields["first_commit"], fields["last_commit"] + 1):
            for bit in bits:
                handle.write(f"c{cycle}b{bit} {target} {bit} {cycle}\n")
                count += 1
    log(f"{count} injections")
    table = os.path.join(args.out_dir, "injections.csv")
    command = [args.harness, f"+elf={args.elf}", "+mode=mand", f"+fi_golden={golden}", f"+fi_list={listing}",
               f"+fi_out={table}"]
    with open(os.path.join(args.out_dir, "injections.log"), "w") as handle:
        if subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode != 0:
            log("FAIL: injection run failed")
            return 1

    # Classify
    outcomes = {}
    failures = []
    divide_replays = []
    other_replays = []
    with open(table) as handle:
        for row in csv.reader(handle):
            if len(row) < 13:
                failures.append(("short row", row))
                continue
            outcome = row[4]
            outcomes[outcome] = outcomes.get(outcome, 0) + 1
            if outcome not in ("masked", "corrected"):
                failures.append((outcome, row))
            for item in row[11].split():
                cycles, cause = item.split(":", 1)
                if cycles == "open":
                    failures.append(("open replay", row))
                    continue
                (divide_replays if "d" in cause else other_replays).append((int(cycles), row[0]))
    rows = sum(outcomes.values())
    log("outcomes: " + ", ".join(f"{name} {value}" for name, value in sorted(outcomes.items())))
    log(f"{len(divide_replays)} replays of divide bundles, {len(other_replays)} of other bundles")
    if divide_replays:
        worst = max(divide_replays)
        log(f"worst divide replay {worst[0]} cycles ({worst[1]})")
    over = [item for item in divide_replays + other_replays if item[0] > args.replay_limit]

    reasons = []
    if rows != count:
        reasons.append(f"{count - rows} injections without a verdict")
    if failures:
        reasons.append(f"{len(failures)} runs failed, first {failures[0][0]}: {','.join(failures[0][1])}")
    if not divide_replays:
        reasons.append("no divide bundle was replayed")
    if over:
        reasons.append(f"{len(over)} replays over {args.replay_limit} cycles, worst {max(over)[0]}")
    if reasons:
        for reason in reasons:
            log("FAIL: " + reason)
        return 1
    log("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
