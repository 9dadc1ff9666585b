#!/usr/bin/env python3
import argparse
import pathlib
import re

NOTE = re.compile(
    r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of \d+ ps is (met with|missed by) (-?\d+) ps"
)
PATH = re.compile(r"^Path from (\S+) to (\S+): .* slack (-?[\d.]+)$")
CORNER = re.compile(r"^corner (\S+) setup_wns (\S+) hold_wns (\S+)$")
VERDICT = re.compile(r"Verdict: (\S+) \(exit (\d+)\)")
CORE = re.compile(r"IFP-0102\] Core area: +([\d.]+) um\^2")
ROUTER = re.compile(r"DRT-0199\].*= *(\d+)")
UNROUTED = re.compile(r"^signal_nets (\d+) unrouted (\d+)$", re.MULTILINE)
MACRO = re.compile(r"^\s*(fakeram\w+)\s+\S+\s*\(", re.MULTILINE)


def synthesis(unit_dir):
    log = unit_dir / "synth.log"
    if not log.exists():
        return None
    match = NOTE.search(log.read_text())
    if not match:
        return None
    cells, registers, area, word, slack = match.groups()
    slack = int(slack) if word == "met with" else -int(slack)
    worst = None
    estimate = unit_dir / "estimate.txt"
    if estimate.exists():
        for line in estimate.read_text().splitlines():
            path = PATH.match(line)
            if path and (worst is None or float(path.group(3)) < worst[2]):
                worst = (path.group(1), path.group(2), float(path.group(3)))
    return int(cells), int(registers), float(area), slack, worst


def layout(pnr_dir, unit):
    report = pnr_dir / "reports" / "asap7" / unit / "base" / "corner_report.txt"
    if not report.exists():
        return None
    corners = {}
    for line in report.read_text().splitlines():
        match = CORNER.match(line)
        if match:
            corners[match.group(1)] = (float(match.group(2)), float(match.group(3)))
    return corners


def floorplan(pnr_dir, unit):
    """Macros, core area, router violations and unrouted nets of a routed unit."""
    logs = pnr_dir / "logs" / "asap7" / unit / "base"
    netlist = pnr_dir / "results" / "asap7" / unit / "base" / "6_final.v"
    report = pnr_dir / "reports" / "asap7" / unit / "base" / "corner_report.txt"
    figures = {}
    if netlist.exists():
        figures["macros"] = str(len(MACRO.findall(netlist.read_text())))
    plan = logs / "2_1_floorplan.log"
    if plan.exists():
        match = CORE.search(plan.read_text())
        if match:
            figures["core"] = f"{float(match.group(1)):.0f}"
    route = logs / "5_2_route.log"
    if route.exists():
        found = ROUTER.findall(route.read_text())
        if found:
            figures["violations"] = found[-1]
    if report.exists():
        match = UNROUTED.search(report.read_text())
        if match:
            figures["nets"] = match.group(1)
            figures["unrouted"] = match.group(2)
    return figures


def equivalence(eq_dir):
    log = eq_dir / "eqcheck.log"
    if not log.exists():
        return "not run"
    match = VERDICT.search(log.read_text())
    return f"{match.group(1)} ({match.group(2)})" if match else "no verdict"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow-dir", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    flow = pathlib.Path(args.flow_dir)

    print("| unit | cells | registers | area um2 | est. slack ps | worst path (estimate) |")
    print("|---|---|---|---|---|---|")
    for unit in args.units:
        figures = synthesis(flow / "unit" / unit)
        if figures is None:
            print(f"| {unit} | not run | | | | |")
            continue
        cells, registers, area, slack, worst = figures
        path = f"{worst[0]} to {worst[1]} ({worst[2]:.0f})" if worst else ""
        print(f"| {unit} | {cells} | {registers} | {area:.0f} | {slack} | {path} |")

    print()
    print("| unit | WC setup | WC hold | BC setup | BC hold | routed netlist equivalence |")
    print("|---|---|---|---|---|---|")
    for unit in args.units:
        corners = layout(flow / "pnr" / unit, unit)
        verdict = equivalence(flow / "eq" / f"routed_{unit}")
        if not corners:
            print(f"| {unit} | not run | | | | {verdict} |")
            continue
        wc = corners.get("WC", (float("nan"), float("nan")))
        bc = corners.get("BC", (float("nan"), float("nan")))
        print(f"| {unit} | {wc[0]:.2f} | {wc[1]:.2f} | {bc[0]:.2f} | {bc[1]:.2f} | {verdict} |")

    print()
    print("| unit | macros | core um2 | router violations | signal nets | unrouted |")
    print("|---|---|---|---|---|---|")
    for unit in args.units:
        figures = floorplan(flow / "pnr" / unit, unit)
        row = [figures.get(key, "missing")
               for key in ("macros", "core", "violations", "nets", "unrouted")]
        print(f"| {unit} | " + " | ".join(row) + " |")


if __name__ == "__main__":
    main()
