#!/usr/bin/env python3
# Mutant runner

import argparse
import contextlib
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
LINKS = ("dv", "tools", "formal", "Makefile")

# Build the copies without coverage counters, which only make test reads
NO_COVERAGE = ["COVER_VFLAGS=", "COVER_SOURCES="]

# Messages that show a check, an assertion or a watchdog stopped the test
FAILURE = re.compile(r"TEST FAILED|^FAIL|Assertion failed|%Error|%Fatal|watchdog", re.M)

# Peak memory of one build in GB
MEMORY = {"top": 2, "proof": 2}

# Selector of the shared build, set once from +mutant=<row number>
SELECTOR = """// Mutant selector
package cor_mutant_pkg;
  function automatic int unsigned pick();
    int unsigned value = 0;
    void'($value$plusargs("mutant=%d", value));
    return value;
  endfunction
  int unsigned selected = pick();
endpackage
"""
SELECTOR_FILE = "rtl/cor_mutant_pkg.sv"

IF_LINE = re.compile(r"^(?P<head>(end\s+)?(else\s+)?((unique0?|priority)\s+)?if\s*)\((?P<cond>.*)\)"
                     r"(?P<tail>\s*begin(\s*:\s*\w+)?)$")
TARGET = re.compile(r"^(assign\s+)?[A-Za-z_]\w*(\s*(\.\s*\w+|\[.*\]))*$")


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
                             "print-value"] + NO_COVERAGE, cwd=ROOT, capture_output=True, text=True, check=True)
    return result.stdout.split()


def unit_flags(unit):
    return make_value("$(call unit_vflags,%s)" % unit)


def memory_of(row):
    if (ROOT / "dv" / "mutants" / (row["id"] + ".eqy")).exists():
        return MEMORY["proof"]
    return MEMORY.get(row["test"], MEMORY.get(row["test"].split(":")[0], 1))


def prepare(row, folder):
    """Copy the RTL and apply the row's change, or say why it cannot be applied."""
    copy_rtl(folder)
    if row["id"].startswith("baseline"):
        return None

    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    number = locate(lines, row)
    if number is None:
        return "line gone"
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    comment = text[text.find("//"):].rstrip("\n") if "//" in text else ""
    lines[number - 1] = indent + row["new"] + (" " + comment if comment else "") + "\n"
    path.write_text("".join(lines))
    return None


def locate(lines, row):
    return draw.locate(lines, row)


