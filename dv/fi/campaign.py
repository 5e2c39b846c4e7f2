#!/usr/bin/env python3
"""Fault-injection campaign"""

import argparse
import collections
import concurrent.futures
import csv
import os
import random
import subprocess
import sys
import time

OUTCOMES = ("masked", "corrected", "data", "flow", "simulation")
FLOP_CLASSES = ("pipeline", "regfile", "tcm")
REGFILE_STORAGE = (".u_regfile.regs_q", ".u_accfile.accs_q")
CAUSES = {0: "none", 1: "mismatch", 2: "ecc", 3: "control", 4: "resume_pc"}


def log(message):
    print(f"campaign: {message}", flush=True)


def read_golden(path):
    golden = {"fetched": [], "accessed": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] in ("cycles", "first_commit", "last_commit"):
                golden[fields[0]] = int(fields[1])
            elif fields[0] == "F":
                golden["fetched"].append(int(fields[1], 16))
            elif fields[0] == "M":
                golden["accessed"].append(int(fields[1], 16))
    return golden


def read_flops(path):
    classes = {"pipeline": [], "regfile": []}
    with open(path) as handle:
        for line in handle:
            name, width, elements = line.split()
            flop_class = "regfile" if name.endswith(REGFILE_STORAGE) else "pipeline"
            classes[flop_class].append((name, int(width), int(elements)))
    return classes


class FlopDraw:
    """Uniform draw over every bit of a set of flop variables"""

    def __init__(self, flops):
        self.flops = flops
        self.bits = [width * elements for _, width, elements in flops]
        self.total = sum(self.bits)

    def draw(self, rng):
        pick = rng.randrange(self.total)
        for (name, width, elements), bits in zip(self.flops, self.bits):
            if pick < bits:
                element, bit = divmod(pick, width)
                return (f"{name}[{element}]" if elements > 1 else name), bit
            pick -= bits
        raise AssertionError("draw out of range")


def draw_injections(args, programs, goldens, flops):
    rng = random.Random(args.seed)
    draws = {name: FlopDraw(flops[name]) for name in ("pipeline", "regfile")}
    counts = {"pipeline": args.pipeline, "regfile": args.regfile, "tcm": args.tcm}
    injections = []
    for flop_class in FLOP_CLASSES:
        for number in range(counts[flop_class]):
            program = programs[rng.randrange(len(programs))]
            golden = goldens[program]
            cycle = rng.randint(golden["first_commit"], golden["last_commit"])
            if flop_class == "tcm":
                words = [("itcm", address) for address in golden["fetched"]]
                words += [("dtcm", address) for address in golden["accessed"]]
                tag, address = words[rng.randrange(len(words))]
                target, bit = f"{tag}:0x{address:x}", rng.randrange(39)
            else:
                target, bit = draws[flop_class].draw(rng)
            injections.append({
                "id": f"{flop_class[0]}{number:05d}",
                "program": program,
                "flop_class": flop_class,
                "target": target,
                "bit": bit,
                "cycle": cycle,
            })
    return injections


def run(command, log_path, timeout):
    with open(log_path, "w") as handle:
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
            return result.returncode
        except subprocess.TimeoutExpired:
            return "timeout"


def golden_run(args, program):
    elf = os.path.join(args.elf_dir, program + ".elf")
    path = os.path.join(args.out_dir, "golden", program + ".gold")
    command = [args.harness, f"+elf={elf}", "+mode=mand", f"+seed={args.harness_seed}", f"+fi_golden_out={path}"]
    status = run(command, path + ".log", args.batch_timeout)
    if status != 0:
        return program, None
    return program, path


def batch_run(args, batch_number, program, golden_path, batch):
    base = os.path.join(args.out_dir, "batches", f"{batch_number:04d}_{program}")
    with open(base + ".list", "w") as handle:
        for injection in batch:
            handle.write(f"{injection['id']} {injection['target']} {injection['bit']} {injection['cycle']}\n")
    elf = os.path.join(args.elf_dir, program + ".elf")
    command = [args.harness, f"+elf={elf}", "+mode=mand", f"+seed={args.harness_seed}",
               f"+fi_golden={golden_path}", f"+fi_list={base}.list", f"+fi_out={base}.csv",
               f"+fi_wall={args.run_timeout}"]
    status = run(command, base + ".log", args.batch_timeout)
    rows = {}
    if os.path.exists(base + ".csv"):
        with open(base + ".csv") as handle:
            for fields in csv.reader(handle):
                if len(fields) >= 13:
                    rows[fields[0]] = fields
    return batch_number, status, rows


