#!/usr/bin/env python3
"""Counts the on-chip storage of the synthesized design against the limit."""

import argparse
import json
import re
import sys
from collections import Counter

WRAPPER = "tba_ram_sp"
MACRO_MIN_BITS = 4096
FLOP_CELL = re.compile(r"^(DFF|SDF|DHL|DLL)")
MACRO_CELL = re.compile(r"^fakeram7_(\d+)x(\d+)$")
CELL_LINE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(\S+)\s*$")


def const_value(var):
    """Value of a parameter from its CONST node, such as 32'h200 or 32'sh20."""
    for node in var.get("valuep", []):
        if node.get("type") == "CONST":
            match = re.match(r"^\d+'s?([hdbo])([0-9a-fA-F_]+)$", node.get("name", ""))
            if match:
                base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(1)]
                return int(match.group(2).replace("_", ""), base)
    return None


def module_tree(tree):
    """Maps each module to the module names of its cells, and to its origin
    name and parameter values. Verilator names a specialised module after
    the parameters that differ from their defaults only, so the values are
    taken from the module's own parameter declarations."""
    children = {}
    params = {}

    def collect(node, owner):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "MODULE":
                owner = node.get("name")
                children.setdefault(owner, [])
                params[owner] = {"origName": node.get("origName", owner)}
            elif kind == "CELL" and owner is not None:
                children[owner].append(node.get("modName", ""))
            elif kind == "VAR" and owner is not None and node.get("isGParam"):
                params[owner][node.get("name")] = const_value(node)
            for value in node.values():
                if isinstance(value, (dict, list)):
                    collect(value, owner)
        elif isinstance(node, list):
            for item in node:
                collect(item, owner)

    collect(tree, None)
    return children, params


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tree", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--limit", type=int, required=True)
    args = parser.parse_args()

    with open(args.tree) as handle:
        tree = json.load(handle)
    children, params = module_tree(tree)
    if args.top not in children:
        print(f"top {args.top} not found in the elaborated tree")
        return 1

    counts = Counter()

    def visit(module, multiplicity):
        counts[module] += multiplicity
        for child in children.get(module, []):
            visit(child, multiplicity)

    visit(args.top, 1)

    macro_designed = 0
    rows = []
    for module, number in sorted(counts.items()):
        info = params.get(module, {})
        if info.get("origName") != WRAPPER:
            continue
        depth, width = info.get("DEPTH"), info.get("WIDTH")
        if depth is None or width is None:
            print(f"no DEPTH or WIDTH value found for {module}")
            return 1
        if depth * width <= MACRO_MIN_BITS:
            continue
        bits = depth * width * number
        macro_designed += bits
        rows.append((f"RAM {depth} x {width}", number, bits))

    flops = 0
    macro_capacity = 0
    macro_count = Counter()
    seen_cells = False
    with open(args.cells) as handle:
        for line in handle:
            match = CELL_LINE.match(line)
            if not match:
                continue
            seen_cells = True
            number, cell = int(match.group(1)), match.group(2)
            if FLOP_CELL.match(cell):
                flops += number
            macro = MACRO_CELL.match(cell)
            if macro:
                macro_count[cell] += number
                macro_capacity += number * int(macro.group(1)) * int(macro.group(2))
    if not seen_cells:
        print(f"no cell lines found in {args.cells}")
        return 1
    if flops == 0:
        print("no flip-flop cells found; the cell report is not what this script expects")
        return 1

    total = macro_designed + flops
    print("| store | instances | bits |")
    print("|---|---|---|")
    for name, number, bits in rows:
        print(f"| {name} | {number} | {bits:,} |")
    print(f"| flip-flops | | {flops:,} |")
    print(f"| total storage | | {total:,} |")
    print()
    for cell, number in sorted(macro_count.items()):
        print(f"macro {cell}: {number}")
    print(f"macro capacity: {macro_capacity:,} bits")
    verdict = "within" if total <= args.limit else "over"
    print(f"storage: {total:,} bits, {verdict} the limit of {args.limit:,}")
    return 0 if total <= args.limit else 1


if __name__ == "__main__":
    sys.exit(main())