def copy_rtl(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    for name in LINKS:
        os.symlink(os.path.relpath(ROOT / name, folder), folder / name)


def top_level(text):
    """Yield the index and character of every character outside brackets."""
    depth = 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            yield index, char


def split_label(text):
    for index, char in top_level(text):
        if char in "?=;":
            break
        if char == ":" and text[index - 1:index] != ":" and text[index + 1:index + 2] != ":":
            return text[:index].strip(), text[index + 1:].strip()
    return "", text.strip()


def split_items(text):
    items = []
    start = 0
    for index, char in top_level(text):
        if char == ",":
            items.append(text[start:index].strip())
            start = index + 1
    items.append(text[start:].strip())
    return items


def split_assignment(text):
    """Target, operator and value of a plain assignment, or None for any other statement."""
    if not text.endswith(";"):
        return None
    for index, char in top_level(text):
        if char in "?;":
            return None
        if char != "=":
            continue
        before = text[index - 1:index]
        if text[index + 1:index + 2] == "=" or before in "=!>+-*/|&^%" and before:
            return None
        start = index
        if before == "<":
            if text[index - 2:index - 1] == "<":
                return None
            start = index - 1
        target = text[:start].strip()
        if not TARGET.match(target):
            return None
        return target, text[start:index + 1], text[index + 1:-1].strip()
    return None


def select(old, new, number):
    """The statement old with new in its place while +mutant=number, or None where the two
    differ in a way that a run-time choice cannot express."""
    chosen = "cor_mutant_pkg::selected == %d" % number
    old_if = IF_LINE.match(old)
    new_if = IF_LINE.match(new)
    if old_if or new_if:
        if not (old_if and new_if) or (old_if["head"], old_if["tail"]) != (new_if["head"], new_if["tail"]):
            return None
        return "%s((%s) ? (%s) : (%s))%s" % (old_if["head"], chosen, new_if["cond"], old_if["cond"],
                                              old_if["tail"])

    old_label, old_body = split_label(old)
    new_label, new_body = split_label(new)
    if old_label != new_label:
        old_items = split_items(old_label)
        new_items = split_items(new_label)
        if old_body != new_body or len(old_items) != len(new_items):
            return None
        items = [item if item == other else "((%s) ? (%s) : (%s))" % (chosen, other, item)
                 for item, other in zip(old_items, new_items)]
        return "%s: %s" % (", ".join(items), old_body)

    old_parts = split_assignment(old_body)
    new_parts = split_assignment(new_body)
    if not old_parts or not new_parts:
        return None
    label = old_label + ": " if old_label else ""
    if old_parts[0].startswith("assign") or new_parts[0].startswith("assign"):
        if label or old_parts[:2] != new_parts[:2]:
            return None
        value = new_parts[2] if re.fullmatch(r"'[01]", new_parts[2]) else "(%s)" % new_parts[2]
        return "%s %s (%s) ? %s : (%s);" % (old_parts[0], old_parts[1], chosen, value, old_parts[2])
    return "%sbegin if (%s) %s else %s end" % (label, chosen, new_body, old_body)


def statement_span(lines, index):
    """First and last line index of the statement that holds line index."""
    start = index
    while start > 0:
        previous = draw.strip_comment(lines[start - 1]).strip()
        if (not previous or previous.startswith(("`", "/*", "*"))
                or re.search(r"(;|\bbegin(\s*:\s*\w+)?|\bend|:)$", previous)):
            break
        start -= 1
    end = index
    while end < len(lines) - 1 and not re.search(r"(;|\bbegin(\s*:\s*\w+)?)$",
                                                 draw.strip_comment(lines[end]).strip()):
        end += 1
    return start, end


def joined(lines):
    return " ".join(draw.strip_comment(line).strip() for line in lines).strip()


def prepare_shared(rows, folder):
    """Copy the RTL once with every row's change behind the selector. Return the rows that the
    copy holds, each with the place of its change."""
    copy_rtl(folder)
    held = []
    for row in rows:
        path = folder / row["file"]
        lines = path.read_text().splitlines(keepends=True) if path.exists() else []
        number = locate(lines, row)
        if number is None:
            continue
        start, end = statement_span(lines, number - 1)
        changed = list(lines)
        changed[number - 1] = row["new"]
        text = select(joined(lines[start:end + 1]), joined(changed[start:end + 1]), int(row["id"][1:]))
        if text is None:
            continue
        first = lines[start]
        lines[start] = first[:len(first) - len(first.lstrip())] + text + "\n"
        for index in range(start + 1, end + 1):
            lines[index] = "\n"
        path.write_text("".join(lines))
        held.append(row)
        row["place"] = "%s:%d:" % (row["file"], start + 1)
    (folder / SELECTOR_FILE).write_text(SELECTOR)
    return held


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


def run_group(rows, args):
    try:
        return run_shared(rows, args)
    except (OSError, subprocess.SubprocessError) as error:
        log("%s not-run (%s)" % (", ".join(row["id"] for row in rows), error))
        return [dict(row, result="not-run", detail=str(error), seconds="0", cpu="0") for row in rows]


def commands(row, args, shared=False):
    """Build and run commands of the row's test, run in the row's folder. The shared copy adds
    the selector to the sources."""
    test = row["test"].split(":")
    sources = [SELECTOR_FILE] if shared else []
    if test[0] == "unit":
        unit = test[1]
        verilate = ["verilator"] + args.unit_flags[unit] + sources + ["-f", "dv/unit/%s/files.f" % unit,
                                                                     "--top-module", "tb_" + unit,
                                                                     "-Mdir", "obj", "-o", "sim"]
        compile_ = ["make", "-s", "-j%d" % args.jobs, "-C", "obj", "-f", "Vtb_%s.mk" % unit]
        build = ["sh", "-c", '"$@" && exec %s' % " ".join(compile_), "verilate"] + verilate
        run = ["obj/sim", "+verilator+rand+reset+2", "+verilator+seed+%d" % args.seed]
    else:
        _, build_name, program, mode = test
        options = ["BUILD=" + build_name, "TB_OUT=obj"] + ["TB_EXTRA=" + name for name in sources] + NO_COVERAGE
        build = ["make", "-s", "-j%d" % args.jobs, "--no-print-directory", "tb-build",
                 "TB_OPT_FAST=" + args.top_opt] + options
        run = ["obj/Vtb_top", "+elf=%s" % args.elfs[(program, build_name)], "+mode=" + mode,
               "+seed=%d" % args.seed]
    return build, run


def outcome_of(code, output):
    if code is None:
        return "not-run", "run time-out"
    if code == 0 and re.search(r"TEST PASSED|^PASS$", output, re.M):
        return "survived", "test passed"
    if FAILURE.search(output):
        return "killed", FAILURE.search(output).group(0).strip()
    return "not-run", "ended with code %d and no check message" % code


def keep_logs(name, folder, args):
    if not args.keep and not args.prepare and folder.exists():
        LOGS.mkdir(parents=True, exist_ok=True)
        for path in folder.glob("*.log"):
            shutil.copy(path, LOGS / ("%s.%s" % (name, path.name)))
        shutil.rmtree(folder, ignore_errors=True)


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
        keep_logs(row["id"], folder, args)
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
        if code == 0:
            return finish("equivalent", "proved by " + proof.name)

        # Only a partition that the solver could not prove is a survivor, not a script error
        if "Failed to prove" in (folder / "eqy.log").read_text(errors="replace"):
            return finish("survived", "proof failed with code %d" % code)
        return finish("not-run", "proof did not run to its end, code %d" % code)

    # Build the named test on the copy
    if row["test"].split(":")[0] not in ("unit", "top"):
        return finish("not-run", "unknown test " + row["test"])
    build, run = commands(row, args)
    log("%s building %s" % (row["id"], row["test"]))
    with args.budget.held(memory_of(row)):
        code, cpu = run_logged(build, folder, folder / "build.log", args.build_timeout)
    if code is None:
        return finish("not-run", "build time-out")
    if code != 0:
        return finish("not-run", "build error")

    # Run it and read how it ended
    log("%s running %s" % (row["id"], row["test"]))
    code, run_cpu = run_logged(run, folder, folder / "run.log", args.run_timeout)
    cpu += run_cpu
    outcome = outcome_of(code, (folder / "run.log").read_text(errors="replace"))
    if row["id"].startswith("baseline"):
        outcome = ({"survived": "passed", "killed": "failed"}.get(outcome[0], outcome[0]), outcome[1])
    return finish(*outcome)


def run_shared(rows, args):
    """Build the rows of one test into one copy, each change chosen at run time by +mutant, and
    run the test once for each row. A row that the copy cannot hold or that stops it from
    building is built alone. If the unchanged run on the copy fails, no row is run."""
    name = "shared-" + rows[0]["test"].split(":")[1]
    folder = OUT / name
    start = time.monotonic()
    held = prepare_shared(rows, folder)
    results = {}
    cpu = 0.0

    # Build the shared copy, leaving out any row that its messages point at
    built = False
    while len(held) > 1 and not built:
        log("%s building %s for %s" % (name, rows[0]["test"], " ".join(row["id"] for row in held)))
        with args.budget.held(memory_of(held[0])):
            code, build_cpu = run_logged(commands(held[0], args, True)[0], folder, folder / "build.log",
                                         args.build_timeout)
        cpu += build_cpu
        built = code == 0
        if not built:
            output = (folder / "build.log").read_text(errors="replace")
            blamed = [row for row in held if row["place"] in output]
            log("%s did not build, %s" % (name, "leaving out " + " ".join(row["id"] for row in blamed)
                                          if blamed else "building its rows alone"))
            held = [row for row in held if row not in blamed] if blamed else []
            if len(held) > 1:
                prepare_shared(held, folder)

    # Run the unchanged design on it, once for each program
    problem = None if built else "no shared build"
    baselines = set()
    for row in held if built else []:
        run = commands(row, args, True)[1]
        if tuple(run) in baselines:
            continue
        baselines.add(tuple(run))
        log("%s running %s unchanged" % (name, row["test"]))
        code, run_cpu = run_logged(run + ["+mutant=0"], folder, folder / "baseline.log", args.run_timeout)
        cpu += run_cpu
        if outcome_of(code, (folder / "baseline.log").read_text(errors="replace"))[0] != "survived":
            problem = "unchanged run failed"
            log("%s %s, so none of its rows can be judged" % (name, problem))
            break

    # A test that fails without a fault kills nothing, so its rows are reported as not run
    if problem == "unchanged run failed":
        seconds = time.monotonic() - start
        keep_logs(name, folder, args)
        return [dict(row, result="not-run", detail="test fails on the unchanged copy",
                     seconds="%.0f" % (seconds / len(rows)), cpu="%.0f" % (cpu / len(rows))) for row in rows]
    if problem:
        held = []

    # Run the test once for each row
    for row in held:
        log_path = folder / ("run-%s.log" % row["id"])
        code, run_cpu = run_logged(commands(row, args, True)[1] + ["+mutant=%d" % int(row["id"][1:])], folder,
                                   log_path, args.run_timeout)
        cpu += run_cpu
        outcome = outcome_of(code, log_path.read_text(errors="replace"))
        results[row["id"]] = dict(row, result=outcome[0], detail=outcome[1])
        log("%s %s (%s) on %s" % (row["id"], outcome[0], outcome[1], name))
    seconds = time.monotonic() - start
    if held:
        log("%s done in %.0f s, %.0f CPU s" % (name, seconds, cpu))
    elif cpu:
        log("%s given up after %.0f s, %.0f CPU s" % (name, seconds, cpu))
        args.lost.append(cpu)
    for row in held:
        results[row["id"]].update(seconds="%.0f" % (seconds / len(held)), cpu="%.0f" % (cpu / len(held)))
    keep_logs(name, folder, args)
    return list(results.values()) + [run_one(row, args) for row in rows if row["id"] not in results]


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
    parser.add_argument("--alone", action="store_true", help="build every row on its own")
    parser.add_argument("--top-opt", default="-O0", help="optimization of the shared top-level harness")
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

    # Build the programs first, once each
    OUT.mkdir(parents=True, exist_ok=True)
    args.elfs = {}
    for row in rows:
        test = row["test"].split(":")
        if test[0] == "top" and not args.prepare and (test[2], test[1]) not in args.elfs:
            log("building program %s for %s" % (test[2], test[1]))
            args.elfs[(test[2], test[1])] = elf_for(test[2], test[1], args.jobs)
    args.unit_flags = {row["test"].split(":")[1]: None for row in rows if row["test"].startswith("unit:")}
    for unit in args.unit_flags:
        args.unit_flags[unit] = unit_flags(unit)
    args.budget = Budget(args.memory)
    args.lost = []

    # Start the slowest tests first, as timed by the last run
    cost = {}
    if (OUT / "results.tsv").exists():
        for line in (OUT / "results.tsv").read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) > 9 and fields[9].isdigit():
                cost[fields[6]] = max(cost.get(fields[6], 0), int(fields[9]))
    # Share one build among the rows of each test, except proofs, baselines and single rows
    groups = {}
    for row in rows:
        test = row["test"].split(":")
        alone = (args.alone or args.prepare or not row["id"].startswith("m")
                 or (ROOT / "dv" / "mutants" / (row["id"] + ".eqy")).exists() or len(test) < 2)
        groups.setdefault(row["id"] if alone else ":".join(test[:2]), []).append(row)
    jobs = sorted(groups.values(), key=lambda group: -sum(cost.get(row["test"], 60) for row in group))

    log("%d rows in %d builds, %d at a time, %g GB for builds" % (len(rows), len(jobs), args.parallel,
                                                                  args.memory))
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        done = list(pool.map(lambda group: run_group(group, args) if len(group) > 1 else [run_row(group[0], args)],
                             jobs))
    elapsed = time.monotonic() - start
    order = {row["id"]: index for index, row in enumerate(rows)}
    results = sorted((result for group in done for result in group), key=lambda result: order[result["id"]])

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
             sum(float(result["cpu"]) for result in results) + sum(args.lost)))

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
