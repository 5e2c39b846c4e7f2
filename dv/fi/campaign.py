#!/usr/bin/env python3
"""Fault-injection campaign"""

import argparse
import collections
import concurrent.futures
import csv
import hashlib
import json
import os
import random
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))
from run_programs import program_plusargs  # noqa: E402

OUTCOMES = ("masked", "corrected", "data", "flow", "hang", "simulation")
FLOP_CLASSES = ("pipeline", "regfile", "tcm")
REGFILE_STORAGE = (".u_regfile.regs_q", ".u_accfile.accs_q")
CAUSES = {0: "none", 1: "mismatch", 2: "ecc", 3: "control", 4: "resume_pc"}
ROW_FIELDS = 13
SIDECAR_SUFFIXES = (".cfg", ".flip", ".irq", ".dbg")

# Stimulus that the harness times by cycle, or upsets and forces that the golden run itself would
# withhold. An injection that delays the program meets such stimulus at another point of it.
STIMULUS = {
    "irq_file": "interrupt", "irq_random": "interrupt", "irq_after_store": "interrupt",
    "dma": "DMA", "dma_mailbox": "DMA", "dma_data": "DMA", "dma_race": "DMA", "dma_race_lanes": "DMA",
    "dbg_file": "debug",
    "core_reset": "reset", "bus_reset": "reset", "dbg_reset": "reset", "cfg_traffic": "reset", "cfg_edge": "reset",
    "flip_file": "flip", "flop_flip": "flip", "gpr_upset": "flip", "gpr_upset_mark": "flip", "acc_upset": "flip",
    "dtcm_row_upset": "flip", "flag_upset": "flip",
    "mismatch_force": "force", "device_force": "force", "stuck_lane": "force", "stuck_bit": "force",
    "stuck_value": "force", "stuck_detect_mand": "force", "div_stuck_lane": "force", "div_stuck_engine": "force",
    "selftest_stuck": "force", "safety_preset": "force", "allow_mismatch": "force", "syndrome_pc_moved": "force",
}

# Settings that hold for the whole run, which every injection run repeats from reset
SETTINGS = ("cfg_file", "device_bus", "icache", "bus_ready", "bus_delay", "bus_delay_min", "device_read_delays",
            "refill_delay", "refill_error", "local_window",
            "dtcm_replay_first", "max_cycles", "safety", "irq_bound", "units")


# Configuration registers that select a checking mode
CFG_MODE = 0x000
PHASE_BASE = 0x400
PHASE_LIMIT = 0x800
PHASE_STRIDE = 16
PHASE_CTRL = 8
MODE_MANDATORY = 2


def log(message):
    print(f"campaign: {message}", flush=True)


def stimulus_of(plusargs):
    """The plusargs that an injection run cannot replay, each with its kind"""
    found = []
    for word in plusargs:
        name = word[1:].split("=", 1)[0]
        if name in STIMULUS:
            found.append((word, STIMULUS[name]))
        elif name not in SETTINGS:
            found.append((word, "not known to replay"))
    return found


def mandatory_write(address, data):
    """A configuration write with the checking mode that it selects set to mandatory"""
    if address == CFG_MODE:
        return (data & ~0x3) | MODE_MANDATORY
    if PHASE_BASE <= address < PHASE_LIMIT and (address - PHASE_BASE) % PHASE_STRIDE == PHASE_CTRL:
        return (data & ~0x6) | (MODE_MANDATORY << 1)
    return data


def mandatory_cfg(source, target):
    """Copy a program's configuration writes with every mode field set to mandatory; count the changes"""
    changed = 0
    lines = []
    with open(source) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 2:
                address, data = int(fields[0], 0), int(fields[1], 0)
                mandatory = mandatory_write(address, data)
                if mandatory != data:
                    changed += 1
                    line = f"0x{address:03x} 0x{mandatory:08x}  # mode set to mandatory, was 0x{data:08x}\n"
            lines.append(line)
    os.makedirs(os.path.dirname(target), exist_ok=True)
    with open(target, "w") as handle:
        handle.writelines(lines)
    return changed


