#!/usr/bin/env python3
"""Counts the on-chip storage of the synthesized design against the limit,
and splits it by unit and RAM wrapper."""

import argparse
import json
import re
import sys
from collections import Counter

WRAPPER = "tba_ram_sp"
RAM_WRAPPERS = ("tba_ram_sp", "tba_ram_2p")
POOL = "tba_pool"
MACRO_MIN_BITS = 4096
FLOP_CELL = re.compile(r"^(DFF|SDF|DHL|DLL)")
MACRO_CELL = re.compile(r"^fakeram7_(\d+)x(\d+)$")
CELL_LINE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(\S+)\s*$")
INSTANCE_LINE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INDEX = re.compile(r"\[\d+\]")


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
    cells = {}

    def collect(node, owner, scope):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "MODULE":
                owner = node.get("name")
                scope = ()
                children.setdefault(owner, [])
                cells.setdefault(owner, [])
                params[owner] = {"origName": node.get("origName", owner)}
            elif kind == "GENBLOCK" and node.get("name"):
                scope = scope + (node["name"],)
            elif kind == "CELL" and owner is not None:
                children[owner].append(node.get("modName", ""))
                cells[owner].append((".".join(scope + (node.get("name", ""),)), node.get("modName", "")))
            elif kind == "VAR" and owner is not None and node.get("isGParam"):
                params[owner][node.get("name")] = const_value(node)
            for value in node.values():
                if isinstance(value, (dict, list)):
                    collect(value, owner, scope)
        elif isinstance(node, list):
            for item in node:
                collect(item, owner, scope)

    collect(tree, None, ())
    return children, params, cells


def netlist_cells(path):
    """Flip-flop and macro instances of the flattened netlist, by cell."""
    found = {}
    with open(path) as handle:
        for line in handle:
            match = INSTANCE_LINE.match(line)
            if not match:
                continue
            cell = match.group(1)
            if FLOP_CELL.match(cell) or MACRO_CELL.match(cell):
                found.setdefault(cell, []).append(match.group(2).lstrip("\\"))
    return found


def ram_stores(module, path, cells, params):
    """RAM wrapper instances below a module, as (path, module) pairs."""
    stores = []
    for name, child in cells.get(module, []):
        child_path = f"{path}.{name}"
        if params.get(child, {}).get("origName") in RAM_WRAPPERS:
            stores.append((child_path, child))
        else:
            stores.extend(ram_stores(child, child_path, cells, params))
    return stores


def owner_of(name, owners):
    """The longest path of owners that the flattened name lies below."""
    parts = name.split(".")
    for end in range(len(parts) - 1, 0, -1):
        prefix = ".".join(parts[:end])
        if prefix in owners:
            return prefix
    return None


def designed_macro_bits(info):
    depth, width = info.get("DEPTH"), info.get("WIDTH")
    if info.get("origName") != WRAPPER or depth * width <= MACRO_MIN_BITS:
        return 0
    return depth * width


