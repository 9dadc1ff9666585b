#!/usr/bin/env python3
"""Counts the on-chip storage of the synthesized design against the limit."""

import argparse
import json
import re
import sys
from collections import Counter

WRAPPER = re.compile(r"^tba_ram_sp__D([0-9a-f]+)_W([0-9a-f]+)$")
FLOP_CELL = re.compile(r"^(DFF|SDF|DHL|DLL)")
MACRO_CELL = re.compile(r"^fakeram7_(\d+)x(\d+)$")
CELL_LINE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(\S+)\s*$")


def module_children(tree):
    """Maps each module name to a list of the module names of its cells."""
    children = {}

    def collect(node, owner):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "MODULE":
                owner = node.get("name")
                children.setdefault(owner, [])
            elif kind == "CELL" and owner is not None:
                children[owner].append(node.get("modName", ""))
            for value in node.values():
                if isinstance(value, (dict, list)):
                    collect(value, owner)
        elif isinstance(node, list):
            for item in node:
                collect(item, owner)

    collect(tree, None)
    return children


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tree", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--limit", type=int, required=True)
    args = parser.parse_args()

    with open(args.tree) as handle:
        tree = json.load(handle)
    children = module_children(tree)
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
        match = WRAPPER.match(module)
        if not match:
            continue
        depth, width = int(match.group(1), 16), int(match.group(2), 16)
        if depth * width <= 4096:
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
