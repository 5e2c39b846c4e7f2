#!/usr/bin/env python3
# Top-level programs in every checking mode

import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MODES = ("off", "opp", "mand")
SUMMARY = re.compile(r"^harness: cycles=(\d+) bundles=(\d+) splits=(\d+)", re.M)
BUILD_LINE = re.compile(r"^harness: build (\w+),", re.M)


def log(message):
    print(message, flush=True)


def read_known(path, build):
    """Known failures of this build: (program, mode) to reason."""
    known = {}
    if not path or not Path(path).exists():
        return known
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 3)
        if len(fields) < 4:
            sys.exit("run_programs: %s line %d needs program, build, mode and reason" % (path, number))
        program, builds, mode, reason = fields
        if mode not in MODES + ("*",):
            sys.exit("run_programs: %s line %d has an unknown mode %s" % (path, number, mode))
        if builds == "*" or build in builds.split(","):
            for each in (MODES if mode == "*" else (mode,)):
                known[(program, each)] = reason
    return known


def program_args(cases, name):
    """Words of a program's .args sidecar: plusargs, and no-cycle-rule."""
    sidecar = Path(cases) / (name + ".args")
    if not sidecar.exists():
        return []
    return " ".join(line.split("#", 1)[0] for line in sidecar.read_text().splitlines()).split()


def cycle_rule_reason(cases, name):
    """The comment nearest above no-cycle-rule in a program's .args sidecar."""
    reason = "see its .args sidecar"
    for line in (Path(cases) / (name + ".args")).read_text().splitlines():
        if line.startswith("#"):
            reason = line.lstrip("# ").rstrip(".")
        elif line.strip() == "no-cycle-rule":
            return reason
    return reason


def program_plusargs(cases, elf):
    """Plusargs of a program's sidecars: its .cfg, .flip, .irq and .dbg files, and its .args words."""
    name = Path(elf).stem
    plusargs = []
    for suffix, plusarg in ((".cfg", "cfg_file"), (".flip", "flip_file"), (".irq", "irq_file"),
                            (".dbg", "dbg_file")):
        # Generated programs keep their sidecar beside their source
        sidecar = Path(cases) / (name + suffix)
        if not sidecar.exists():
            sidecar = Path(elf).parent.parent / "gen" / (name + suffix)
        if sidecar.exists():
            plusargs.append("+%s=%s" % (plusarg, sidecar))
    return plusargs + [word for word in program_args(cases, name) if word.startswith("+")]


def run(harness, elf, mode, seed, cases, timeout):
    """Run one program in one mode; return (ok, cycles, splits, tail of the log)."""
    name = Path(elf).stem
    command = [harness, "+elf=" + elf, "+mode=" + mode, "+seed=%d" % seed] + program_plusargs(cases, elf)
    if name.startswith("rand_"):
        command.append("+irq_random=%s" % os.environ.get("IRQ_RANDOM", "16"))
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, None, None, "wall-clock limit of %d s reached" % timeout, None
    output = result.stdout + result.stderr
    summary = SUMMARY.search(output)
    build = BUILD_LINE.search(output)
    cycles = int(summary.group(1)) if summary else None
    splits = int(summary.group(3)) if summary else None
    ok = result.returncode == 0 and summary is not None and output.rstrip().endswith("PASS")
    tail = "\n".join("    " + line for line in output.rstrip().splitlines()[-5:])
    return ok, cycles, splits, tail, build.group(1) if build else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--strict-mandatory", action="store_true",
                        help="fail a program whose mandatory cycles differ from off plus splits")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("SEED", "1")))
    parser.add_argument("--known", default=os.environ.get("KNOWN_FAIL", "dv/tests/known_fail.txt"))
    parser.add_argument("--cases", default=os.environ.get("CASES_DIR", "dv/tests/cases"))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("harness")
    parser.add_argument("elfs", nargs="+")
    args = parser.parse_args()

    jobs = [(elf, mode) for elf in args.elfs for mode in MODES]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {job: pool.submit(run, args.harness, job[0], job[1], args.seed, args.cases, args.timeout)
                   for job in jobs}
        results = {job: future.result() for job, future in futures.items()}

    builds = {result[4] for result in results.values() if result[4]}
    if len(builds) != 1:
        log("FAIL: the harness did not report one build (%s)" % (", ".join(sorted(builds)) or "none"))
        log("0 passed, %d failed" % len(args.elfs))
        return 1
    build = builds.pop()
    known = read_known(args.known, build)

    passed = failed = expected = 0
    for elf in args.elfs:
        name = Path(elf).stem
        problems = []
        for mode in MODES:
            ok, _, _, tail, _ = results[(elf, mode)]
            if not ok:
                problems.append((mode, "%s mode failed\n%s" % (mode, tail)))

        # Cycle rules, where every mode finished
        off, opp, mand = (results[(elf, mode)][1] for mode in MODES)
        splits = results[(elf, "mand")][2]
        line = "%s: off %s, opportunistic %s, mandatory %s, splits %s" % (name, off, opp, mand, splits)
        note = "ok"
        if not problems and "no-cycle-rule" in program_args(args.cases, name):
            note = "ok, no cycle rule (%s)" % cycle_rule_reason(args.cases, name)
        elif not problems:
            if opp != off:
                problems.append(("opp", "opportunistic differs from off by %d" % (opp - off)))
            elif mand != off + splits:
                if args.strict_mandatory:
                    problems.append(("mand", "mandatory expected %d" % (off + splits)))
                else:
                    note = "mandatory differs from %d by %d, reported only" % (off + splits,
                                                                              mand - off - splits)

        # Known failures are reported and do not count against the run
        unknown = [text for mode, text in problems if (name, mode) not in known]
        listed = [(known[(name, mode)], text) for mode, text in problems if (name, mode) in known]
        if unknown:
            log("%s: FAIL, %s" % (line, "; ".join(unknown)))
            failed += 1
        elif listed:
            log("%s: known failure (%s): %s" % (line, listed[0][0], "; ".join(text for _, text in listed)))
            expected += 1
        else:
            stale = [mode for mode in MODES if (name, mode) in known]
            log("%s: %s%s" % (line, note, ", listed as a known failure but passes" if stale else ""))
            passed += 1

    log("%s: %d programs, %d known failures" % (build, len(args.elfs), expected))
    log("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
