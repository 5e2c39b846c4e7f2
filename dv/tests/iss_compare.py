#!/usr/bin/env python3
# Instruction-set simulator against the reference model

import argparse
import os
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
BUILD_SLOTS = {"large": 8, "small": 4, "p2": 2, "p8": 8, "d2": 2}
MODEL_DEFAULT = "build/tb/run_model --build={build} --trace {elf}"


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 3:
                entries.append((fields[0], fields[1].split(","), fields[2] == "yes"))
    return entries


def trace_lines(text):
    return [line.strip() for line in text.splitlines() if line.startswith("pc=")]


def iss_trace(elf, timeout):
    command = [sys.executable, os.path.join(HERE, "iss_trace.py"), "--quiet",
               "--timeout", str(timeout), elf]
    result = subprocess.run(command, capture_output=True, text=True)
    return result.returncode, trace_lines(result.stdout), result.stderr.strip()


def model_trace(template, build, elf, timeout):
    command = template.format(build=build, elf=elf, slots=BUILD_SLOTS[build])
    try:
        result = subprocess.run(shlex.split(command), capture_output=True, text=True,
                                timeout=timeout)
    except (OSError, subprocess.TimeoutExpired) as error:
        return None, str(error)
    return trace_lines(result.stdout), result.stderr.strip()


def first_difference(expected, seen):
    for index, (left, right) in enumerate(zip(expected, seen)):
        if left != right:
            return index, left, right
    if len(expected) != len(seen):
        index = min(len(expected), len(seen))
        left = expected[index] if index < len(expected) else "(end of trace)"
        right = seen[index] if index < len(seen) else "(end of trace)"
        return index, left, right
    return None


def model_pass(args):
    """Every program of every build on the model, which must reach exit code 0."""
    failures = []
    total = 0
    for build in args.builds.split():
        slots = BUILD_SLOTS[build]
        names = [name for name, builds, _ in read_list(args.list) if build in builds]
        for seed in args.seeds.split():
            names += [f"rand_{build}_{seed}", f"randiss_{build}_{seed}"]
        for name in names:
            total += 1
            elf = os.path.join(args.build_dir, str(slots), name + ".elf")
            command = args.model_cmd.format(build=build, elf=elf, slots=slots)
            try:
                result = subprocess.run(shlex.split(command), capture_output=True, text=True,
                                        timeout=args.timeout)
                lines = result.stdout.strip().splitlines()
                verdict = lines[-1] if lines else "no output"
                passed = result.returncode == 0 and verdict.startswith("PASS")
            except (OSError, subprocess.TimeoutExpired) as error:
                verdict, passed = str(error), False
            print(f"{'ok  ' if passed else 'FAIL'} {build}/{name}: {verdict}")
            if not passed:
                failures.append(name)
    if failures or total == 0:
        print(f"FAIL {len(failures)} of {total} programs")
        return 1
    print(f"PASS {total} programs")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(HERE, "testlist.txt"))
    parser.add_argument("--build-dir", default="build/tests")
    parser.add_argument("--seeds", default="", help="random seeds, blank separated")
    parser.add_argument("--builds", default=" ".join(BUILD_SLOTS))
    parser.add_argument("--model-cmd", default=os.environ.get("COR_MODEL_CMD", MODEL_DEFAULT),
                        help="model command with {build}, {elf} and {slots} fields")
    parser.add_argument("--iss-only", action="store_true",
                        help="only run each program on the simulator and require exit code 0")
    parser.add_argument("--model-pass", action="store_true",
                        help="run every program on the model alone and require its pass")
    parser.add_argument("--timeout", type=float, default=120.0)
    args = parser.parse_args()
    if args.model_pass:
        return model_pass(args)

    # Collect programs per build
    jobs = []
    for build in args.builds.split():
        slots = BUILD_SLOTS[build]
        names = [name for name, builds, iss in read_list(args.list) if iss and build in builds]
        names += [f"randiss_{build}_{seed}" for seed in args.seeds.split()]
        for name in names:
            base = os.path.join(args.build_dir, str(slots), name)
            jobs.append((build, name, base + ".iss.elf", base + ".elf"))

    failures = []
    iss_cache = {}
    for build, name, iss_elf, elf in jobs:
        label = f"{build}/{name}"

        # Simulator run, shared by builds of one slot count
        if iss_elf not in iss_cache:
            if not os.path.exists(iss_elf):
                iss_cache[iss_elf] = (None, [], f"missing {iss_elf}")
            else:
                iss_cache[iss_elf] = iss_trace(iss_elf, args.timeout)
        code, expected, message = iss_cache[iss_elf]
        if code != 0:
            detail = message.splitlines()[-1] if message else f"exit code {code}"
            print(f"FAIL {label}: simulator run: {detail}")
            failures.append(label)
            continue
        if args.iss_only:
            print(f"ok   {label}: {len(expected)} commits on the simulator")
            continue

        # Reference model run and comparison
        if not os.path.exists(elf):
            print(f"FAIL {label}: missing {elf}")
            failures.append(label)
            continue
        seen, message = model_trace(args.model_cmd, build, elf, args.timeout)
        if seen is None or not seen:
            print(f"FAIL {label}: model gave no trace ({message or 'empty output'})")
            failures.append(label)
            continue
        difference = first_difference(expected, seen)
        if difference:
            index, left, right = difference
            print(f"FAIL {label}: commit {index}: simulator {left}, model {right}")
            failures.append(label)
            continue
        print(f"ok   {label}: {len(expected)} commits match")

    total = len(jobs)
    if total == 0:
        print("FAIL no programs to compare")
        return 1
    if failures:
        print(f"FAIL {len(failures)} of {total} programs")
        return 1
    print(f"PASS {total} programs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
