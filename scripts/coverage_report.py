#!/usr/bin/env python3
"""Merges the Verilator coverage data of every passing run, checks line and
branch coverage of the RTL for each block and for all of them merged, and the
test plan's functional bins."""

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

# Each block: its name, its RTL file list and its top-level testbench.
# A testbench counts for the fronthaul build when it is that build's top-level
# testbench or compiles any file of the ingress list. Its file list may name
# other RTL files, since the top-level testbench shares the DMA build's
# environment, but only modules it instantiates carry points, and those must
# be in the fronthaul build's list. Of the others, a testbench counts for the
# receive block when every RTL file it compiles is in the receive block's list
# and at least one is not in the downlink's. It counts for the downlink when
# the downlink's list holds every RTL file it compiles and it does not count
# for the receive block, so the unit testbenches of shared modules alone
# (tb_fft, tb_ram) are the downlink's.
# Every point carries the instance path of its testbench, so the blocks'
# points never overlap, and their sum is the merged figure.
BLOCKS = (
    ("downlink", "rtl/tba.f", "tb_top"),
    ("receive", "rtl/tba_rx.f", "tb_rx_top"),
    ("fronthaul", "rtl/tba_fh.f", "tb_fh_top"),
)
# RTL files of the fronthaul ingress alone, which mark its unit testbenches
FH_INGRESS = "rtl/tba_fh_ingress.f"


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


def read_flist(root, path, seen=None):
    """Source files of a file list, nested lists included, in order."""
    seen = set() if seen is None else seen
    if path in seen:
        raise ReportError(f"file list {path} includes itself")
    seen.add(path)
    full = root / path
    if not full.exists():
        raise ReportError(f"no file list {path}")
    files = []
    words = []
    for raw in full.read_text().splitlines():
        words += raw.split("//", 1)[0].split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            if index + 1 == len(words):
                raise ReportError(f"{path}: -f without a file list")
            files += read_flist(root, words[index + 1], seen)
            index += 2
            continue
        if not word.startswith(("+", "-")):
            files.append(word)
        index += 1
    return files


def design_files(files):
    """The RTL files of a list, without the macro simulation models."""
    return {name for name in files
            if name.startswith("rtl/") and not name.startswith("rtl/models/") and name.endswith(".sv")}


def block_testbenches(root):
    """The block of every testbench, by the rule above BLOCKS."""
    lists = {name: design_files(read_flist(root, flist)) for name, flist, _ in BLOCKS}
    downlink, receive = lists["downlink"], lists["receive"]
    ingress = design_files(read_flist(root, FH_INGRESS))
    if not ingress:
        raise ReportError(f"{FH_INGRESS} lists no RTL file")
    fronthaul_top = next(top for name, _, top in BLOCKS if name == "fronthaul")
    owner = {}
    for flist in sorted(root.glob("dv/**/tb_*.f")):
        design = design_files(read_flist(root, str(flist.relative_to(root))))
        if not design:
            raise ReportError(f"testbench {flist.stem} compiles no RTL file")
        if flist.stem == fronthaul_top or design & ingress:
            owner[flist.stem] = "fronthaul"
        elif design <= receive and design - downlink:
            owner[flist.stem] = "receive"
        elif design <= downlink:
            owner[flist.stem] = "downlink"
        else:
            stray = sorted(design - receive) if design - downlink else sorted(design - downlink)
            raise ReportError(f"testbench {flist.stem} fits no block, it compiles {', '.join(stray)}")
    for name, _, top in BLOCKS:
        if owner.get(top) != name:
            raise ReportError(f"the top-level testbench {top} does not count for the {name} block")
    return owner, lists


def landing_runs(root, known):
    """Runs of the landing list in Verilator, and the known failures among them."""
    sys.path.insert(0, str(root / "dv"))
    try:
        import run_tests  # pylint: disable=import-outside-toplevel
        runs, _, _ = run_tests.discover([], ("tests",), "verilator")
        failing = run_tests.read_known(root / known)
    except SystemExit as error:
        raise ReportError(f"the run lists do not read: {error}") from error
    finally:
        sys.path.pop(0)
    return [run["name"] for run in runs], failing


def read_plan(path):
    """Bins of the plan, each with the runs that must reach it on their own."""
    plan = []
    for raw in path.read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        runs = words[1:]
        for run in runs:
            if run.count(":") != 1:
                raise ReportError(f"{path}: a run is named as testbench:run, not {run}")
        plan.append((words[0], runs))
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
    parser.add_argument("--known", default="dv/known_failures.txt",
                        help="runs that fail on the current design, which leave no data")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="data files read side by side")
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
    for _, _, top in BLOCKS:
        if top not in tops:
            raise ReportError(f"no passing run of {top} left coverage data")
    owner, lists = block_testbenches(root)
    unknown = [top for top in tops if top not in owner]
    if unknown:
        raise ReportError("coverage data of testbenches without a file list: " + ", ".join(unknown))
    # A run of the landing list without data failed or did not run, and only
    # a known failure may leave its block's figures without it.
    landing, failing = landing_runs(root, args.known)
    have = {f"{path.parent.parent.name}:{path.parent.name}" for path in files}
    silent = [name for name in landing if name not in have]
    excused = [name for name in silent if name in failing]
    if excused:
        print("known failures without coverage data: " + ", ".join(excused))
    missing = [name for name in silent if name not in failing]
    if missing:
        raise ReportError("runs of the landing list without coverage data: " + ", ".join(missing))
    others = sorted(have - set(landing))
    if others:
        print("data of runs outside the landing list, counted too: " + ", ".join(others))

    # Every run's data must read on its own before it is merged. Runs of one
    # testbench hold the same points, so a file cut short shows as a smaller
    # total than its siblings.
    shapes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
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
    annotate_sources(merged, annotate)

    result = code_coverage(args, root, totals, units)
    result |= block_coverage(args, out, files, owner, lists, totals)
    result |= functional_coverage(args, root, hier, files)
    print(f"merged data in {merged}, annotated sources in {annotate}")
    print("RESULT: PASS" if result == 0 else "RESULT: FAIL")
    return result


