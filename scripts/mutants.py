#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs each against its test."""

import argparse
import csv
import difflib
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import concurrent.futures

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
from runlog import run_logged  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
LEFT = ROOT / "dv" / "mutants" / "left.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "column", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line: a pattern, the
# text it matches and the text that replaces it.
OPERATORS = [
    (r"==", "==", "!="),
    (r"!=", "!=", "=="),
    (r"(?<=[\w)\]]) <= ", " <= ", " < "),
    (r">=", ">=", ">"),
    (r"(?<=[\w)\]]) < (?!=)", " < ", " <= "),
    (r"(?<=[\w)\]]) > (?!=)", " > ", " >= "),
    (r"&&", "&&", "||"),
    (r"\|\|", "||", "&&"),
    (r"(?<=[\w)\]]) \+ ", " + ", " - "),
    (r"(?<=[\w)\]]) - ", " - ", " + "),
    (r"1'b1", "1'b1", "1'b0"),
    (r"1'b0", "1'b0", "1'b1"),
    (r">>>", ">>>", ">>"),
    (r"<<(?!=)", "<<", ">>"),
    (r"(?<=[\w)\]]) & (?!&)", " & ", " | "),
    (r"(?<=[\w)\]]) \| (?!\|)", " | ", " & "),
    (r"!(?!=)", "!", ""),
]

# A non-blocking assignment is no comparison, also behind a one-line if
ASSIGNMENT = re.compile(r"^\s*(?:if\s*\(.*\)\s*)?[A-Za-z_][\w.\[\]:+\-' ]*?\s*<=\s")

CONTROL_UNITS = {"regs", "timer", "dma", "sched", "rx_regs", "rx_timer", "rxdma", "rxsched",
                 "fh_cdc", "fh_sym", "fh_regs"}
CONTROL_WORDS = re.compile(r"valid|ready|state|count|busy|free|start|done|flush|lock|"
                           r"deadline|head|tail|ptr|phase|slot|seq|gate|sof|req|pending")
SKIP = re.compile(r"^\s*(//|assert|a_\w+\s*:|`|import|localparam|parameter|module|input|"
                  r"output|logic|typedef|else \$|\$error|\$fatal|cover)")


def unit_of(path):
    match = re.match(r"tba_(rx_[a-z]+|fh_[a-z]+|[a-z]+)", path.name)
    return match.group(1) if match else None


# Files that hold no unit of their own: packages, tops and the shared core,
# and the RAM, delay, pool and synchronizer wrappers
NOT_UNITS = (None, "pkg", "top", "ram", "delay", "pool", "rx_pkg", "rx_top", "fh_pkg", "fh_top",
             "dl", "sync")


def candidates():
    """Lines of unit RTL that one of the operators can change."""
    lines = []
    for path in sorted((ROOT / "rtl").glob("tba_*.sv")):
        unit = unit_of(path)
        if unit in NOT_UNITS:
            continue
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "ifndef SYNTHESIS" in text:
                in_assert = True
            if in_assert:
                if "endif" in text:
                    in_assert = False
                continue
            if SKIP.match(text) or not text.strip():
                continue
            skip_to = 0
            assignment = ASSIGNMENT.match(text)
            if assignment:
                skip_to = assignment.end()
            for pattern, old, new in OPERATORS:
                match = next((m for m in re.finditer(pattern, text) if m.start() >= skip_to),
                             None)
                if match:
                    kind = "control" if (unit in CONTROL_UNITS or CONTROL_WORDS.search(text)) \
                        else "data"
                    lines.append((str(path.relative_to(ROOT)), number, match.start(), unit,
                                  kind, old, new, text))
                    break
    return lines


