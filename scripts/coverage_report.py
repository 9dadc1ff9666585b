#!/usr/bin/env python3
"""Merges Verilator coverage data of all runs and checks line and branch coverage of the RTL."""

import argparse
import pathlib
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def parse_point(text):
    fields = {}
    for part in text.split("\x01")[1:]:
        key, _, value = part.partition("\x02")
        fields[key] = value
    return fields


def read_exclusions(path):
    exclusions = {}
    if not path.exists():
        return exclusions
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        location, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"exclusion without a reason: {raw}")
        file_name, _, number = location.rpartition(":")
        exclusions[(file_name, int(number))] = reason.strip()
    return exclusions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder searched for coverage.dat files")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--detail", default="", help="write uncovered points here")
    parser.add_argument("--cover-logs", default="",
                        help="folder of passing runs' logs holding COVER lines")
    parser.add_argument("--cover-plan", default="dv/cover_points.txt")
    parser.add_argument("--cover-unmet", default="dv/cover_unmet.txt",
                        help="bins of the plan known not to be reached, with reasons")
    args = parser.parse_args()

    files = sorted(pathlib.Path(args.data).rglob("coverage.dat"))
    if not files:
        print(f"no coverage data under {args.data}")
        return 1

    counts = defaultdict(int)
    user = defaultdict(int)
    for data in files:
        for raw in data.read_text(errors="replace").splitlines():
            match = POINT.match(raw)
            if not match:
                continue
            fields = parse_point(match.group(1))
            count = int(match.group(2))
            kind = fields.get("t", "")
            source = fields.get("f", "")
            if kind == "user" or fields.get("page", "").startswith("v_user"):
                user[(fields.get("page", ""), fields.get("o", ""))] += count
                continue
            if not source.startswith("rtl/") or source.startswith("rtl/models/"):
                continue
            key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
            counts[key] += count

    exclusions = read_exclusions(pathlib.Path(args.exclusions))
    used_exclusions = set()
    totals = defaultdict(lambda: [0, 0])
    per_file = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    missed = []
    for (source, line, column, kind, comment), count in sorted(counts.items()):
        if kind not in ("line", "branch"):
            continue
        if (source, line) in exclusions:
            used_exclusions.add((source, line))
            continue
        totals[kind][1] += 1
        per_file[source][kind][1] += 1
        if count > 0:
            totals[kind][0] += 1
            per_file[source][kind][0] += 1
        else:
            missed.append(f"{source}:{line} {kind} {comment}")

    print(f"coverage data files: {len(files)}")
    print(f"{'file':40s} {'lines':>14s} {'branches':>14s}")
    for source in sorted(per_file):
        cells = []
        for kind in ("line", "branch"):
            hit, total = per_file[source][kind]
            cells.append(f"{hit}/{total}" if total else "-")
        print(f"{source:40s} {cells[0]:>14s} {cells[1]:>14s}")
    result = 0
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        if total == 0:
            print(f"no {kind} points found")
            result = 1
            continue
        percent = 100.0 * hit / total
        verdict = "met" if percent >= args.target else "missed"
        print(f"{kind} coverage: {hit}/{total} = {percent:.1f} % ({verdict}, target {args.target} %)")
        if percent < args.target:
            result = 1
    stale = set(exclusions) - used_exclusions
    for source, line in sorted(stale):
        print(f"exclusion matches no point: {source}:{line}")
    print(f"exclusions applied: {len(used_exclusions)}")
    if user:
        hit = sum(1 for value in user.values() if value > 0)
        print(f"cover points: {hit}/{len(user)} hit")
        for (page, comment), value in sorted(user.items()):
            if value == 0:
                print(f"cover point not hit: {page} {comment}")
    if args.detail:
        pathlib.Path(args.detail).write_text("\n".join(missed) + "\n")
    if args.cover_logs:
        result |= check_cover_points(args)
    return result


def check_cover_points(args):
    """Bins of the test plan hit by passing runs, from their COVER lines."""
    plan_path = pathlib.Path(args.cover_plan)
    if not plan_path.exists():
        print(f"no cover plan at {plan_path}")
        return 1
    plan = []
    for raw in plan_path.read_text().splitlines():
        line = raw.split("#", 1)[0].split()
        if line:
            plan.append((line[0], line[1] if len(line) > 1 else ""))
    unmet = {}
    unmet_path = pathlib.Path(args.cover_unmet)
    if unmet_path.exists():
        for raw in unmet_path.read_text().splitlines():
            if raw.strip() and not raw.startswith("#"):
                point, bin_name, reason = (raw.split(None, 2) + ["", ""])[:3]
                if not reason:
                    raise SystemExit(f"unmet cover bin without a reason: {raw}")
                unmet[(point, bin_name)] = reason
    hit = set()
    runs = 0
    by_run = {}
    for log in sorted(pathlib.Path(args.cover_logs).rglob("*.log")):
        by_run.setdefault(log.parent, []).append(log.read_text(errors="replace"))
    for texts in by_run.values():
        # a run counts only if its simulation and its check both passed
        if not all(re.search(r"^\s*RESULT: PASS", t, re.MULTILINE) for t in texts):
            continue
        runs += 1
        for text in texts:
            for match in re.finditer(r"^COVER (\S+) (\S+)", text, re.MULTILINE):
                hit.add((match.group(1), match.group(2)))
    missing = [b for b in plan if b not in hit]
    listed = [b for b in missing if b in unmet]
    open_bins = [b for b in missing if b not in unmet]
    print(f"cover points: {len(plan) - len(missing)}/{len(plan)} bins hit in {runs} passing runs")
    for point, bin_name in listed:
        print(f"cover bin not hit, listed: {point} {bin_name} ({unmet[(point, bin_name)]})")
    for point, bin_name in open_bins:
        print(f"cover bin not hit: {point} {bin_name}")
    for point, bin_name in unmet:
        if (point, bin_name) in hit:
            print(f"cover bin listed as unmet is now hit: {point} {bin_name}")
    return 1 if open_bins else 0


if __name__ == "__main__":
    sys.exit(main())