def read_golden(path):
    golden = {"fetched": [], "accessed": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] in ("cycles", "first_commit", "last_commit", "outside_mandatory"):
                golden[fields[0]] = int(fields[1])
            elif fields[0] == "F":
                golden["fetched"].append(int(fields[1], 16))
            elif fields[0] == "M":
                golden["accessed"].append(int(fields[1], 16))
    for key in ("cycles", "first_commit", "last_commit", "outside_mandatory"):
        if key not in golden:
            raise ValueError(f"{path} has no {key} line")
    return golden


def read_flops(path):
    classes = {"pipeline": [], "regfile": []}
    with open(path) as handle:
        for line in handle:
            name, width, elements = line.split()
            flop_class = "regfile" if name.endswith(REGFILE_STORAGE) else "pipeline"
            classes[flop_class].append((name, int(width), int(elements)))
    return classes


def file_digest(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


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
    """Run one harness process, returning its status and the CPU seconds it and its runs used"""
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
        timer = threading.Timer(timeout, process.kill)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if os.WIFSIGNALED(status):
        return "killed", cpu
    return process.returncode, cpu


def golden_run(args, state_dir, program):
    elf = os.path.join(args.elf_dir, program + ".elf")
    path = os.path.join(state_dir, "golden", program + ".gold")
    if os.path.exists(path + ".done"):
        return program, path, True
    command = [args.harness, f"+elf={elf}", "+mode=mand", f"+seed={args.harness_seed}",
               *args.plusargs[program], f"+fi_golden_out={path}"]
    status, _ = run(command, path + ".log", args.batch_timeout)
    if status != 0:
        return program, None, False
    with open(path + ".done", "w") as handle:
        handle.write("0\n")
    return program, path, False


def batch_lines(batch):
    return [f"{item['id']} {item['target']} {item['bit']} {item['cycle']}\n" for item in batch]


def read_rows(path):
    rows = {}
    if os.path.exists(path):
        with open(path) as handle:
            for fields in csv.reader(handle):
                if len(fields) >= ROW_FIELDS:
                    rows[fields[0]] = fields
    return rows


def finished_batch(base, batch):
    """Rows of a batch that a previous run completed with the same injections, or None"""
    try:
        with open(base + ".list") as handle:
            if handle.readlines() != batch_lines(batch):
                return None
        with open(base + ".done") as handle:
            record = json.load(handle)
    except (OSError, ValueError):
        return None
    rows = read_rows(base + ".csv")
    if set(rows) != {item["id"] for item in batch} or timed_out(rows):
        return None
    return rows, record


def timed_out(rows):
    """Whether a run of the batch hit the wall-clock limit, which a busy machine can cause"""
    return any(fields[4] == "timeout" for fields in rows.values())


def batch_run(args, state_dir, batch_number, program, golden_path, batch):
    base = os.path.join(state_dir, "batches", f"{batch_number:04d}_{program}")
    previous = finished_batch(base, batch)
    if previous is not None:
        rows, record = previous
        return batch_number, 0, rows, record["cpu"], record["wall"], True
    for suffix in (".done", ".csv"):
        if os.path.exists(base + suffix):
            os.remove(base + suffix)
    with open(base + ".list", "w") as handle:
        handle.writelines(batch_lines(batch))
    elf = os.path.join(args.elf_dir, program + ".elf")
    command = [args.harness, f"+elf={elf}", "+mode=mand", f"+seed={args.harness_seed}", *args.plusargs[program],
               f"+fi_golden={golden_path}", f"+fi_list={base}.list", f"+fi_out={base}.csv",
               f"+fi_wall={args.run_timeout}"]
    started = time.time()
    status, cpu = run(command, base + ".log", args.batch_timeout)
    wall = time.time() - started
    rows = read_rows(base + ".csv")

    # Mark the batch finished only when every injection has its row, and run a batch with a
    # wall-clock time-out again on the next call
    if status == 0 and set(rows) == {item["id"] for item in batch} and not timed_out(rows):
        with open(base + ".done", "w") as handle:
            json.dump({"status": status, "cpu": cpu, "wall": wall, "runs": len(batch)}, handle)
    return batch_number, status, rows, cpu, wall, False


def latencies(text):
    episodes = []
    for item in text.split():
        cycles, cause = item.split(":", 1)
        code = int("".join(ch for ch in cause if ch.isdigit()) or 0)
        episodes.append((None if cycles == "open" else int(cycles), CAUSES.get(code, str(code)), "m" in cause,
                         "d" in cause))
    return episodes


def outcome_of(fields):
    # A run that did not end within the bound is a flow failure, reported apart as a hang
    if fields[4] == "flow" and fields[12].startswith("no end within"):
        return "hang"
    return fields[4]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--flops", required=True, help="flop list written by the harness (+fi_flops)")
    parser.add_argument("--elf-dir", required=True)
    parser.add_argument("--cases", default="dv/tests/cases", help="folder of the programs' sidecars")
    parser.add_argument("--programs", required=True, help="program names, separated by spaces")
    parser.add_argument("--left-out", default="",
                        help="programs left out for stimulus that the injection runs cannot replay")
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--pipeline", type=int, default=0)
    parser.add_argument("--regfile", type=int, default=0)
    parser.add_argument("--tcm", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--harness-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--batch-size", type=int, default=50)
    parser.add_argument("--limit", type=int, default=0, help="run only the first N batches, to try a campaign")
    parser.add_argument("--run-timeout", type=int, default=120, help="wall-clock seconds per injection run")
    parser.add_argument("--batch-timeout", type=int, default=7200)
    parser.add_argument("--allowance", choices=("smoke", "ci", "full"), required=True)
    parser.add_argument("--replay-limit", type=int, default=10)
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)
    started = time.time()

    # Sidecar plusargs of every program, as the program runner gives them
    programs = args.programs.split()
    args.plusargs = {name: program_plusargs(args.cases, os.path.join(args.elf_dir, name + ".elf"))
                     for name in programs}
    refused = [(name, stimulus_of(args.plusargs[name])) for name in programs if stimulus_of(args.plusargs[name])]
    for name, found in refused:
        log(f"FAIL: {name} has stimulus that the injection runs cannot replay: "
            + ", ".join(f"{word} ({kind})" for word, kind in found))
    if refused:
        return 1

    # Run every region in mandatory mode
    # A program's phase table or CFG_MODE write would run some bundles in off or opportunistic
    # mode, where an unchecked slot cannot catch an upset. The copy keeps every other write.
    for name in programs:
        for index, word in enumerate(args.plusargs[name]):
            if word.startswith("+cfg_file="):
                copy = os.path.join(args.out_dir, "cfg", name + ".cfg")
                changed = mandatory_cfg(word.split("=", 1)[1], copy)
                args.plusargs[name][index] = f"+cfg_file={copy}"
                if changed:
                    log(f"{name}: {changed} configuration writes set to mandatory mode")
    for name in programs:
        if args.plusargs[name]:
            log(f"{name}: {' '.join(args.plusargs[name])}")

    # Check that each program left out has such stimulus
    left_out = args.left_out.split()
    unfounded = [name for name in left_out
                 if not stimulus_of(program_plusargs(args.cases, os.path.join(args.elf_dir, name + ".elf")))]
    if unfounded:
        log(f"FAIL: left out without stimulus that the injection runs cannot replay: {' '.join(unfounded)}")
        return 1
    if left_out:
        log(f"{len(programs)} programs, {len(left_out)} left out for stimulus that the injection runs cannot replay")

    # Key the saved results by everything that decides them, so a resumed campaign reuses only
    # batches of the same harness, flop list, programs, sidecars, counts and seed
    flops = read_flops(args.flops)
    log(f"{len(flops['pipeline'])} pipeline and {len(flops['regfile'])} register-file flop variables, "
        f"{sum(w * e for _, w, e in flops['pipeline'])} and {sum(w * e for _, w, e in flops['regfile'])} bits")
    if not flops["pipeline"] or not flops["regfile"]:
        log("FAIL: a flop class is empty")
        return 1
    identity = {
        "harness": file_digest(args.harness),
        "flops": file_digest(args.flops),
        "elfs": {name: file_digest(os.path.join(args.elf_dir, name + ".elf")) for name in programs},
        "plusargs": args.plusargs,
        "sidecars": {word.split("=", 1)[1]: file_digest(word.split("=", 1)[1])
                     for words in args.plusargs.values() for word in words if word.endswith(SIDECAR_SUFFIXES)},
        "seed": args.seed,
        "harness_seed": args.harness_seed,
        "counts": [args.pipeline, args.regfile, args.tcm],
        "batch_size": args.batch_size,
    }
    key = hashlib.sha256(json.dumps(identity, sort_keys=True).encode()).hexdigest()[:12]
    state_dir = os.path.join(args.out_dir, "state", key)
    for folder in ("golden", "batches"):
        os.makedirs(os.path.join(state_dir, folder), exist_ok=True)
    with open(os.path.join(state_dir, "identity.json"), "w") as handle:
        json.dump(identity, handle, indent=1, sort_keys=True)
    log(f"results kept in {state_dir}, {args.jobs} harness processes at once")

    # Golden runs
    goldens = {}
    golden_paths = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for program, path, reused in pool.map(lambda name: golden_run(args, state_dir, name), programs):
            if path is None:
                log(f"FAIL: golden run of {program} failed, see {os.path.join(state_dir, 'golden', program)}.gold.log")
                return 1
            golden_paths[program] = path
            goldens[program] = read_golden(path)
            log(f"golden {program}{' (kept)' if reused else ''}: {goldens[program]['cycles']} cycles, commits "
                f"from cycle {goldens[program]['first_commit']} to {goldens[program]['last_commit']}")

    # Refuse a program that still leaves mandatory mode, through table writes of its own
    outside = [(name, goldens[name]["outside_mandatory"]) for name in programs if goldens[name]["outside_mandatory"]]
    for name, bundles in outside:
        log(f"FAIL: {name} ran {bundles} bundles outside mandatory mode in its golden run")
    if outside:
        return 1

    # Draw the injections and split them into batches per program
    injections = draw_injections(args, programs, goldens, flops)
    log(f"{len(injections)} injections drawn with seed {args.seed}")
    per_program = collections.defaultdict(list)
    for injection in injections:
        per_program[injection["program"]].append(injection)
    batches = []
    for program in programs:
        items = sorted(per_program[program], key=lambda item: (item["cycle"], item["id"]))
        for start in range(0, len(items), args.batch_size):
            batches.append((program, items[start:start + args.batch_size]))
    selected = range(len(batches)) if not args.limit else range(min(args.limit, len(batches)))
    if args.limit:
        injections = [item for number in selected for item in batches[number][1]]
        log(f"limited to the first {len(selected)} of {len(batches)} batches, {len(injections)} injections")

    # Run the batches, longest programs first so the last ones do not straggle
    order = sorted(selected, key=lambda number: -goldens[batches[number][0]]["cycles"])
    results = {}
    done = 0
    kept = 0
    cpu_total = 0.0
    cpu_runs = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(batch_run, args, state_dir, number, batches[number][0],
                               golden_paths[batches[number][0]], batches[number][1]) for number in order]
        for future in concurrent.futures.as_completed(futures):
            number, status, rows, cpu, wall, reused = future.result()
            results.update(rows)
            size = len(batches[number][1])
            done += size
            if reused:
                kept += size
            if status == 0 and len(rows) == size:
                cpu_total += cpu
                cpu_runs += size
            if status != 0:
                log(f"batch {number} ({batches[number][0]}) ended with status {status}")
            log(f"{done} of {len(injections)} injections {'kept' if reused else 'run'}, batch {number} "
                f"({batches[number][0]}) {wall:.0f} s, {time.time() - started:.0f} s in all")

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
            outcome = outcome_of(fields)
            writer.writerow([injection["id"], injection["program"], injection["flop_class"]] + fields[1:])
            counts[outcome] += 1
            per_class[injection["flop_class"]][outcome] += 1
            if outcome not in OUTCOMES:
                unclassified.append((injection, fields))
            elif outcome not in ("masked", "corrected"):
                failures.append((injection, fields, outcome))
            for episode in latencies(fields[11]):
                replays.append((episode, injection))

    # Replay latency of every replay, divides included
    timed = [(episode, injection) for episode, injection in replays if episode[0] is not None]
    unfinished = [(episode, injection) for episode, injection in replays if episode[0] is None]
    over = [(episode, injection) for episode, injection in timed if episode[0] > args.replay_limit]
    worst = max(timed, key=lambda item: item[0][0]) if timed else None
    by_cause = collections.defaultdict(list)
    for episode, _ in timed:
        by_cause[episode[1]].append(episode[0])
    divides = [episode[0] for episode, _ in timed if episode[3]]
    failed_ids = {injection["id"] for injection, _, _ in failures}

    # Allowance
    total = len(injections)
    pipeline_failures = sum(per_class["pipeline"][name] for name in ("data", "flow", "hang"))
    pipeline_flow = per_class["pipeline"]["flow"] + per_class["pipeline"]["hang"]
    storage_failures = sum(per_class[name][kind] for name in ("regfile", "tcm") for kind in ("data", "flow", "hang"))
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
        if pipeline_flow >= 0.0005 * pipeline_runs:
            reasons.append(f"{pipeline_flow} pipeline flow failures, fewer than 0.05 % allowed")
    if over:
        reasons.append(f"{len(over)} replays over {args.replay_limit} cycles")
    open_in_passing = [(episode, injection) for episode, injection in unfinished if injection["id"] not in failed_ids]
    if open_in_passing:
        reasons.append(f"{len(open_in_passing)} replays without a commit in runs that ended")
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
    lines.append(f"Replays measured: {len(timed)}, {len(divides)} of them of divide bundles")
    for cause, values in sorted(by_cause.items()):
        lines.append(f"  {cause}: {len(values)} replays, worst {max(values)} cycles, "
                     f"mean {sum(values) / len(values):.1f}")
    if worst:
        episode, injection = worst
        lines.append(f"Worst replay: {episode[0]} cycles ({episode[1]}{', divide' if episode[3] else ''}), "
                     f"{injection['id']} {injection['target']} bit {injection['bit']} cycle {injection['cycle']} "
                     f"on {injection['program']}")
    if divides:
        lines.append(f"Worst divide replay: {max(divides)} cycles")
    for episode, injection in over:
        lines.append(f"  over the limit: {episode[0]} cycles ({episode[1]}{', divide' if episode[3] else ''}), "
                     f"{injection['id']} {injection['target']} bit {injection['bit']} cycle {injection['cycle']} "
                     f"on {injection['program']}")
    for episode, injection in unfinished:
        lines.append(f"  replay without a commit ({episode[1]}): {injection['id']} {injection['target']} bit "
                     f"{injection['bit']} cycle {injection['cycle']} on {injection['program']}")
    silent = [injection for injection, fields in ((i, results.get(i["id"])) for i in injections)
              if fields and "without a withhold" in fields[12]]
    if silent:
        lines.append(f"TCM words corrected in place without a withhold or fault_corrected_o: {len(silent)} "
                     f"(first {silent[0]['id']} {silent[0]['target']} bit {silent[0]['bit']} cycle "
                     f"{silent[0]['cycle']} on {silent[0]['program']})")
    lines.append("")
    if failures:
        lines.append("Failures:")
        for injection, fields, outcome in failures:
            lines.append(f"  {injection['id']} {outcome}: {injection['target']} bit {injection['bit']} cycle "
                         f"{injection['cycle']} on {injection['program']}: {fields[12]}")
        lines.append("")
    if unclassified:
        lines.append("Unclassified:")
        for injection, fields in unclassified[:20]:
            lines.append(f"  {injection['id']} {fields[4]}: {injection['target']} bit {injection['bit']} cycle "
                         f"{injection['cycle']} on {injection['program']}: {fields[-1]}")
        lines.append("")
    if cpu_runs:
        lines.append(f"Cost per run: {cpu_total / cpu_runs:.2f} CPU seconds over {cpu_runs} runs")
    lines.append(f"Batches kept from an earlier run: {kept} injections")
    lines.append(f"Results: {table_path}")
    lines.append(f"Time: {time.time() - started:.0f} s with {args.jobs} harness processes")
    lines.append("FAIL: " + "; ".join(reasons) if reasons else "PASS")
    summary = "\n".join(lines) + "\n"
    with open(os.path.join(args.out_dir, "summary.txt"), "w") as handle:
        handle.write(summary)
    print(summary, end="")
    return 1 if reasons else 0


if __name__ == "__main__":
    sys.exit(main())