def annotate_sources(data, folder):
    """Annotated sources of the line and of the branch points, one folder each.

    The type filter is a wildcard pattern, not a regular expression, so one
    pattern cannot name both types."""
    for kind in ("line", "branch"):
        (folder / kind).mkdir(parents=True, exist_ok=True)
        tool(["--annotate", str(folder / kind), "--filter-type", kind, str(data)])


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
        print(f"RTL {kind} coverage, all blocks merged: {hit}/{total} = {percent:.1f} % "
              f"({verdict}, target {args.target:g} %)")
        if percent < args.target:
            result = 1
    return result


def block_coverage(args, out, files, owner, lists, totals):
    """Line and branch figures of each block from its own testbenches' runs,
    which must add up to the merged figures."""
    result = 0
    summed = {"line": [0, 0], "branch": [0, 0]}
    figures = []
    for name, flist, _ in BLOCKS:
        mine = [path for path in files if owner[path.parent.parent.name] == name]
        if not mine:
            raise ReportError(f"no coverage data of the {name} block")
        benches = sorted({path.parent.parent.name for path in mine})
        print(f"{name} block: {len(mine)} passing runs of {', '.join(benches)}")
        data = out / f"{name}.dat"
        data.unlink(missing_ok=True)
        tool(["--write", str(data)] + [str(path) for path in mine])
        if not data.exists():
            raise ReportError(f"{TOOL} wrote no {data}")
        text = tool(["--report", "summary,hier", str(data)])
        (out / f"{name}.txt").write_text(text)
        block_totals = summary(text, data)
        units = sections(text).get("Design Unit")
        if units is None:
            raise ReportError(f"the coverage report of the {name} block has no design unit section")
        modules = {pathlib.Path(path).stem for path in lists[name]}
        outside = sorted(unit for unit, kinds in units.items()
                         if ("line" in kinds or "branch" in kinds) and unit.split("__")[0] not in modules)
        if outside:
            raise ReportError(f"line or branch points of the {name} block outside {flist}: " + ", ".join(outside))
        annotate_sources(data, out / f"annotate_{name}")
        for kind in ("line", "branch"):
            hit, total = block_totals[kind]
            if total == 0:
                raise ReportError(f"no {kind} points in the data of the {name} block")
            summed[kind][0] += hit
            summed[kind][1] += total
            figures.append((f"{name} block", kind, hit, total))
    for kind in ("line", "branch"):
        if tuple(summed[kind]) != totals[kind]:
            raise ReportError(f"the blocks' {kind} points add up to {summed[kind][0]}/{summed[kind][1]}, "
                              f"the merged data holds {totals[kind][0]}/{totals[kind][1]}")
    for where, kind, hit, total in figures:
        percent = 100.0 * hit / total
        verdict = "met" if percent >= args.target else "missed"
        print(f"RTL {kind} coverage, {where}: {hit}/{total} = {percent:.1f} % "
              f"({verdict}, target {args.target:g} %)")
        if percent < args.target:
            result = 1
    return result


def leaf_bins(hier):
    """Hit counts and kinds of the covergroup bins and cover properties of a hierarchical report."""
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
    return bins, kinds


def run_bins(plan, files):
    """Bins that named runs must reach, each checked in that run's own data."""
    by_run = {f"{path.parent.parent.name}:{path.parent.name}": path for path in files}
    result = 0
    for name, runs in plan:
        for run in runs:
            if run not in by_run:
                raise ReportError(f"bin {name} must be reached by {run}, which left no coverage data")
            bins, _ = leaf_bins(sections(tool(["--report", "summary,hier", str(by_run[run])])).get("Hierarchy", {}))
            if name not in bins:
                raise ReportError(f"bin {name} is not in the data of {run}")
            if bins[name] > 0:
                print(f"bin reached by {run}: {name}")
            else:
                print(f"bin not reached by {run}: {name}")
                result = 1
    return result


def functional_coverage(args, root, hier, files):
    """Every bin of the plan is in the data, and each is hit or listed with its reason."""
    plan = read_plan(root / args.plan)
    unmet = read_unmet(root / args.unmet)
    bins, kinds = leaf_bins(hier)
    required = plan
    plan = [name for name, _ in plan]
    absent = [name for name in plan if name not in bins]
    if absent:
        raise ReportError("bins of the plan not in the coverage data: " + ", ".join(absent))
    for name in unmet:
        if name not in plan:
            raise ReportError(f"{args.unmet} names {name}, which the plan does not list")
    extra = [name for name in bins if name not in plan and kinds[name] == "covergroup"]
    if extra:
        raise ReportError("covergroup bins missing from the plan: " + ", ".join(sorted(extra)))
    result = run_bins(required, files)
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
