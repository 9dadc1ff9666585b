#!/usr/bin/env python3
"""Merges the Verilator coverage data of every passing run, checks line and
branch coverage of the RTL and the test plan's functional bins."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

TOOL = "verilator_coverage"
FIGURE = re.compile(r"^\s+(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
NAME = re.compile(r"^  (\S+)\s*$")
# Verilator names a covergroup declared in a class by its own name behind this prefix
CLASS_PREFIX = "__vlAnonCG_"


class ReportError(Exception):
    pass


def tool(args):
    try:
        proc = subprocess.run([TOOL] + args, capture_output=True, text=True, check=False)
    except OSError as error:
        raise ReportError(f"cannot run {TOOL}: {error}") from error
    if proc.returncode != 0:
        raise ReportError(f"{TOOL} {' '.join(args)} failed:\n{proc.stdout}{proc.stderr}")
    return proc.stdout


def summary(text, where):
    """Totals by coverage type from the "Coverage Summary" block."""
    lines = text.splitlines()
    if "Coverage Summary:" not in lines:
        raise ReportError(f"no coverage summary for {where}, the data is missing or unreadable")
    totals = {}
    for line in lines[lines.index("Coverage Summary:") + 1:]:
        match = FIGURE.match(line)
        if not match:
            break
        totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch"):
        if kind not in totals:
            raise ReportError(f"no {kind} figure in the coverage summary of {where}")
    return totals


def sections(text):
    """Figures by name and type for every block of a hierarchical report."""
    blocks = {}
    block = None
    name = None
    for line in text.splitlines():
        if line.endswith("Coverage Summary:"):
            # the totals block is read by summary()
            title = line[:-len("Coverage Summary:")].strip()
            block = blocks.setdefault(title, {}) if title else None
            name = None
            continue
        if block is None:
            continue
        match = NAME.match(line)
        if match:
            name = match.group(1)
            continue
        match = FIGURE.match(line)
        if match and name is not None:
            block.setdefault(name, {})[match.group(1)] = (int(match.group(2)), int(match.group(3)))
        elif line.strip():
            raise ReportError(f"unexpected line in the coverage report: {line!r}")
    return blocks


def rtl_modules(root):
    names = set()
    for path in (root / "rtl").glob("*.sv"):
        names.add(path.stem)
    return names


def read_plan(path):
    plan = []
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            plan.append(line)
    if not plan:
        raise ReportError(f"{path} lists no bin")
    return plan


def read_unmet(path):
    unmet = {}
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        words = raw.split(None, 2)
        if len(words) < 3 or words[1] not in ("release", "open"):
            raise ReportError(f"{path}: needs a bin, release or open, and a reason: {raw}")
        unmet[words[0]] = (words[1], words[2].strip())
    return unmet


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder searched for coverage.dat files")
    parser.add_argument("--out", required=True, help="folder for the merged data and reports")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--plan", default="dv/cover_points.txt")
    parser.add_argument("--unmet", default="dv/cover_unmet.txt",
                        help="bins of the plan known not to be hit, with reasons")
    args = parser.parse_args()
    root = pathlib.Path(__file__).resolve().parent.parent
    try:
        return report(args, root)
    except ReportError as error:
        print(f"coverage: {error}")
        print("RESULT: FAIL")
        return 1


def report(args, root):
    files = sorted(pathlib.Path(args.data).rglob("coverage.dat"))
    if not files:
        raise ReportError(f"no coverage data under {args.data}")
    tops = sorted({path.parent.parent.name for path in files})
    print(f"coverage data: {len(files)} passing runs of {', '.join(tops)}")
    for top in ("tb_top", "tb_rx_top"):
        if top not in tops:
            raise ReportError(f"no passing run of {top} left coverage data")

    # Every run's data must read on its own before it is merged. Runs of one
    # testbench hold the same points, so a file cut short shows as a smaller
    # total than its siblings.
    shapes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        texts = list(pool.map(lambda path: tool(["--report", "summary", str(path)]), files))
    for path, text in zip(files, texts):
        totals = summary(text, path)
        shape = tuple(sorted((kind, total) for kind, (_, total) in totals.items()))
        shapes.setdefault(path.parent.parent.name, {}).setdefault(shape, []).append(path)
    for top, variants in shapes.items():
        if len(variants) > 1:
            smallest = min(variants, key=lambda shape: sum(total for _, total in shape))
            names = ", ".join(str(path) for path in variants[smallest])
            raise ReportError(f"runs of {top} hold different numbers of points, "
                              f"the fewest in {names}")

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    tool(["--write", str(merged)] + [str(path) for path in files])
    if not merged.exists():
        raise ReportError(f"{TOOL} wrote no {merged}")

    text = tool(["--report", "summary,hier", str(merged)])
    (out / "report.txt").write_text(text)
    totals = summary(text, merged)
    blocks = sections(text)
    units = blocks.get("Design Unit")
    hier = blocks.get("Hierarchy")
    if units is None or hier is None:
        raise ReportError("the coverage report has no hierarchy or design unit section")
    annotate = out / "annotate"
    tool(["--annotate", str(annotate), "--filter-type", "line|branch", str(merged)])

    result = code_coverage(args, root, totals, units)
    result |= functional_coverage(args, root, hier)
    print(f"merged data in {merged}, annotated sources in {annotate}")
    print("RESULT: PASS" if result == 0 else "RESULT: FAIL")
    return result


def code_coverage(args, root, totals, units):
    """Line and branch figures of the RTL, with the design units listed."""
    modules = rtl_modules(root)
    # a parameterized module's specializations carry a suffix after "__"
    outside = [name for name, figures in units.items()
               if ("line" in figures or "branch" in figures) and name.split("__")[0] not in modules]
    if outside:
        raise ReportError("line or branch points outside the RTL: " + ", ".join(sorted(outside)))
    per_module = {}
    for name, figures in units.items():
        base = name.split("__")[0]
        if base not in modules:
            continue
        row = per_module.setdefault(base, {"line": [0, 0], "branch": [0, 0]})
        for kind in ("line", "branch"):
            hit, total = figures.get(kind, (0, 0))
            row[kind][0] += hit
            row[kind][1] += total
    print(f"{'module':32s} {'lines':>12s} {'branches':>12s}")
    for name in sorted(per_module):
        cells = []
        for kind in ("line", "branch"):
            hit, total = per_module[name][kind]
            cells.append(f"{hit}/{total}" if total else "-")
        print(f"{name:32s} {cells[0]:>12s} {cells[1]:>12s}")
    result = 0
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        if total == 0:
            raise ReportError(f"no {kind} points in the merged data")
        percent = 100.0 * hit / total
        verdict = "met" if percent >= args.target else "missed"
        print(f"RTL {kind} coverage: {hit}/{total} = {percent:.1f} % ({verdict}, target {args.target:g} %)")
        if percent < args.target:
            result = 1
    return result


def functional_coverage(args, root, hier):
    """Every bin of the plan is in the data, and each is hit or listed with its reason."""
    plan = read_plan(root / args.plan)
    unmet = read_unmet(root / args.unmet)
    parents = {name.rsplit(".", 1)[0] for name in hier if "." in name}
    bins = {}
    kinds = {}
    for name, figures in hier.items():
        if name in parents:
            continue
        for kind in ("covergroup", "user"):
            if kind in figures:
                bins[name.replace(CLASS_PREFIX, "")] = figures[kind][0]
                kinds[name.replace(CLASS_PREFIX, "")] = kind
    result = 0
    absent = [name for name in plan if name not in bins]
    if absent:
        raise ReportError("bins of the plan not in the coverage data: " + ", ".join(absent))
    for name in unmet:
        if name not in plan:
            raise ReportError(f"{args.unmet} names {name}, which the plan does not list")
    extra = [name for name in bins if name not in plan and kinds[name] == "covergroup"]
    if extra:
        raise ReportError("covergroup bins missing from the plan: " + ", ".join(sorted(extra)))
    others = [name for name in bins if name not in plan]
    if others:
        print(f"cover properties outside the plan: {sum(1 for name in others if bins[name])}"
              f"/{len(others)} hit")
    hit = [name for name in plan if bins[name] > 0]
    print(f"functional bins: {len(hit)}/{len(plan)} hit")
    for name in plan:
        if bins[name] > 0:
            if name in unmet:
                print(f"bin listed as not hit is now hit: {name}")
            continue
        if name in unmet:
            kind, reason = unmet[name]
            label = "release runs only" if kind == "release" else "not hit"
            print(f"bin {label}: {name} ({reason})")
        else:
            print(f"bin not hit and not listed: {name}")
            result = 1
    return result


if __name__ == "__main__":
    sys.exit(main())
