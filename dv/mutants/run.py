#!/usr/bin/env python3
# Mutant runner

import argparse
import contextlib
import functools
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw  # noqa: E402

OUT = ROOT / "build" / "mutants"
LOGS = OUT / "logs"
RECORD = ROOT / "dv" / "mutants" / "results.tsv"
TESTS_BUILD = "build/tests"
LINKS = ("dv", "tools", "Makefile")

# Messages that show a check, an assertion or a watchdog stopped the test
FAILURE = re.compile(r"TEST FAILED|^FAIL|Assertion failed|%Error|%Fatal|watchdog", re.M)

# Peak memory of one build in GB
MEMORY = {"top": 2, "proof": 2}


def log(message):
    print("mutants: " + message, flush=True)


class Budget:
    """Memory shared by the builds in flight, handed out in the order asked for."""

    def __init__(self, total):
        self.total = total
        self.free = total
        self.queue = []
        self.ready = threading.Condition()

    @contextlib.contextmanager
    def held(self, amount):
        amount = min(amount, self.total)
        ticket = object()
        with self.ready:
            self.queue.append(ticket)
            self.ready.wait_for(lambda: self.queue[0] is ticket and self.free >= amount)
            self.queue.pop(0)
            self.free -= amount
            self.ready.notify_all()
        try:
            yield
        finally:
            with self.ready:
                self.free += amount
                self.ready.notify_all()


def make_value(expression):
    result = subprocess.run(["make", "-s", "--no-print-directory", "--eval", "print-value: ; @echo %s" % expression,
                             "print-value"], cwd=ROOT, capture_output=True, text=True, check=True)
    return result.stdout.split()


def unit_flags(unit):
    return make_value("$(call unit_vflags,%s)" % unit)


@functools.lru_cache(maxsize=None)
def harness_of(build):
    """Harness of a build at the path and with the options that the top-level tests use, so that
    a row's build finds every object its change leaves alone in the compiler cache."""
    harness = make_value("$(call tb_harness,%s)" % build)[0]
    out = str(Path(harness).parent)
    options = ["BUILD=" + build, "TB_OUT=" + out]
    if build in make_value("$(TB_FI_BUILDS)"):
        options.append("TB_EXTRA=%s/%s/flops.vlt" % (make_value("$(FI_OUT)")[0], build))
    return harness, options


def harness_options(row):
    test = row["test"].split(":")
    return harness_of(test[1])[1] if test[0] == "top" else []


def memory_of(row):
    if (ROOT / "dv" / "mutants" / (row["id"] + ".eqy")).exists():
        return MEMORY["proof"]
    return MEMORY.get(row["test"], MEMORY.get(row["test"].split(":")[0], 1))