def rst_table(header, rows):
    widths = [max(len(str(row[col])) for row in [header] + rows) for col in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(f"{cell:<{width}}" for cell, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(f"{cell:<{width}}" for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return lines


def unit_report(top, cells, params, netlist, flop_count, macro_count, macro_designed, flops):
    """Storage per instance of the top's children and per RAM wrapper in
    them. Returns the lines of the table and the notes below it, or an error
    when the netlist does not add up to the cell report and the totals."""
    reported = flop_count + macro_count
    for cell in set(reported) | set(netlist):
        listed = len(netlist.get(cell, []))
        if listed != reported[cell]:
            return None, f"netlist has {listed} instances of {cell}, the cell report {reported[cell]}"

    units = cells.get(top, [])
    stores = {}
    for name, module in units:
        for path, wrapper in ram_stores(module, name, cells, params):
            info = params.get(wrapper, {})
            if info.get("DEPTH") is None or info.get("WIDTH") is None:
                return None, f"no DEPTH or WIDTH value found for {wrapper} at {path}"
            stores[path] = (name, wrapper)

    owners = set(stores) | {name for name, _ in units}
    flop_bits = Counter()
    macros = Counter()
    for cell, names in netlist.items():
        for name in names:
            owner = owner_of(name, owners)
            if MACRO_CELL.match(cell):
                if owner not in stores:
                    return None, f"macro {name} lies in no RAM wrapper"
                macros[owner] += 1
            else:
                flop_bits[owner] += 1

    for path, (_, wrapper) in stores.items():
        if designed_macro_bits(params[wrapper]) and macros[path] == 0:
            return None, f"no macro found below {path} in the netlist"

    rows = []
    unit_macro_sum = 0
    unit_flop_sum = flop_bits[None]
    for name, module in units:
        groups = {}
        for path, (unit, wrapper) in stores.items():
            if unit != name:
                continue
            info = params[wrapper]
            key = (INDEX.sub("[*]", path[len(name) + 1:]), info["origName"], info["DEPTH"], info["WIDTH"])
            count, macro_bits, flop_sum, _ = groups.get(key, (0, 0, 0, path))
            groups[key] = (count + 1, macro_bits + designed_macro_bits(info), flop_sum + flop_bits[path], path)
        unit_macro = sum(group[1] for group in groups.values())
        unit_flops = flop_bits[name] + sum(group[2] for group in groups.values())
        unit_macro_sum += unit_macro
        unit_flop_sum += unit_flops
        rows.append([name, params.get(module, {}).get("origName", module), "", "",
                     f"{unit_macro:,}", f"{unit_flops:,}", f"{unit_macro + unit_flops:,}"])
        ordered = sorted(groups.items(), key=lambda item: (-(item[1][1] + item[1][2]), item[0]))
        # A wrapper that stands alone keeps its own indices
        for (pattern, wrapper, depth, width), (count, macro_bits, flop_sum, path) in ordered:
            rows.append([path if count == 1 else f"{name}.{pattern}", wrapper, f"{depth} x {width}", str(count),
                         f"{macro_bits:,}", f"{flop_sum:,}", f"{macro_bits + flop_sum:,}"])
        if groups:
            rows.append([f"{name}, other flip-flops", "", "", "", "0", f"{flop_bits[name]:,}", f"{flop_bits[name]:,}"])
    if flop_bits[None]:
        rows.append(["outside the units", "", "", "", "0", f"{flop_bits[None]:,}", f"{flop_bits[None]:,}"])
    rows.append(["total", "", "", "", f"{unit_macro_sum:,}", f"{unit_flop_sum:,}",
                 f"{unit_macro_sum + unit_flop_sum:,}"])

    if unit_macro_sum != macro_designed or unit_flop_sum != flops:
        return None, (f"units add up to {unit_macro_sum:,} macro and {unit_flop_sum:,} flip-flop bits, "
                      f"the totals are {macro_designed:,} and {flops:,}")

    header = ["Unit or store", "Module", "Shape", "Instances", "Macro bits", "Flip-flop bits", "Bits"]
    lines = rst_table(header, rows)

    # POOL PAGES
    for name, module in units:
        info = params.get(module, {})
        if info.get("origName") != POOL:
            continue
        pages = [path for path, (unit, _) in stores.items() if unit == name]
        shapes = {(params[stores[path][1]]["DEPTH"], params[stores[path][1]]["WIDTH"]) for path in pages}
        if info.get("N_PAGES") != len(pages) or len(shapes) != 1:
            return None, f"pool {name} has {len(pages)} page wrappers against N_PAGES {info.get('N_PAGES')}"
        depth, width = shapes.pop()
        bits = sum(designed_macro_bits(params[stores[path][1]]) for path in pages)
        lines.append("")
        lines.append(f"pool {name}: {len(pages)} pages of {depth} x {width}, {bits:,} macro bits "
                     f"in {sum(macros[path] for path in pages)} macros")
    return lines, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tree", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--limit", type=int, required=True)
    args = parser.parse_args()

    with open(args.tree) as handle:
        tree = json.load(handle)
    children, params, cells = module_tree(tree)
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
    flop_count = Counter()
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
                flop_count[cell] += number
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

    # PER UNIT
    netlist = netlist_cells(args.netlist)
    lines, error = unit_report(args.top, cells, params, netlist, flop_count, macro_count,
                               macro_designed, flops)
    print()
    if error:
        print(f"storage per unit: {error}")
        return 1
    print("\n".join(lines))
    return 0 if total <= args.limit else 1


if __name__ == "__main__":
    sys.exit(main())