def draw(count, seed, tests_by_unit, kind_only=None, unit_only=None, build=ROOT / "build"):
    """Draw with shuf from a fixed random source, half control and half data lines.

    With kind_only every row is drawn from that class of lines, and with
    unit_only from the lines of those units (a comma-separated list).
    """
    units = set(unit_only.split(",")) if unit_only else None
    pool = [c for c in candidates() if not units or c[3] in units]
    source = build / "mutants" / "random_source.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    block = hashlib.sha256(str(seed).encode()).digest()
    with open(source, "wb") as handle:
        for _ in range(4096):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    rows = []
    shares = (("control", count // 2), ("data", count - count // 2))
    if kind_only:
        shares = ((kind_only, count),)
    for kind, want in shares:
        subset = [c for c in pool if c[4] == kind]
        keys = "\n".join(f"{c[0]}:{c[1]}" for c in subset) + "\n"
        out = subprocess.run(["shuf", f"--random-source={source}", "-n", str(want)],
                             input=keys, capture_output=True, text=True, check=True).stdout
        # Rows keep the order shuf gave them, so that a caller who keeps only
        # the first rows of an oversized draw keeps a random subset, not the
        # first files by name
        by_key = {f"{c[0]}:{c[1]}": c for c in subset}
        for key in out.split():
            rows.append(by_key[key])
    table = []
    for index, (path, number, column, unit, kind, old, new, _text) in enumerate(rows, start=1):
        table.append({"id": f"M{index:02d}", "unit": unit, "kind": kind, "file": path,
                      "line": number, "column": column, "old": old, "new": new,
                      "test": tests_by_unit.get(unit, "")})
    return table


def read_table(path=TABLE):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows, path=TABLE):
    """Write rows back with the line endings the file already has."""
    ending = "\r\n" if b"\r\n" in path.read_bytes() else "\n"
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator=ending)
        writer.writeheader()
        writer.writerows(rows)


def text_at(row, lines):
    number = int(row["line"]) - 1
    column = int(row["column"])
    return 0 <= number < len(lines) and \
        lines[number][column:column + len(row["old"])] == row["old"]


def old_file(revision, path):
    proc = subprocess.run(["git", "show", f"{revision}:{path}"], cwd=ROOT,
                          capture_output=True, text=True)
    return proc.stdout.splitlines() if proc.returncode == 0 else None


def follow(row, before, after, window):
    """Where the row's line of an older revision now stands.

    Lines the diff leaves untouched map one to one. A line inside a changed
    block is found again only if exactly one line within the window holds
    the same statement and the fault's text at the same place in it.
    """
    number = int(row["line"]) - 1
    column = int(row["column"])
    statement = before[number]
    matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
    for tag, low_a, high_a, low_b, _high_b in matcher.get_opcodes():
        if tag == "equal" and low_a <= number < high_a:
            return "moved", number - low_a + low_b + 1, column, ""
    indent = len(statement) - len(statement.lstrip())
    offset = column - indent
    start = max(0, number - window)
    hits = []
    for index in range(start, min(len(after), number + window + 1)):
        line = after[index]
        if line.strip() != statement.strip():
            continue
        new_column = len(line) - len(line.lstrip()) + offset
        if line[new_column:new_column + len(row["old"])] == row["old"]:
            hits.append((index + 1, new_column))
    if len(hits) == 1:
        return "found", hits[0][0], hits[0][1], "statement unchanged inside a changed block"
    if hits:
        return "ambiguous", None, None, f"{len(hits)} lines within {window} hold the statement"
    return "gone", None, None, "no line within the window holds the statement"


def check(args):
    """Report rows whose text is not at their place, and follow moved lines."""
    path = ROOT / args.table
    rows = read_table(path)
    problems = 0
    changed = False
    cache = {}
    for row in rows:
        target = ROOT / row["file"]
        if row["file"] not in cache:
            cache[row["file"]] = target.read_text().splitlines() if target.exists() else None
        lines = cache[row["file"]]
        place = f'{row["file"]}:{row["line"]}:{row["column"]}'
        if not args.since:
            if lines is not None and text_at(row, lines):
                print(f'{row["id"]} ok       {place}')
            else:
                problems += 1
                print(f'{row["id"]} MOVED    {place} does not hold {row["old"]!r}')
            continue
        before = old_file(args.since, row["file"])
        if before is None or not text_at(row, before):
            problems += 1
            print(f'{row["id"]} STALE    {place} does not hold {row["old"]!r} at {args.since}')
            continue
        if lines is None:
            problems += 1
            print(f'{row["id"]} GONE     {row["file"]} no longer exists')
            continue
        status, number, column, why = follow(row, before, lines, args.window)
        if status in ("moved", "found"):
            if (str(number), str(column)) == (row["line"], row["column"]):
                print(f'{row["id"]} ok       {place}')
                continue
            new_place = f'{row["file"]}:{number}:{column}'
            print(f'{row["id"]} {status.upper():8s} {place} -> {new_place} {why}'.rstrip())
            if status == "found":
                problems += 1
            if args.write:
                row["line"], row["column"] = str(number), str(column)
                changed = True
        else:
            problems += 1
            print(f'{row["id"]} {status.upper():8s} {place} {why}')
    if changed:
        write_table(rows, path)
        print(f"{path.relative_to(ROOT)} rewritten")
    print(f"rows to review by hand: {problems}")
    return 1 if problems else 0


