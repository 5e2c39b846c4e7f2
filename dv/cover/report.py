#!/usr/bin/env python3
# Coverage figures and cover points

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
MERGE_BATCH = 200
MODULE = re.compile(r"^\s*module\s+\w+", re.M)
PROCEDURE = re.compile(r"\b(always(_ff|_comb|_latch)?|initial|function|task)\b")
COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)


def log(message):
    print("coverage: " + message, flush=True)


def fail(problems):
    for problem in problems:
        log("FAIL, " + problem)
    sys.exit(3)


def strip_comment(text):
    return text.split("//", 1)[0].strip()


def merge(files, target):
    """Merge counter files with the simulator's own tool, a batch at a time."""
    parts = []
    for start in range(0, len(files), MERGE_BATCH):
        part = target.with_name("%s.part%d.dat" % (target.stem, len(parts)))
        subprocess.run(["verilator_coverage", "--write", str(part)] + [str(f) for f in files[start:start + MERGE_BATCH]],
                       check=True, stdout=subprocess.DEVNULL)
        parts.append(part)
    subprocess.run(["verilator_coverage", "--write", str(target)] + [str(p) for p in parts], check=True,
                   stdout=subprocess.DEVNULL)
    for part in parts:
        part.unlink()


def read_points(path):
    """Every counter of a merged file as a dict of its key fields and its count."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(["%s:%d is not a counter line" % (path, number)])
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span(text):
    """Line numbers of a counter's S field, for example 12-15,18."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Rows of file:line, source text and reason, each located at the nearest line with that text.
    A row whose text opens a function stands for the lines up to its endfunction."""
    rows = []
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or ":" not in fields[0] or not fields[2].strip():
            problems.append("%s:%d needs file:line, the source text and a reason, tab separated" % (path, number))
            continue
        name, _, hint = fields[0].rpartition(":")
        source = ROOT / name
        text = source.read_text().splitlines() if source.exists() else []
        found = [index for index, other in enumerate(text, 1) if strip_comment(other) == fields[1].strip()]
        if not found or not hint.isdigit():
            problems.append("%s:%d matches no line of %s" % (path, number, name))
            continue
        first = min(found, key=lambda index: abs(index - int(hint)))
        last = first
        if strip_comment(text[first - 1]).startswith("function"):
            last = next((index for index in range(first, len(text) + 1)
                         if strip_comment(text[index - 1]).startswith("endfunction")), first)
        rows.append((name, first, last, fields[2].strip()))
    return rows, problems


def rtl_files(filelists):
    files = set()
    for filelist in filelists:
        for line in (ROOT / filelist).read_text().splitlines():
            line = strip_comment(line)
            if line.endswith((".sv", ".v")):
                files.add(line)
            elif line.startswith("-f "):
                files.update(rtl_files([line[3:].strip()]))
    return files


def synthesized(text):
    """The text without comments and without its `ifndef SYNTHESIS regions."""
    kept = []
    depth = 0
    for line in text.splitlines():
        line = strip_comment(line)
        if depth:
            if line.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif line.startswith("`endif"):
                depth -= 1
        elif line.startswith("`ifndef SYNTHESIS"):
            depth = 1
        else:
            kept.append(line)
    return "\n".join(kept)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage counters and check them against the targets")
    parser.add_argument("--data", required=True, help="folder of counter files from make test")
    parser.add_argument("--out", required=True)
    parser.add_argument("--min", type=float, default=90.0, help="lowest line and branch figure in percent")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--units", required=True, help="unit testbenches that must have left data")
    parser.add_argument("--builds", required=True, help="builds whose harness runs must have left data")
    parser.add_argument("--filelists", required=True)
    parser.add_argument("--points", nargs="+", required=True, help="files that hold the cover points")
    args = parser.parse_args()

    data = Path(args.data)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    problems = []

    # Check that every unit testbench and every build left data
    unit_files = [data / "unit" / (unit + ".dat") for unit in args.units.split()]
    problems += ["no data from unit testbench %s" % f.stem for f in unit_files if not f.exists()]
    top_files = sorted((data / "top").glob("*.dat")) if (data / "top").exists() else []
    for build in args.builds.split():
        if not any(f.name.startswith(build + "-") for f in top_files):
            problems.append("no data from a %s harness run" % build)
    if problems:
        fail(problems)
    log("%d unit testbenches and %d harness runs" % (len(unit_files), len(top_files)))

    # Merge them with the simulator's own tool
    merged = out / "merged.dat"
    merge(unit_files + top_files, merged)
    points = read_points(merged)
    log("%d counters in %s" % (len(points), merged))

    # Drop the excluded branches and the lines they stand for
    exclusions, problems = read_exclusions(Path(args.exclusions))
    excluded = defaultdict(set)
    used = set()
    for name, first, last, _ in exclusions:
        for point in points:
            if point.get("f") == name and point.get("page", "").startswith(("v_line/", "v_branch/")) \
                    and first <= int(point["l"]) <= last:
                point["excluded"] = True
                if point["page"].startswith("v_line/"):
                    excluded[name] |= span(point.get("S") or point["l"])
                used.add((name, first))
    problems += ["exclusion %s:%d matches no counter" % (name, first) for name, first, _, _ in exclusions
                 if (name, first) not in used]

    # Tally lines and branches of the RTL, merged over instances, builds and tests
    line_hits = defaultdict(lambda: defaultdict(int))
    branch_hits = defaultdict(lambda: defaultdict(int))
    for point in points:
        name = point.get("f", "")
        page = point.get("page", "").split("/")[0]
        if not name.startswith("rtl/") or page not in ("v_line", "v_branch") or point.get("excluded"):
            continue
        if page == "v_line":
            for line in span(point.get("S") or point["l"]) - excluded[name]:
                line_hits[name][line] = max(line_hits[name][line], point["count"])
        if page == "v_branch" or point.get("o") == "case":
            key = (point["l"], point.get("n", ""), point["o"])
            branch_hits[name][key] = max(branch_hits[name][key], point["count"])

    # Require counters in every design file whose modules hold procedural code outside the
    # simulation-only checks and the excluded functions
    for name in sorted(rtl_files(args.filelists.split())):
        lines = (ROOT / name).read_text().splitlines()
        for excluded_name, first, last, _ in exclusions:
            if excluded_name == name:
                lines[first - 1:last] = [""] * (last - first + 1)
        text = synthesized("\n".join(lines))
        if name not in line_hits and MODULE.search(text) and PROCEDURE.search(text):
            problems.append("%s holds procedural code but no counter" % name)

    # Sum the figures per unit, a unit being a folder of rtl/
    units = defaultdict(lambda: [0, 0, 0, 0])
    files = {}
    for name in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits[name]
        branches = branch_hits[name]
        figures = [sum(1 for c in lines.values() if c), len(lines), sum(1 for c in branches.values() if c),
                   len(branches)]
        files[name] = figures
        unit = units[name.split("/")[1]]
        for index, value in enumerate(figures):
            unit[index] += value
    total = [sum(unit[index] for unit in units.values()) for index in range(4)]

    with open(out / "unreached.txt", "w") as handle:
        for name in sorted(files):
            for line in sorted(line for line, count in line_hits[name].items() if not count):
                handle.write("%s:%d line\n" % (name, line))
            for key in sorted((key for key, count in branch_hits[name].items() if not count),
                              key=lambda key: int(key[0])):
                handle.write("%s:%s %s\n" % (name, key[0], key[2]))
    with open(out / "files.txt", "w") as handle:
        for name, figures in sorted(files.items()):
            handle.write("%-40s %6.1f %% of %5d lines  %6.1f %% of %5d branches\n"
                         % (name, percent(figures[0], figures[1]), figures[1], percent(figures[2], figures[3]),
                            figures[3]))

    print()
    print("%-10s %8s %8s %9s %9s" % ("unit", "lines", "line %", "branches", "branch %"))
    for name, figures in sorted(units.items()) + [("total", total)]:
        print("%-10s %8d %8.1f %9d %9.1f" % (name, figures[1], percent(figures[0], figures[1]), figures[3],
                                              percent(figures[2], figures[3])))
    print()
    log("%d lines and %d branches excluded by %s" % (sum(len(lines) for lines in excluded.values()),
                                                     len({(point["f"], point["l"], point.get("n"), point["o"])
                                                          for point in points if point.get("excluded")
                                                          and (point["page"].startswith("v_branch/")
                                                               or point.get("o") == "case")}),
                                                     args.exclusions))
    log("per file in %s, unreached lines and branches in %s" % (out / "files.txt", out / "unreached.txt"))
    for kind, hit, count in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        if percent(hit, count) < args.min:
            problems.append("%s coverage %.1f %% is under %g %%" % (kind, percent(hit, count), args.min))

    # Count each cover point by its label, over instances and builds
    wanted = {}
    for name in args.points:
        for label in COVER.findall((ROOT / name).read_text()):
            wanted[(name, label)] = 0
    for point in points:
        key = (point.get("f", ""), point.get("o", ""))
        if point.get("page", "").startswith("v_user/") and key in wanted:
            wanted[key] += point["count"]
    print()
    for (name, label), count in sorted(wanted.items(), key=lambda item: item[0][1]):
        print("%-30s %10d%s" % (label, count, "" if count else "  NOT HIT"))
    print()
    missed = [label for (_, label), count in wanted.items() if not count]
    log("%d of %d cover points hit" % (len(wanted) - len(missed), len(wanted)))
    problems += ["cover point %s not hit" % label for label in sorted(missed)]

    if problems:
        fail(problems)
    log("PASS")


if __name__ == "__main__":
    main()
