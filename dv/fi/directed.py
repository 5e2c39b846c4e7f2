#!/usr/bin/env python3
"""Directed upsets for the mission corner cases"""

import argparse
import csv
import os
import subprocess
import sys

from campaign import mandatory_cfg
from run_programs import program_plusargs

# Case name, program, flop, bit, delays of a second upset after the first withhold (none for one
# upset), and the fewest withholds that one run of the case must show
CASES = (
    # A mismatch in lane 0's CK record (exception value, bit 0) hits every group of the loop,
    # whose bundles each hold a store in slot 0 and a taken branch in the last slot.
    ("branch_and_store", "fi_branch_store", "dut.u_core.u_execute.g_lane[0].u_lane.u_ex2.ck_payload_q", 2, None, 1),
    # The same mismatch, then again while the bundle replays.
    ("second_upset_in_replay", "fi_branch_store", "dut.u_core.u_execute.g_lane[0].u_lane.u_ex2.ck_payload_q", 2,
     range(0, 9), 2),
    # The ECC flag of lane 0's read ports in RR, so only one lane of the pair sees an error.
    ("ecc_on_one_port", "fi_branch_store", "dut.u_core.u_execute.u_rr_stage.ecc_err_q", 0, None, 1),
    # The same mismatch in split bundles whose second group reads a CSR, so a replay of that
    # group serializes behind the byte store its first group committed.
    ("serial_after_store", "fi_serial_store", "dut.u_core.u_execute.g_lane[0].u_lane.u_ex2.ck_payload_q", 2, None, 1),
    # A data bit of the checker's WB store-data codeword and a bit of one strobe copy, held after
    # the compare for slot 0's store. Both are corrected without a withhold.
    ("wb_store_data", "load_store", "dut.u_core.u_check_commit.u_checker.st_cw_q", 21, None, 0),
    ("wb_store_strobe", "load_store", "dut.u_core.u_check_commit.u_checker.u_st_strb.copy_q", 1, None, 0),
    # The valid bit of the highest lane in WB (the top bit of the register) around split divide
    # bundles. In an empty WB stage the voted group bit masks it, so no waiting divide is
    # flushed, and in a real group it withholds that group.
    ("wb_valid", "div_replay", "dut.u_core.u_check_commit.u_checker.wb_q", 3471, None, 1),
    # One copy of the voted group bit, masked in every cycle
    ("wb_group_copy", "div_replay", "dut.u_core.u_check_commit.u_checker.u_wb_group.copy_q", 0, None, 0),
    # The CK valid bit of the highest lane around the same divides. The voted CK group bit masks
    # it in an empty CK stage, so no waiting divide is flushed, and in a real group the lane's
    # pair disagrees.
    ("ck_valid", "div_replay", "dut.u_core.u_execute.g_lane[7].u_lane.u_ex2.ck_valid_q", 0, None, 1),
    ("ck_group_copy", "div_replay", "dut.u_core.u_check_commit.u_ck_group.copy_q", 1, None, 0),
    # Bit 2 of the destination register in lane 5's EX2 record, on a program whose phase table
    # selects off and opportunistic regions. The campaign's copy of the table holds them in
    # mandatory mode, so slot 5 of a divide bundle waiting in EX2 has a shadow there.
    ("phase_table_mandatory", "randiss_large_3", "dut.u_core.u_execute.g_lane[5].u_lane.ex2_q", 198, None, 1),
)
REPLAY_LIMIT = 10

# Cycles between two upsets of a sweep, where every cycle would take too long
STEPS = {"phase_table_mandatory": 16}


def log(message):
    print(f"fi-directed: {message}", flush=True)


def golden(args, program, path):
    elf = os.path.join(args.elf_dir, program + ".elf")
    result = subprocess.run([args.harness, f"+elf={elf}", "+mode=mand", *args.plusargs[program],
                             f"+fi_golden_out={path}"], capture_output=True, text=True, timeout=600)
    if result.returncode != 0:
        log(f"FAIL: golden run of {program} failed")
        print(result.stdout[-2000:])
        return None
    window = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] in ("first_commit", "last_commit"):
                window[fields[0]] = int(fields[1])
    return window["first_commit"], window["last_commit"]


