#!/usr/bin/env python3
"""Flop list for fault injection"""

import argparse
import json
import sys


def children(node):
    for value in node.values():
        if isinstance(value, list):
            for child in value:
                if isinstance(child, dict):
                    yield child


def walk(node):
    yield node
    for child in children(node):
        yield from walk(child)


def target_var(node):
    # Follow selects down to the variable that an assignment writes
    while node.get("type") in ("SEL", "ARRAYSEL", "STRUCTSEL", "MEMBERSEL", "WORDSEL"):
        node = node["fromp"][0]
    if node.get("type") == "VARREF":
        return node.get("varp")
    return None


def clocked(always):
    for item in walk(always):
        if item.get("type") == "SENITEM" and item.get("edgeType") in ("POS", "NEG"):
            return True
    return False


def module_vars(module):
    # Static variables of the module, generate blocks included
    found = {}

    def visit(node, prefix):
        for child in children(node):
            kind = child.get("type")
            if kind == "VAR" and child.get("lifetime", "").startswith("VSTATIC"):
                found[child["addr"]] = (prefix, child["name"])
            elif kind == "GENBLOCK":
                visit(child, prefix + [child.get("name", "")])
            elif kind in ("ALWAYS", "INITIAL", "FUNC", "TASK", "BEGIN"):
                continue
            else:
                visit(child, prefix)

    visit(module, [])
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tree", help="parser output of the simulator (.tree.json)")
    parser.add_argument("--vlt", required=True, help="access rules to write")
    parser.add_argument("--list", required=True, help="flop variables per module to write")
    parser.add_argument("--exclude-module", action="append", default=[])
    args = parser.parse_args()

    # Load the tree
    print(f"fi_flops: reading {args.tree}")
    with open(args.tree) as handle:
        tree = json.load(handle)

    # Collect the clocked targets of every module
    rules = set()
    rows = []
    for module in tree.get("modulesp", []):
        if module.get("type") != "MODULE":
            continue
        name = module.get("origName", module["name"])
        if any(name.startswith(prefix) for prefix in args.exclude_module):
            continue
        variables = module_vars(module)
        targets = set()
        for node in walk(module):
            if node.get("type") != "ALWAYS" or not clocked(node):
                continue
            for statement in walk(node):
                if statement.get("type") in ("ASSIGNDLY", "ASSIGN"):
                    address = target_var(statement["lhsp"][0])
                    if address in variables:
                        targets.add(address)
        for address in sorted(targets, key=lambda item: variables[item][1]):
            prefix, var = variables[address]
            rules.add((name, var))
            rows.append((name, ".".join(prefix + [var])))

    # Write the rules and the list
    with open(args.vlt, "w") as handle:
        handle.write("`verilator_config\n")
        for module, var in sorted(rules):
            handle.write(f'public_flat_rw -module "{module}" -var "{var}"\n')
    with open(args.list, "w") as handle:
        for module, var in sorted(set(rows)):
            handle.write(f"{module} {var}\n")
    print(f"fi_flops: {len(rows)} flop variables in {len({row[0] for row in rows})} modules")
    return 0


if __name__ == "__main__":
    sys.exit(main())
