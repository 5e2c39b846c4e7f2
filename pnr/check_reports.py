#!/usr/bin/env python3
"""Sign-off check of a layout"""

import argparse
import re
import sys
from pathlib import Path

SIGNOFF_LINES = {
    "timing": re.compile(
        r"timing (?P<corner>\w+) (?P<check>setup|hold) worst_slack (?P<wns>-?[0-9.]+) "
        r"total_negative_slack (?P<tns>-?[0-9.]+)$"),
    "violations": re.compile(r"violations setup (?P<setup>\d+) hold (?P<hold>\d+)$"),
    "nets": re.compile(r"nets routed (?P<routed>\d+) unrouted (?P<unrouted>\d+)$"),
    "instances": re.compile(r"instances (?P<instances>\d+)$"),
    "area": re.compile(r"core_area (?P<core>[0-9.]+) die_area (?P<die>[0-9.]+)$"),
}
CORNERS = {"WC": "slow", "BC": "fast"}

DRC_LINES = [
    re.compile(r"violation type: (?P<type>.+)$"),
    re.compile(r"\s*srcs:.*$"),
    re.compile(r"\s*comment:.*$"),
    re.compile(r"\s*bbox = .* on Layer \S+$"),
]

SDC_COMMAND = re.compile(r"^(?P<command>[a-z_]+)\b")
SDC_KNOWN = {"current_design", "set_units", "create_clock", "set_propagated_clock", "set_clock_latency",
             "set_clock_uncertainty", "set_clock_transition", "set_input_delay", "set_output_delay",
             "set_false_path", "set_driving_cell", "set_load", "set_input_transition", "set_max_fanout",
             "set_max_transition", "set_max_capacitance", "set_timing_derate"}
GET_PORTS = re.compile(r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]")
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")


def fail(problems, text):
    problems.append(text)
    print(f"pnr: FAIL: {text}")


def read_signoff(path, problems):
    figures = {"timing": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                if key == "timing":
                    figures["timing"][(match["corner"], match["check"])] = (float(match["wns"]), float(match["tns"]))
                else:
                    figures[key] = match.groupdict()
                break
        else:
            fail(problems, f"{path.name}:{number}: unparsed line: {line}")
    for key in SIGNOFF_LINES:
        if key not in figures:
            fail(problems, f"{path.name}: no '{key}' line")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in figures["timing"]:
                fail(problems, f"{path.name}: no {check} figures at corner {corner}")
    return figures


def count_drc(path, problems):
    violations = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        for pattern in DRC_LINES:
            match = pattern.match(line)
            if match:
                if "type" in pattern.groupindex:
                    violations[match["type"]] = violations.get(match["type"], 0) + 1
                break
        else:
            fail(problems, f"{path.name}:{number}: unparsed line: {line}")
    return violations


def sdc_commands(path):
    """Commands of a written SDC file, with continued lines joined"""
    text = path.read_text().replace("\\\n", " ")
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if line and not line.startswith("#"):
            yield number, line


def check_ports(sdc_path, netlist_path, problems):
    # Read the port bits of the routed netlist
    ports = {}
    with netlist_path.open() as netlist:
        for line in netlist:
            if line.startswith("endmodule"):
                break
            match = PORT_DECLARATION.match(line)
            if not match:
                continue
            direction, high, low, name = match.groups()
            if high is None:
                ports[name] = direction
            else:
                for index in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{index}]"] = direction
    if not ports:
        fail(problems, f"{netlist_path.name}: no port declarations")
        return 0, set()

    # Collect the ports of each delay command, and the clock and false-path starts
    delays = {("input", "min"): set(), ("input", "max"): set(), ("output", "min"): set(), ("output", "max"): set()}
    untimed = set()
    for number, command in sdc_commands(sdc_path):
        match = SDC_COMMAND.match(command)
        if not match or match["command"] not in SDC_KNOWN:
            fail(problems, f"{sdc_path.name}:{number}: unparsed command: {command[:80]}")
            continue
        named = set()
        for braced, bare in GET_PORTS.findall(command):
            named.update((braced or bare).split())
        if match["command"] in ("set_input_delay", "set_output_delay"):
            direction = "input" if match["command"] == "set_input_delay" else "output"
            sides = [side for side in ("min", "max") if f"-{side}" in command.split()] or ["min", "max"]
            for side in sides:
                delays[(direction, side)].update(named)
        elif match["command"] == "create_clock" or (match["command"] == "set_false_path" and "-from" in command):
            untimed.update(named)

    # Name every port without both delays
    missing = []
    for port, direction in sorted(ports.items()):
        if port in untimed:
            continue
        for side in ("min", "max"):
            if port not in delays[(direction, side)]:
                missing.append(f"{port} ({direction}, {side})")
    for entry in missing[:10]:
        fail(problems, f"no delay on {entry}")
    if len(missing) > 10:
        fail(problems, f"{len(missing) - 10} more port delays missing")
    return len(ports), untimed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--results", type=Path, required=True)
    args = parser.parse_args()
    problems = []

    # Find every report first
    paths = {
        "signoff": args.reports / "6_signoff.rpt",
        "drc": args.reports / "5_route_drc.rpt",
        "sdc": args.reports / "6_signoff.sdc",
        "netlist": args.results / "6_final.v",
    }
    for name, path in paths.items():
        if not path.is_file():
            fail(problems, f"missing {path}")
    if problems:
        return 1

    print("pnr: reading the sign-off figures")
    figures = read_signoff(paths["signoff"], problems)
    print("pnr: counting router DRC violations")
    violations = count_drc(paths["drc"], problems)
    print("pnr: checking the port delays")
    port_count, untimed = check_ports(paths["sdc"], paths["netlist"], problems)

    # Print the figures and judge them
    print(f"{'corner':8} {'check':6} {'worst slack ps':>15} {'total negative ps':>18}")
    for (corner, check), (wns, tns) in sorted(figures["timing"].items()):
        print(f"{CORNERS.get(corner, corner):8} {check:6} {wns:15.1f} {tns:18.1f}")
        if wns < 0:
            fail(problems, f"negative {check} slack at the {CORNERS.get(corner, corner)} corner: {wns:.1f} ps")
    if "nets" in figures:
        routed, unrouted = int(figures["nets"]["routed"]), int(figures["nets"]["unrouted"])
        print(f"nets routed {routed}, unrouted {unrouted}")
        if unrouted or not routed:
            fail(problems, f"{unrouted} nets unrouted")
    print(f"router DRC violations {sum(violations.values())}"
          + "".join(f", {kind} {count}" for kind, count in sorted(violations.items())))
    if violations:
        fail(problems, "the router left DRC violations")
    print(f"ports {port_count}, untimed by the constraints: {' '.join(sorted(untimed)) or 'none'}")
    if "instances" in figures and "area" in figures:
        print(f"instances {figures['instances']['instances']}, core area {float(figures['area']['core']):.0f} um2, "
              f"die area {float(figures['area']['die']):.0f} um2")

    print("pnr: FAILED" if problems else "pnr: PASS")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