def latencies(text):
    episodes = []
    for item in text.split():
        cycles, cause = item.split(":", 1)
        if cycles == "open":
            continue
        code = int("".join(ch for ch in cause if ch.isdigit()) or 0)
        episodes.append((int(cycles), CAUSES.get(code, str(code)), "m" in cause, "d" in cause))
    return episodes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--flops", required=True, help="flop list written by the harness (+fi_flops)")
    parser.add_argument("--elf-dir", required=True)
    parser.add_argument("--programs", required=True, help="program names, separated by spaces")
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--pipeline", type=int, default=0)
    parser.add_argument("--regfile", type=int, default=0)
    parser.add_argument("--tcm", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--harness-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--batch-size", type=int, default=50)
    parser.add_argument("--run-timeout", type=int, default=120, help="wall-clock seconds per injection run")
    parser.add_argument("--batch-timeout", type=int, default=3600)
    parser.add_argument("--allowance", choices=("smoke", "ci", "full"), required=True)
    parser.add_argument("--replay-limit", type=int, default=10)
    args = parser.parse_args()
    args.jobs = max(1, min(args.jobs, 4))
    started = time.time()

    # Prepare the folders
    for folder in ("golden", "batches"):
        os.makedirs(os.path.join(args.out_dir, folder), exist_ok=True)
    programs = args.programs.split()
    flops = read_flops(args.flops)
    log(f"{len(flops['pipeline'])} pipeline and {len(flops['regfile'])} register-file flop variables, "
        f"{sum(w * e for _, w, e in flops['pipeline'])} and {sum(w * e for _, w, e in flops['regfile'])} bits")
    if not flops["pipeline"] or not flops["regfile"]:
        log("FAIL: a flop class is empty")
        return 1

    # Golden runs
    goldens = {}
    golden_paths = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for program, path in pool.map(lambda name: golden_run(args, name), programs):
            if path is None:
                log(f"FAIL: golden run of {program} failed, see {os.path.join(args.out_dir, 'golden', program)}.gold.log")
                return 1
            golden_paths[program] = path
            goldens[program] = read_golden(path)
            log(f"golden {program}: {goldens[program]['cycles']} cycles, commits from cycle "
                f"{goldens[program]['first_commit']} to {goldens[program]['last_commit']}")

    # Draw the injections and split them into batches per program
    injections = draw_injections(args, programs, goldens, flops)
    log(f"{len(injections)} injections drawn with seed {args.seed}")
    per_program = collections.defaultdict(list)
    for injection in injections:
        per_program[injection["program"]].append(injection)
    batches = []
    for program in programs:
        items = sorted(per_program[program], key=lambda item: item["cycle"])
        for start in range(0, len(items), args.batch_size):
            batches.append((program, items[start:start + args.batch_size]))

    # Run the batches, at most four harness processes at once
    results = {}
    done = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(batch_run, args, number, program, golden_paths[program], batch)
                   for number, (program, batch) in enumerate(batches)]
        for future in concurrent.futures.as_completed(futures):
            number, status, rows = future.result()
            results.update(rows)
            done += len(batches[number][1])
            if status != 0:
                log(f"batch {number} ({batches[number][0]}) ended with status {status}")
            log(f"{done} of {len(injections)} injections run, {time.time() - started:.0f} s")

    # Merge into one table
    table_path = os.path.join(args.out_dir, "results.csv")
    counts = collections.Counter()
    per_class = collections.defaultdict(collections.Counter)
    failures = []
    unclassified = []
    replays = []
    with open(table_path, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "program", "flop_class", "target", "bit", "cycle", "outcome", "end_cycle",
                         "withholds", "mismatches", "corrected_pulses", "assertions", "latent_bits",
                         "replays", "detail"])
        for injection in injections:
            fields = results.get(injection["id"])
            if fields is None:
                fields = [injection["id"], injection["target"], str(injection["bit"]), str(injection["cycle"]),
                          "missing", "", "", "", "", "", "", "", "no verdict from the harness"]
            outcome = fields[4]
            writer.writerow([injection["id"], injection["program"], injection["flop_class"]] + fields[1:])
            counts[outcome] += 1
            per_class[injection["flop_class"]][outcome] += 1
            if outcome not in OUTCOMES:
                unclassified.append((injection, fields))
            elif outcome in ("data", "flow", "simulation"):
                failures.append((injection, fields))
            for episode in latencies(fields[11]):
                replays.append((episode, injection))

    # Replay latency, divides apart because their replay divides again
    timed = [(episode, injection) for episode, injection in replays if not episode[3]]
    divides = [(episode, injection) for episode, injection in replays if episode[3]]
    over = [(episode, injection) for episode, injection in timed if episode[0] > args.replay_limit]
    worst = max(timed, key=lambda item: item[0][0]) if timed else None
    by_cause = collections.defaultdict(list)
    for episode, _ in timed:
        by_cause[episode[1]].append(episode[0])

    # Allowance
    total = len(injections)
    pipeline_failures = per_class["pipeline"]["data"] + per_class["pipeline"]["flow"]
    storage_failures = sum(per_class[name]["data"] + per_class[name]["flow"] for name in ("regfile", "tcm"))
    all_failures = pipeline_failures + storage_failures
    reasons = []
    if unclassified:
        reasons.append(f"{len(unclassified)} runs unclassified")
    if counts["simulation"]:
        reasons.append(f"{counts['simulation']} simulation failures")
    if storage_failures:
        reasons.append(f"{storage_failures} data or flow failures from register-file or TCM flips")
    if args.allowance == "smoke" and all_failures:
        reasons.append(f"{all_failures} data or flow failures, none allowed")
    if args.allowance == "ci" and all_failures > 1:
        reasons.append(f"{all_failures} data or flow failures, at most 1 allowed")
    if args.allowance == "full":
        pipeline_runs = max(1, sum(per_class["pipeline"].values()))
        if pipeline_failures >= 0.001 * pipeline_runs:
            reasons.append(f"{pipeline_failures} pipeline data or flow failures, fewer than 0.1 % allowed")
        if per_class["pipeline"]["flow"] >= 0.0005 * pipeline_runs:
            reasons.append(f"{per_class['pipeline']['flow']} pipeline flow failures, fewer than 0.05 % allowed")
    if over:
        reasons.append(f"{len(over)} replays over {args.replay_limit} cycles")
    if not timed:
        reasons.append("no replay was measured")

    # Summary
    lines = [f"Fault-injection campaign ({args.allowance}), seed {args.seed}, {total} injections on "
             f"{', '.join(programs)}", ""]
    lines.append(f"{'flop class':<12}" + "".join(f"{name:>12}" for name in OUTCOMES + ("unclassified",)))
    for flop_class in FLOP_CLASSES + ("all",):
        row = counts if flop_class == "all" else per_class[flop_class]
        other = sum(value for key, value in row.items() if key not in OUTCOMES)
        lines.append(f"{flop_class:<12}" + "".join(f"{row[name]:>12}" for name in OUTCOMES) + f"{other:>12}")
    lines.append("")
    lines.append(f"Replays measured: {len(timed)} (divides apart: {len(divides)})")
    for cause, values in sorted(by_cause.items()):
        lines.append(f"  {cause}: {len(values)} replays, worst {max(values)} cycles, "
                     f"mean {sum(values) / len(values):.1f}")
    if worst:
        episode, injection = worst
        lines.append(f"Worst replay: {episode[0]} cycles ({episode[1]}), {injection['id']} {injection['target']} "
                     f"bit {injection['bit']} cycle {injection['cycle']} on {injection['program']}")
    if divides:
        lines.append(f"Worst divide replay: {max(episode[0] for episode, _ in divides)} cycles")
    silent = [injection for injection, fields in ((i, results.get(i["id"])) for i in injections)
              if fields and "without a withhold" in fields[12]]
    if silent:
        lines.append(f"TCM words corrected in place without a withhold or fault_corrected_o: {len(silent)} "
                     f"(first {silent[0]['id']} {silent[0]['target']} bit {silent[0]['bit']} cycle "
                     f"{silent[0]['cycle']} on {silent[0]['program']})")
    lines.append("")
    if failures:
        lines.append("Failures:")
        for injection, fields in failures:
            lines.append(f"  {injection['id']} {fields[4]}: {injection['target']} bit {injection['bit']} cycle "
                         f"{injection['cycle']} on {injection['program']}: {fields[12]}")
        lines.append("")
    if unclassified:
        lines.append("Unclassified:")
        for injection, fields in unclassified[:20]:
            lines.append(f"  {injection['id']} {fields[4]}: {injection['target']} bit {injection['bit']} cycle "
                         f"{injection['cycle']} on {injection['program']}: {fields[-1]}")
        lines.append("")
    lines.append(f"Results: {table_path}")
    lines.append(f"Time: {time.time() - started:.0f} s")
    lines.append("FAIL: " + "; ".join(reasons) if reasons else "PASS")
    summary = "\n".join(lines) + "\n"
    with open(os.path.join(args.out_dir, "summary.txt"), "w") as handle:
        handle.write(summary)
    print(summary, end="")
    return 1 if reasons else 0


if __name__ == "__main__":
    sys.exit(main())