def apply(row, workdir):
    shutil.copytree(ROOT / "rtl", workdir / "rtl")
    shutil.copytree(ROOT / "dv", workdir / "dv")
    target = workdir / row["file"]
    text = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    column = int(row["column"])
    if number >= len(text) or text[number][column:column + len(row["old"])] != row["old"]:
        return False
    line = text[number]
    text[number] = line[:column] + row["new"] + line[column + len(row["old"]):]
    target.write_text("".join(text))
    return True


def prove_equivalent(row, workdir, test):
    """Equivalence of the module with and without the fault.

    Yosys's equiv passes try first: they match the two netlists by name and
    prove each matched signal with a small SAT problem, in seconds and a few
    hundred MB. What they leave unproven goes to eqy, whose partitions can
    take minutes and GB on a module with a large register file. A proof that
    neither finds, or a tool that stops, fails the row with the tool's exit
    code and the last lines of its log.
    """
    module = test.split(":", 1)[1]
    # The receive block's and the fronthaul ingress's modules come with their
    # own file lists
    listing = ROOT / "rtl" / "tba.f"
    for other in ("tba_rx.f", "tba_fh.f"):
        if f"rtl/{module}.sv" in (ROOT / "rtl" / other).read_text().split():
            listing = ROOT / "rtl" / other
            break
    files = [line.strip() for line in listing.read_text().splitlines() if line.strip()]
    gold = " ".join(str(ROOT / f) for f in files)
    gate = " ".join(str(workdir / f) for f in files)

    def tail(path):
        lines = path.read_text(errors="replace").splitlines()
        return " | ".join(line.strip() for line in lines[-4:])

    script = workdir / "equiv.ys"
    script.write_text(f"""read_slang {gold} --top {module}
prep -top {module}
memory_map
opt_clean
rename {module} gold
design -stash gold
read_slang {gate} --top {module}
prep -top {module}
memory_map
opt_clean
rename {module} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
""")
    log = workdir / "equiv_yosys.log"
    code = run_logged(["yosys", "-q", "-l", str(log.name) + ".full", str(script.name)], log,
                      1800, workdir)
    if code is None:
        return row["id"], "TIMEOUT", "equivalence proof did not finish"
    full = workdir / (log.name + ".full")
    text = full.read_text(errors="replace") if full.exists() else ""
    if code == 0 and "Equivalence successfully proven!" in text:
        return row["id"], "EQUIVALENT", "proved by yosys equiv_simple and equiv_induct"
    yosys_note = f"yosys exit {code}"

    config = workdir / "equiv.eqy"
    config.write_text(f"""[gold]
read_slang {gold} --top {module}
prep -top {module}

[gate]
read_slang {gate} --top {module}
prep -top {module}

[collect *]
group *

[strategy simple]
use sat
depth 5
""")
    log = workdir / "equiv.log"
    code = run_logged(["eqy", "-f", str(config.name)], log, 1800, workdir)
    if code is None:
        return row["id"], "TIMEOUT", "equivalence proof did not finish"
    text = log.read_text(errors="replace")
    if code == 0 and "Successfully proved designs equivalent" in text:
        return row["id"], "EQUIVALENT", f"proved by eqy ({yosys_note}, not proved there)"
    return row["id"], "SURVIVED", (f"equivalence not proved: {yosys_note}; eqy exit "
                                   f"{code}: {tail(log)}")


def find_run(tests_file, run_name):
    """Seed, plusargs, @pre steps, @post checks and any other @ words of a run list line."""
    if not tests_file.exists():
        return ("1", [], [], [], []) if not run_name else None
    for line in tests_file.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        # a line of testbench options names no run
        if words and words[0].startswith("@"):
            continue
        if words and (not run_name or words[0] == run_name):
            plusargs = [w for w in words[2:] if not w.startswith("@")]
            pres = [w[len("@pre="):] for w in words[2:] if w.startswith("@pre=")]
            checks = [w[len("@post="):] for w in words[2:] if w.startswith("@post=")]
            # @in= keeps a line to one simulator in a landing's lists, and a
            # mutant runs in the team's simulator whatever it says
            unknown = [w for w in words[2:] if w.startswith("@")
                       and not w.startswith(("@post=", "@pre=", "@in="))]
            return words[1], plusargs, pres, checks, unknown
    return None