def prepare(row, folder):
    """Copy the RTL and apply the row's change, or say why it cannot be applied."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    for name in LINKS:
        os.symlink(os.path.relpath(ROOT / name, folder), folder / name)
    for option in harness_options(row):
        if option.startswith("TB_EXTRA="):
            extra = option.split("=", 1)[1]
            (folder / extra).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy(ROOT / extra, folder / extra)
    if row["id"].startswith("baseline"):
        return None

    # Find the old text at its line, or at the nearest line that holds it
    path = folder / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    wanted = int(row["line"])
    matches = [index for index, text in enumerate(lines, 1)
               if draw.strip_comment(text).strip() == row["old"]]
    if not matches:
        return "line gone"
    number = min(matches, key=lambda index: abs(index - wanted))
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    comment = text[text.find("//"):].rstrip("\n") if "//" in text else ""
    lines[number - 1] = indent + row["new"] + (" " + comment if comment else "") + "\n"
    path.write_text("".join(lines))
    return None


def run_logged(command, folder, log_path, timeout):
    """Run a command into a log file; return its exit code, or None after the wall-clock
    limit, and the CPU seconds of the command and every child it waited for."""
    expired = threading.Event()

    def stop(process):
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        timer = threading.Timer(timeout, stop, (process,))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


def elf_for(program, build, jobs):
    slots = {"large": 8, "p8": 8, "small": 4, "p2": 2, "d2": 2}[build]
    elf = "%s/%d/%s.elf" % (TESTS_BUILD, slots, program)
    subprocess.run(["make", "-s", "--no-print-directory", elf], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    return ROOT / elf


def run_row(row, args):
    try:
        return run_one(row, args)
    except (OSError, subprocess.SubprocessError) as error:
        log("%s not-run (%s)" % (row["id"], error))
        return dict(row, result="not-run", detail=str(error), seconds="0", cpu="0")


def run_one(row, args):
    folder = OUT / row["id"]
    start = time.monotonic()
    cpu = 0.0
    result = dict(row, result="not-run", detail="", seconds="0", cpu="0")

    def finish(outcome, detail):
        result.update(result=outcome, detail=detail, seconds="%.0f" % (time.monotonic() - start),
                      cpu="%.0f" % cpu)
        log("%s %s (%s) %ss, %s CPU s" % (row["id"], outcome, detail, result["seconds"],
                                          result["cpu"]))

        # Keep the logs and free the disk
        if not args.keep and not args.prepare and folder.exists():
            LOGS.mkdir(parents=True, exist_ok=True)
            for path in folder.glob("*.log"):
                shutil.copy(path, LOGS / ("%s.%s" % (row["id"], path.name)))
            shutil.rmtree(folder, ignore_errors=True)
        return result

    problem = prepare(row, folder)
    if problem:
        return finish("not-run", problem)

    if args.prepare:
        return finish("not-run", "prepared only")

    # Prove a row equivalent where it has a proof script
    proof = ROOT / "dv" / "mutants" / (row["id"] + ".eqy")
    if proof.exists():
        log("%s proving %s" % (row["id"], proof.name))
        with args.budget.held(memory_of(row)):
            code, cpu = run_logged(["eqy", "-f", "-d", str((folder / "eqy").relative_to(ROOT)),
                                    str(proof.relative_to(ROOT))], ROOT, folder / "eqy.log",
                                   args.build_timeout)
        if code is None:
            return finish("not-run", "proof time-out")
        return finish(*(("equivalent", "proved by " + proof.name) if code == 0
                        else ("survived", "proof failed with code %d" % code)))

    # Build the named test on the copy
    test = row["test"].split(":")
    build_log = folder / "build.log"
    run_log = folder / "run.log"
    if test[0] == "unit":
        unit = test[1]
        verilate = ["verilator"] + args.unit_flags[unit] + ["-f", "dv/unit/%s/files.f" % unit,
                                                            "--top-module", "tb_" + unit,
                                                            "-Mdir", "obj", "-o", "sim"]
        compile_ = ["make", "-s", "-j%d" % args.jobs, "-C", "obj", "-f", "Vtb_%s.mk" % unit]
        command = ["sh", "-c", '"$@" && exec %s' % " ".join(compile_), "verilate"] + verilate
        run = ["obj/sim", "+verilator+rand+reset+2", "+verilator+seed+%d" % args.seed]
    elif test[0] == "top":
        _, build, program, mode = test
        elf = args.elfs[(program, build)]
        harness, options = harness_of(build)
        command = ["make", "-s", "-j%d" % args.jobs, "--no-print-directory", "tb-build"] + options
        run = [harness, "+elf=%s" % elf, "+mode=" + mode, "+seed=%d" % args.seed]
    else:
        return finish("not-run", "unknown test " + row["test"])

    log("%s building %s" % (row["id"], row["test"]))
    with args.budget.held(memory_of(row)):
        code, cpu = run_logged(command, folder, build_log, args.build_timeout)
    if code is None:
        return finish("not-run", "build time-out")
    if code != 0:
        return finish("not-run", "build error")

    # Run it and read how it ended
    log("%s running %s" % (row["id"], row["test"]))
    code, run_cpu = run_logged(run, folder, run_log, args.run_timeout)
    cpu += run_cpu
    output = run_log.read_text(errors="replace")
    if code is None:
        return finish("not-run", "run time-out")
    passed = code == 0 and re.search(r"TEST PASSED|^PASS$", output, re.M)
    if passed:
        outcome = ("survived", "test passed")
    elif FAILURE.search(output):
        outcome = ("killed", FAILURE.search(output).group(0).strip())
    else:
        outcome = ("not-run", "ended with code %d and no check message" % code)
    if row["id"].startswith("baseline"):
        outcome = ({"survived": "passed", "killed": "failed"}.get(outcome[0], outcome[0]), outcome[1])
    return finish(*outcome)


def record(results):
    """Replace the recorded rows of this run, keeping the others."""
    columns = ["id", "test", "result", "detail", "seconds"]
    kept = {}
    if RECORD.exists():
        for line in RECORD.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                kept[line.split("\t")[0]] = line
    for result in results:
        if result["id"].startswith("m") and result["result"] != "not-run":
            kept[result["id"]] = "\t".join(str(result[column]) for column in columns)
    with open(RECORD, "w") as handle:
        handle.write("# Last complete run of each row, written by dv/mutants/run.py --record\n")
        handle.write("\t".join(columns) + "\n")
        for key in sorted(kept):
            handle.write(kept[key] + "\n")


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the RTL and run its test")
    parser.add_argument("ids", nargs="*", help="row ids to run (default every row)")
    parser.add_argument("--unit", action="append", help="run only the rows of these units")
    parser.add_argument("--baseline", action="append", default=[],
                        help="run this test on an unchanged copy, for example unit:lane")
    parser.add_argument("--parallel", type=int, default=2, help="rows in flight")
    parser.add_argument("--memory", type=float, default=8, help="GB for the builds in flight")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--run-timeout", type=int, default=600)
    parser.add_argument("--keep", action="store_true", help="keep the build of every mutant")
    parser.add_argument("--prepare", action="store_true", help="only make the changed copies")
    parser.add_argument("--record", action="store_true",
                        help="keep the result of each row that ran in dv/mutants/results.tsv")
    parser.add_argument("--check", action="store_true",
                        help="exit 1 if a row survived without a waiver or did not run")
    args = parser.parse_args()

    rows = draw.read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    for test in args.baseline:
        rows.insert(0, dict(id="baseline", file="", line="", unit="", kind="", operator="",
                            old="", new="", test=test, waiver=""))
        if len(args.baseline) > 1:
            rows[0]["id"] = "baseline-" + test.replace(":", "-")
    waived = [row for row in draw.read_table() if row["waiver"]]
    if len(waived) > 2:
        sys.exit("mutants: %d rows are waived, at most two may be" % len(waived))

    # Build the programs and the flop lists of the injection harnesses first, once each
    OUT.mkdir(parents=True, exist_ok=True)
    args.elfs = {}
    for row in rows:
        test = row["test"].split(":")
        if test[0] == "top" and not args.prepare and (test[2], test[1]) not in args.elfs:
            log("building program %s for %s" % (test[2], test[1]))
            args.elfs[(test[2], test[1])] = elf_for(test[2], test[1], args.jobs)
    for option in sorted({option for row in rows for option in harness_options(row)}):
        if option.startswith("TB_EXTRA="):
            log("listing the flops for %s" % option.split("=", 1)[1])
            subprocess.run(["make", "-s", "--no-print-directory", option.split("=", 1)[1]], cwd=ROOT,
                           check=True, stdout=subprocess.DEVNULL)
    args.unit_flags = {row["test"].split(":")[1]: None for row in rows if row["test"].startswith("unit:")}
    for unit in args.unit_flags:
        args.unit_flags[unit] = unit_flags(unit)
    args.budget = Budget(args.memory)

    # Start the slowest tests first, as timed by the last run
    cost = {}
    if (OUT / "results.tsv").exists():
        for line in (OUT / "results.tsv").read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) > 9 and fields[9].isdigit():
                cost[fields[6]] = max(cost.get(fields[6], 0), int(fields[9]))
    rows.sort(key=lambda row: -cost.get(row["test"], 60))

    log("%d rows, %d at a time, %g GB for builds" % (len(rows), args.parallel, args.memory))
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        results = list(pool.map(lambda row: run_row(row, args), rows))
    elapsed = time.monotonic() - start

    # Report the table
    columns = ["id", "unit", "kind", "operator", "file", "line", "test", "result", "detail", "seconds", "waiver",
               "cpu"]
    with open(OUT / "results.tsv", "w") as handle:
        handle.write("\t".join(columns) + "\n")
        for result in results:
            handle.write("\t".join(str(result[column]) for column in columns) + "\n")
    if args.record:
        record(results)
    print()
    print("%-9s %-8s %-9s %-17s %-34s %-9s %s" % ("id", "unit", "kind", "operator", "file:line", "result", "detail"))
    for result in results:
        place = "%s:%s" % (result["file"].replace("rtl/", ""), result["line"])
        waiver = " (waived)" if result["waiver"] and result["result"] == "survived" else ""
        print("%-9s %-8s %-9s %-17s %-34s %-9s %s%s" % (result["id"], result["unit"], result["kind"],
                                                        result["operator"], place, result["result"],
                                                        result["detail"], waiver))
    counts = {outcome: sum(1 for result in results if result["result"] == outcome)
              for outcome in ("killed", "equivalent", "survived", "not-run")}
    print("mutants: %d killed, %d equivalent, %d survived, %d not run in %.0f s, %.0f CPU s"
          % (counts["killed"], counts["equivalent"], counts["survived"], counts["not-run"], elapsed,
             sum(float(result["cpu"]) for result in results)))

    failing = [result for result in results if result["id"].startswith("m")
               and (result["result"] == "not-run"
                    or (result["result"] == "survived" and not result["waiver"]))]
    failing += [result for result in results if result["id"].startswith("baseline")
                and result["result"] != "passed"]
    if args.check and failing:
        print("mutants: FAIL, %s" % ", ".join("%s %s" % (result["id"], result["result"]) for result in failing))
        sys.exit(1)


if __name__ == "__main__":
    main()