def run_case(args, name, program, flop, bit, delays, gold_path, first, last):
    base = os.path.join(args.out_dir, name)
    with open(base + ".list", "w") as handle:
        number = 0
        step = STEPS.get(name, 1 if delays is None else 4)
        for cycle in range(max(1, first - 8), last + 1, step):
            for delay in (delays or [None]):
                second = "" if delay is None else f" {flop} {bit} {delay}"
                handle.write(f"{name}{number:05d} {flop} {bit} {cycle}{second}\n")
                number += 1
    elf = os.path.join(args.elf_dir, program + ".elf")
    command = [args.harness, f"+elf={elf}", "+mode=mand", *args.plusargs[program], f"+fi_golden={gold_path}",
               f"+fi_list={base}.list", f"+fi_out={base}.csv", "+fi_wall=60"]
    with open(base + ".log", "w") as handle:
        status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=3600).returncode
    rows = []
    if os.path.exists(base + ".csv"):
        with open(base + ".csv") as handle:
            rows = [fields for fields in csv.reader(handle) if len(fields) >= 13]
    problems = []
    if status != 0 or not rows or len(rows) != number:
        problems.append(f"harness status {status}, {len(rows)} of {number} runs classified")
    outcomes = {}
    most_withholds = 0
    worst = 0
    for fields in rows:
        outcomes[fields[4]] = outcomes.get(fields[4], 0) + 1
        if fields[4] not in ("masked", "corrected"):
            problems.append(f"{fields[0]} cycle {fields[3]}: {fields[4]}: {fields[12]}")
        most_withholds = max(most_withholds, int(fields[6] or 0))
        for item in fields[11].split():
            cycles = item.split(":", 1)[0]
            if cycles != "open":
                worst = max(worst, int(cycles))
    if most_withholds < args.need[name]:
        problems.append(f"no run showed {args.need[name]} withholds")
    # An episode runs from the first mismatch to the next clean commit, so a second upset
    # during the replay is allowed a second replay's budget
    if worst > REPLAY_LIMIT * args.need[name]:
        problems.append(f"a replay took {worst} cycles")
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(outcomes.items()))
    log(f"{name}: {len(rows)} runs ({summary}), at most {most_withholds} withholds, worst replay {worst} cycles")
    for problem in problems[:10]:
        log(f"  {problem}")
    return not problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--elf-dir", required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--cases", default="dv/tests/cases", help="folder of the programs' sidecars")
    args = parser.parse_args()
    args.need = {name: need for name, _, _, _, _, need in CASES}
    os.makedirs(args.out_dir, exist_ok=True)

    # Give each program its sidecars as the campaign does, with the checking modes set to mandatory
    args.plusargs = {}
    for program in sorted({case[1] for case in CASES}):
        words = program_plusargs(args.cases, os.path.join(args.elf_dir, program + ".elf"))
        for index, word in enumerate(words):
            if word.startswith("+cfg_file="):
                copy = os.path.join(args.out_dir, "cfg", program + ".cfg")
                mandatory_cfg(word.split("=", 1)[1], copy)
                words[index] = f"+cfg_file={copy}"
        args.plusargs[program] = words
        if words:
            log(f"{program}: {' '.join(words)}")

    # Golden run of each program
    windows = {}
    for program in sorted({case[1] for case in CASES}):
        gold_path = os.path.join(args.out_dir, program + ".gold")
        window = golden(args, program, gold_path)
        if window is None:
            return 1
        windows[program] = (gold_path, window)
        log(f"golden {program}: commits from cycle {window[0]} to {window[1]}")

    # Sweep every case over the commit window of its program
    passed = True
    for name, program, flop, bit, delays, _ in CASES:
        gold_path, window = windows[program]
        passed &= run_case(args, name, program, flop, bit, delays, gold_path, *window)
    log("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