def run_row(row, sim_cmd, outdir, timeout, test=None):
    """Runs one row; a killed or equivalent row keeps only its logs."""
    ident, status, why = run_one(row, sim_cmd, outdir, timeout, test)
    if status in ("KILLED", "EQUIVALENT"):
        for path in (outdir / row["id"]).iterdir():
            if path.is_dir():
                shutil.rmtree(path, ignore_errors=True)
            elif not path.name.endswith((".log", ".log.full")):
                path.unlink()
    return ident, status, why


def run_one(row, sim_cmd, outdir, timeout, test=None):
    workdir = outdir / row["id"]
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)
    if not apply(row, workdir):
        return row["id"], "GONE", "line no longer holds the text"
    test = test or row["test"]
    if test.startswith("equiv:"):
        return prove_equivalent(row, workdir, test)
    flist_name, _, run_name = test.partition(":")
    flist = pathlib.Path(flist_name)
    top = flist.stem
    found = find_run(workdir / flist.with_suffix(".tests"), run_name)
    if found is None:
        return row["id"], "NOTEST", f"run {run_name} is not in the run list"
    seed, plusargs, pres, checks, unknown = found
    if unknown:
        # A check this script cannot start would pass silently, so the row fails
        return row["id"], "CHECKERR", "run-list word not handled here: " + " ".join(unknown)
    capture = workdir / "capture"
    capture.mkdir()
    # Pre-run steps write the run's stimulus, as the test runner starts them
    for script in pres:
        words = [w[1:] for w in plusargs if w.startswith("+") and "=" in w]
        pre_log = workdir / (pathlib.Path(script).stem + "_pre.log")
        code = run_logged([sys.executable, str(workdir / script), str(capture), seed, run_name]
                          + words, pre_log, timeout, workdir)
        if code is None:
            return row["id"], "TIMEOUT", f"{script} hit the wall-clock limit, not a kill"
        if code != 0:
            return row["id"], "CHECKERR", f"pre-run step {script} failed (exit {code})"
    plusargs = plusargs + [f"+capture_dir={capture}"]
    filled = sim_cmd.format(flist=str(flist), top=top, seed=seed, plusargs="{plusargs}")
    cmd = shlex.split(filled)
    index = cmd.index("{plusargs}")
    cmd = cmd[:index] + plusargs + cmd[index + 1:]
    log = workdir / "run.log"
    code = run_logged(cmd, log, timeout, workdir)
    if code is None:
        return row["id"], "TIMEOUT", "wall-clock limit, not a kill"
    text = log.read_text(errors="replace")
    if re.search(r"^\s*RESULT: PASS\b", text, re.MULTILINE) and code == 0:
        # The run passed, so the checks of its run list line decide
        for script in checks:
            check_log = workdir / (pathlib.Path(script).stem + ".log")
            check_code = run_logged([sys.executable, str(workdir / script), str(capture)],
                                    check_log, timeout, workdir)
            if check_code is None:
                return row["id"], "TIMEOUT", f"{script} hit the wall-clock limit, not a kill"
            check_text = check_log.read_text(errors="replace")
            if check_code != 0 and re.search(r"^RESULT: FAIL", check_text, re.MULTILINE):
                return row["id"], "KILLED", f"{script} failed"
            if check_code != 0 or not re.search(r"^RESULT: PASS", check_text, re.MULTILINE):
                # A crash or a missing verdict is no kill
                return row["id"], "CHECKERR", f"{script} gave no verdict (exit {check_code})"
        return row["id"], "SURVIVED", ""
    # A compile error names a source line with a lower-case "error:", while a
    # failing run reports through the testbench or an assertion
    compiled_badly = re.search(r"^\S+:\d+(:\d+)?: error:", text, re.MULTILINE)
    ran = re.search(r"^(ERROR|FATAL|RESULT)|watchdog|Assertion failed|%Error: \S+\.sv:\d+: Assertion",
                    text, re.MULTILINE)
    if compiled_badly and not ran:
        return row["id"], "NOBUILD", "did not build"
    return row["id"], "KILLED", f"exit {code}"


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--build", default="build",
                          help="build folder, which holds the random source under mutants/")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--append", action="store_true",
                          help="add rows to the existing table from a new random source")
    draw_cmd.add_argument("--kind", choices=("control", "data"), default=None,
                          help="draw only this class of lines, as for the replacement of a "
                               "row that left")
    draw_cmd.add_argument("--unit", default=None,
                          help="draw only lines of these units (timer, cpw, rx_timer, ...), "
                               "comma-separated")
    draw_cmd.add_argument("--test", action="append", default=[],
                          help="unit=dv/unit/x/tb_y.f[:run]")
    check_cmd = sub.add_parser("check")
    check_cmd.add_argument("--table", default=str(TABLE.relative_to(ROOT)))
    check_cmd.add_argument("--since", default=None,
                           help="revision at which every row held its text; rows follow "
                                "their lines from there")
    check_cmd.add_argument("--window", type=int, default=40,
                           help="lines either side searched for a statement of a changed block")
    check_cmd.add_argument("--write", action="store_true",
                           help="write the followed places into the table")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--build", default="build",
                         help="build folder, which holds the mutated copies under mutants/")
    run_cmd.add_argument("--sim-cmd", required=True)
    run_cmd.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_cmd.add_argument("--waived", default="dv/mutants/waived.txt")
    run_cmd.add_argument("--table", default=str(TABLE.relative_to(ROOT)),
                         help="mutant table to run, e.g. dv/mutants/test_bugs.tsv")
    run_cmd.add_argument("--test", dest="run_as", default=None,
                         help="run every row against this test (FLIST:RUN) instead of its own")
    run_cmd.add_argument("--timeout", type=int, default=900,
                         help="wall-clock limit of one simulation or check, in seconds")
    run_cmd.add_argument("ids", nargs="*")
    args = parser.parse_args()

    if args.command == "check":
        return check(args)

    if args.command == "draw":
        tests = dict(t.split("=", 1) for t in args.test)
        if not args.append:
            if TABLE.exists():
                raise SystemExit("the table exists; later draws only add rows (--append)")
            table = draw(args.count, 7411, tests, build=ROOT / args.build)
            TABLE.parent.mkdir(parents=True, exist_ok=True)
            with open(TABLE, "w", newline="") as handle:
                writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
                writer.writeheader()
                writer.writerows(table)
            print(f"{len(table)} mutants drawn into {TABLE.relative_to(ROOT)}")
            return 0
        existing = read_table()
        # Rows that left the table keep their ids and lines out of later draws
        gone = read_table(LEFT) if LEFT.exists() else []
        taken = {(r["file"], r["line"]) for r in existing + gone}
        last = max(int(r["id"][1:]) for r in existing + gone)
        seed = 7411 + last
        drawn = [r for r in draw(args.count * 4, seed, tests, args.kind, args.unit,
                                 ROOT / args.build)
                 if (r["file"], str(r["line"])) not in taken]
        if args.kind:
            fresh = drawn[:args.count]
        else:
            # The oversized draw holds its control rows first, so each class
            # is cut to its own share
            fresh = ([r for r in drawn if r["kind"] == "control"][:args.count // 2]
                     + [r for r in drawn if r["kind"] == "data"][:args.count - args.count // 2])
        for offset, row in enumerate(fresh, start=1):
            row["id"] = f"M{last + offset:02d}"
        ending = "\r\n" if b"\r\n" in TABLE.read_bytes() else "\n"
        with open(TABLE, "a", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator=ending)
            writer.writerows(fresh)
        print(f"{len(fresh)} mutants added to {TABLE.relative_to(ROOT)}")
        return 0

    rows = [r for r in read_table(ROOT / args.table) if not args.ids or r["id"] in args.ids]
    waived = {}
    waived_path = ROOT / args.waived
    if waived_path.exists():
        for line in waived_path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                waived[key] = reason
    outdir = ROOT / args.build / "mutants"
    if args.run_as:
        outdir = outdir / re.sub(r"\W+", "_", args.run_as)
    outdir.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, args.sim_cmd, outdir, args.timeout, args.run_as)
                   for row in rows if row["test"]]
        for future in concurrent.futures.as_completed(futures):
            ident, status, why = future.result()
            if status == "SURVIVED" and ident in waived:
                status = "WAIVED"
                why = waived[ident]
            results.append((ident, status, why))
            print(f"{ident} {status:8s} {why}", flush=True)
    untested = [r["id"] for r in rows if not r["test"]]
    for ident in untested:
        print(f"{ident} NOTEST   no test named yet")
    killed = sum(1 for r in results if r[1] in ("KILLED", "WAIVED", "EQUIVALENT"))
    failed = sum(1 for r in results
                 if r[1] in ("SURVIVED", "TIMEOUT", "NOBUILD", "GONE", "NOTEST", "CHECKERR"))
    failed += len(untested)
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
