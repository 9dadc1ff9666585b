#!/usr/bin/env python3
"""Runs every testbench of the project in one simulator and summarizes the results."""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
from runlog import run_logged  # noqa: E402

PASS_LINE = re.compile(r"^\s*RESULT: PASS\b", re.MULTILINE)
TOP_FOLDERS = ("top", "fhtop", "rxtop")


# Words of a run list line: @post=, @stream= and @pre= name a check, a
# streaming check and a pre-run step, and @in= keeps the line to one simulator
# ("verilator" or "sim", the team's simulator) in the lists of a landing. A line
# that is the single word @quick-build builds the testbench's Verilator model
# without C++ optimization, for testbenches whose runs are short.
RUN_WORDS = ("@post=", "@stream=", "@pre=", "@in=")
SIMULATORS = ("verilator", "sim")


def read_list(tests_file):
    """Entries and options of one run list."""
    entries = []
    quick = False
    for line in tests_file.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words == ["@quick-build"]:
            quick = True
            continue
        if len(words) < 2:
            raise SystemExit(f"{tests_file}: line needs a name and a seed: {line}")
        name, seed, rest = words[0], words[1], words[2:]
        unknown = [w for w in rest if w.startswith("@") and not w.startswith(RUN_WORDS)]
        if unknown:
            raise SystemExit(f"{tests_file}: unknown word {unknown[0]}: {line}")
        found = {key: [w[len(key):] for w in rest if w.startswith(key)] for key in RUN_WORDS}
        only = found["@in="][0] if found["@in="] else None
        if only is not None and only not in SIMULATORS:
            raise SystemExit(f"{tests_file}: @in= takes {' or '.join(SIMULATORS)}: {line}")
        plusargs = [w for w in rest if not w.startswith("@")]
        entries.append({"name": name, "seed": int(seed), "plusargs": plusargs,
                        "post": found["@post="][0] if found["@post="] else None,
                        "stream": found["@stream="][0] if found["@stream="] else None,
                        "pre": found["@pre="][0] if found["@pre="] else None,
                        "only": only})
    return entries, quick


def discover(filters, list_names=("tests",), simulator=None):
    """Runs of the named lists for one simulator (None: every line), the
    testbenches to build without optimization, and the lines that the lists
    keep to the other simulator."""
    runs = []
    quick_tops = set()
    elsewhere = []
    for flist in sorted(ROOT.glob("dv/**/tb_*.f")):
        top = flist.stem
        entries = []
        for list_name in list_names:
            tests_file = flist.with_suffix("." + list_name)
            if tests_file.exists():
                found, quick = read_list(tests_file)
                entries += found
                if quick:
                    quick_tops.add(top)
            elif list_name == "tests":
                entries.append({"name": top, "seed": 1, "plusargs": [], "post": None,
                                "stream": None, "pre": None, "only": None})
        names = [entry["name"] for entry in entries]
        twice = {name for name in names if names.count(name) > 1}
        if twice:
            raise SystemExit(f"{top}: run named twice in the lists: {sorted(twice)[0]}")
        for entry in entries:
            if filters and not any(f in entry["name"] or f in top or f == f"{top}:{entry['name']}"
                                   for f in filters):
                continue
            run = dict(entry, flist=flist, top=top, name=f"{top}:{entry['name']}")
            if simulator is not None and entry["only"] not in (None, simulator):
                elsewhere.append(run["name"])
                continue
            runs.append(run)
    # The top-level runs are the longest, so they start first and the short
    # unit runs fill the cores at the end. Each list keeps its own order.
    runs.sort(key=lambda run: run["flist"].parent.name not in TOP_FOLDERS)
    return runs, quick_tops, elsewhere


def read_known(path):
    known = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_cmd(cmd, log, timeout, cwd, env=None):
    start = time.time()
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
    code = run_logged(cmd, log, timeout, cwd, env)
    if code is None:
        with open(log, "a") as out:
            out.write(f"\nRUNNER: wall-clock limit of {timeout} s reached\n")
        code = -1
    return code, time.time() - start


# A lean run keeps what a report or a later step reads: the logs, each passing
# run's coverage data and small result files, and the model binaries. The
# stimulus and capture files of a passing run and the build's objects and
# precompiled headers go, so the whole landing list fits in a few hundred MB.
# A failing run keeps every file.
LEAN_KEEP_BYTES = 256 << 10


def prune_run(rundir):
    for path in sorted(rundir.iterdir()):
        if path.is_dir():
            shutil.rmtree(path, ignore_errors=True)
        elif (path.suffix != ".log" and path.name != "coverage.dat"
              and path.stat().st_size >= LEAN_KEEP_BYTES):
            path.unlink()


def prune_build(mdir):
    for path in mdir.iterdir():
        if path.name in ("sim", "built.stamp"):
            continue
        if path.is_dir():
            shutil.rmtree(path, ignore_errors=True)
        else:
            path.unlink()


# Instrumented builds: line, branch and user coverage of the design, with the
# testbenches left out by the configuration file. Short split units keep the
# compile of the top-level model parallel. The test programs run from an
# initial block, whose code the model builds with OPT_SLOW, so that level is
# raised too: at -O0 the frame-long top-level runs took about a third longer.
# The runtime library checks assertion controls and wakes the testbench
# processes in every cycle, so it is built at -O2, which took 2 to 6 % off
# paired top-level runs. It is compiled once for all the builds.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "rtl/lint/coverage.vlt",
                  "--output-split", "4000", "--output-split-cfuncs", "2000"]
OPT_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"]

# Unit testbenches whose runs take seconds spend nearly all their time in the
# C++ compile, which drops from minutes to seconds without optimization.
QUICK_OPT_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]


# Every model links the simulator's runtime library, compiled with the same
# flags each time, so its objects are compiled once and copied into the other
# builds. The build's OBJCACHE hook calls this script back for every compile,
# with RUNTIME_CACHE naming the folder of the kept objects. An object is kept
# under its compile command and the dates of its source and compiler.
RUNTIME_CACHE = "TBA_RUNTIME_CACHE"


def compile_cached(cmd):
    """Compile one object, from the cache if it is a runtime library object."""
    cache = pathlib.Path(os.environ[RUNTIME_CACHE])
    source = cmd[-1]
    if "-o" not in cmd or "-c" not in cmd or not os.path.isabs(source) or not source.endswith(".cpp"):
        return subprocess.run(cmd, check=False).returncode
    target = pathlib.Path(cmd[cmd.index("-o") + 1])
    compiler = shutil.which(cmd[0]) or cmd[0]
    words = [w if w != str(target) else target.name for w in cmd]
    for path in (source, os.path.realpath(compiler)):
        info = os.stat(path)
        words += [path, str(info.st_mtime_ns), str(info.st_size)]
    key = hashlib.sha256("\0".join(words).encode()).hexdigest()[:24]
    kept = cache / f"{target.stem}_{key}.o"
    if kept.exists():
        shutil.copyfile(kept, target)
        return 0
    code = subprocess.run(cmd, check=False).returncode
    if code == 0:
        cache.mkdir(parents=True, exist_ok=True)
        partial = kept.with_suffix(f".{os.getpid()}.tmp")
        shutil.copyfile(target, partial)
        os.replace(partial, kept)
    return code


def verilator_build(flist, top, outdir, extra, log, timeout, build_jobs, lean=False):
    """Compile one testbench once; returns the path of the binary or None."""
    mdir = outdir / "obj" / top
    mdir.mkdir(parents=True, exist_ok=True)
    binary = mdir / "sim"
    stamp = mdir / "built.stamp"
    cmd = (["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
            "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-O1",
            "--build-jobs", str(build_jobs),
            "--top-module", top, "-Mdir", str(mdir), "-o", "sim", "-f", str(flist)]
           + extra + ["-MAKEFLAGS", f"OBJCACHE={pathlib.Path(__file__).resolve()}"])
    # Nested file lists make the exact inputs hard to follow, so any newer
    # source in the tree forces a rebuild, and so do other build options
    sources = [p for folder in ("rtl", "dv") for p in (ROOT / folder).rglob("*")
               if p.suffix in (".sv", ".svh", ".v", ".f", ".c", ".h", ".vlt")]
    newest = max((p.stat().st_mtime for p in sources), default=0)
    at = cmd.index("--build-jobs")
    options = " ".join(cmd[:at] + cmd[at + 2:])
    if (binary.exists() and stamp.exists() and stamp.stat().st_mtime >= newest
            and stamp.read_text() == options):
        return binary
    stamp.unlink(missing_ok=True)
    env = dict(os.environ, **{RUNTIME_CACHE: str(outdir / "obj" / "runtime")})
    code, seconds = run_cmd(cmd, log, timeout, ROOT, env)
    with open(log, "a") as out:
        out.write(f"RUNNER: build of {top} took {seconds:.0f} s\n")
    if code != 0:
        return None
    stamp.write_text(options)
    if lean:
        prune_build(mdir)
    return binary


def start_stream_check(script, rundir, log):
    """Start the checker of a run's capture pieces before the simulation."""
    stream = rundir / "stream"
    shutil.rmtree(stream, ignore_errors=True)
    stream.mkdir(parents=True)
    out = open(log, "w")
    cmd = [sys.executable, str(ROOT / script), str(rundir)]
    out.write("$ " + " ".join(cmd) + "\n")
    out.flush()
    proc = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT, cwd=ROOT)
    return proc, out, log


def finish_stream_check(checker, rundir, code, timeout):
    """Tell the checker that the simulation is over and wait for its verdict."""
    proc, out, log = checker
    (rundir / "stream" / "simulation_exit").write_text(f"{code}\n")
    start = time.time()
    try:
        rc = proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        proc.kill()
        proc.wait()
        out.write(f"\nRUNNER: wall-clock limit of {timeout} s reached after the simulation\n")
        rc = -1
    out.close()
    text = log.read_text(errors="replace")
    return rc == 0 and bool(PASS_LINE.search(text)), time.time() - start


def pre_command(run, rundir):
    """Command of a run's pre-run step: the run folder, the seed, the test's
    name and the run's +key=value plusargs as key=value words."""
    words = [w[1:] for w in run["plusargs"] if w.startswith("+") and "=" in w]
    return ([sys.executable, str(ROOT / run["pre"]), str(rundir), str(run["seed"]),
             run["name"].split(":", 1)[1]] + words)


def execute(run, args, outdir, builds):
    name = run["name"]
    rundir = outdir / run["top"] / name.split(":", 1)[1]
    rundir.mkdir(parents=True, exist_ok=True)
    log = rundir / f"{args.label}.log"
    log.write_text("")
    plusargs = list(run["plusargs"]) + [f"+capture_dir={rundir}"]
    coverage = rundir / "coverage.dat"
    coverage.unlink(missing_ok=True)
    status, why, seconds = execute_checked(run, args, rundir, log, plusargs, builds, coverage)
    # only a passing run counts towards coverage
    if status != "PASS":
        coverage.unlink(missing_ok=True)
    elif args.lean:
        prune_run(rundir)
    return name, status, why, seconds


def execute_checked(run, args, rundir, log, plusargs, builds, coverage):
    if args.sim == "verilator":
        binary = builds.get(run["top"])
        if binary is None or not binary.exists():
            return "FAIL", "build failed", 0.0
        cmd = [str(binary), f"+verilator+seed+{run['seed']}", "+verilator+rand+reset+2"] + plusargs
        if args.coverage:
            cmd.append(f"+verilator+coverage+file+{coverage}")
    else:
        template = args.sim_cmd
        filled = template.format(flist=str(run["flist"].relative_to(ROOT)), top=run["top"],
                                 seed=run["seed"], plusargs="{plusargs}")
        cmd = shlex.split(filled)
        index = cmd.index("{plusargs}")
        cmd = cmd[:index] + plusargs + cmd[index + 1:]
    pre_seconds = 0.0
    if run["pre"]:
        pre_log = rundir / f"{args.label}_pre.log"
        pre_log.write_text("")
        code, pre_seconds = run_cmd(pre_command(run, rundir), pre_log, args.timeout, ROOT)
        if code != 0:
            return "FAIL", f"pre-run step {run['pre']} failed", pre_seconds
    checker = None
    if run["stream"]:
        checker = start_stream_check(run["stream"], rundir, rundir / f"{args.label}_stream.log")
    code, seconds = run_cmd(cmd, log, args.timeout, ROOT)
    seconds += pre_seconds
    stream_ok = True
    if checker is not None:
        stream_ok, waited = finish_stream_check(checker, rundir, code, args.timeout)
        seconds += waited
    text = log.read_text(errors="replace")
    if code != 0:
        return "FAIL", f"exit {code}", seconds
    if not stream_ok:
        return "FAIL", f"stream check {run['stream']} failed", seconds
    if not PASS_LINE.search(text):
        return "FAIL", "no RESULT: PASS line", seconds
    if run["post"]:
        post_log = rundir / f"{args.label}_post.log"
        post_log.write_text("")
        pcode, pseconds = run_cmd([sys.executable, str(ROOT / run["post"]), str(rundir)],
                                  post_log, args.timeout, ROOT)
        seconds += pseconds
        ptext = post_log.read_text(errors="replace")
        if pcode != 0 or not PASS_LINE.search(ptext):
            return "FAIL", f"check {run['post']} failed", seconds
    return "PASS", "", seconds


class Slots:
    """Runs tasks on a fixed number of job slots, the next one always taken
    from the front of a list kept in priority order. A task may hold several
    slots, and one that needs more than are free waits at the front, so a wide
    build is never overtaken by the narrow tasks behind it."""

    def __init__(self, slots):
        self.slots = slots
        self.free = slots
        self.queue = []
        self.running = 0
        self.errors = []
        self.cond = threading.Condition()

    def add(self, key, width, work):
        with self.cond:
            self.queue.append((key, min(width, self.slots), work))
            self.queue.sort(key=lambda task: task[0])
            self.cond.notify_all()

    def _task(self, width, work):
        try:
            work()
        except BaseException as error:  # reported once every task has ended
            with self.cond:
                self.errors.append(error)
        finally:
            with self.cond:
                self.free += width
                self.running -= 1
                self.cond.notify_all()

    def wait(self):
        with self.cond:
            while self.queue or self.running:
                while self.queue and self.queue[0][1] <= self.free:
                    _, width, work = self.queue.pop(0)
                    self.free -= width
                    self.running += 1
                    threading.Thread(target=self._task, args=(width, work), daemon=True).start()
                self.cond.wait()
        if self.errors:
            raise self.errors[0]


def run_verilator(runs, quick_tops, args, outdir, record):
    """Builds each testbench and starts its runs as soon as its own build is done.

    The top-level testbenches are built first, because their runs are the
    longest and cannot start before them. Their runs then go first, in the
    order of their run lists, and the unit testbenches, each built on one
    slot, fill the slots that remain. Every top's runs keep the order of their
    list."""
    extra = shlex.split(args.verilator_flags)
    if args.coverage:
        extra += COVERAGE_FLAGS
    tops = {}
    for run in runs:
        tops.setdefault(run["top"], {"flist": run["flist"], "runs": []})["runs"].append(run)
    order = sorted(tops, key=lambda top: (tops[top]["flist"].parent.name not in TOP_FOLDERS, top))
    slots = Slots(args.jobs)

    def run_one(run, builds):
        try:
            record(*execute(run, args, outdir, builds))
        except Exception as error:
            record(run["name"], "FAIL", f"runner error: {error}", 0.0)

    def build(top, build_jobs, position):
        blog = outdir / f"build_{top}.log"
        blog.write_text("")
        try:
            flags = extra + (QUICK_OPT_FLAGS if top in quick_tops else OPT_FLAGS)
            binary = verilator_build(tops[top]["flist"], top, outdir, flags, blog,
                                     max(args.timeout, 2400), build_jobs, args.lean)
        except Exception as error:
            with open(blog, "a") as out:
                out.write(f"RUNNER: build of {top} stopped: {error}\n")
            binary = None
        builds = {top: binary}
        level = tops[top]["flist"].parent.name in TOP_FOLDERS
        for index, run in enumerate(tops[top]["runs"]):
            slots.add((1 if level else 3, position, index), 1,
                      lambda run=run: run_one(run, builds))

    # The top-level testbenches share the slots for their builds, so both
    # start their runs early, and each unit testbench builds on one slot.
    levels = [top for top in order if tops[top]["flist"].parent.name in TOP_FOLDERS]
    level_jobs = args.build_jobs or max(1, args.jobs // max(1, len(levels)))
    for position, top in enumerate(order):
        if top in levels:
            slots.add((0, position, 0), level_jobs,
                      lambda top=top, position=position: build(top, level_jobs, position))
        else:
            slots.add((2, position, 0), 1,
                      lambda top=top, position=position: build(top, args.build_jobs or 1, position))
    slots.wait()


def main():
    if os.environ.get(RUNTIME_CACHE) and len(sys.argv) > 1 and not sys.argv[1].startswith("-"):
        return compile_cached(sys.argv[1:])
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="template", choices=["template", "verilator"])
    parser.add_argument("--sim-cmd", default=os.environ.get("SIM_CMD", ""))
    parser.add_argument("--label", default="sim")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--list", default="tests",
                        help="suffixes of the run lists, comma-separated: tests for a landing, "
                             "tests,release for a release")
    parser.add_argument("--every-sim", action="store_true",
                        help="run the lines that the lists keep to one simulator in this one too")
    parser.add_argument("--verilator-flags", default="")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage and keep one data file "
                             "per passing run")
    parser.add_argument("--lean", action="store_true",
                        help="delete the bulky files of passing runs and the objects of each "
                             "build, keeping logs, coverage data and binaries")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of one model (default: the jobs shared among the top-level "
                             "testbenches, and one for each unit testbench)")
    parser.add_argument("filters", nargs="*")
    args = parser.parse_args()

    if args.sim == "template" and not args.sim_cmd:
        raise SystemExit("no simulator command given")
    outdir = ROOT / args.out / args.label
    outdir.mkdir(parents=True, exist_ok=True)
    simulator = None if args.every_sim else ("verilator" if args.sim == "verilator" else "sim")
    runs, quick_tops, elsewhere = discover(args.filters, args.list.split(","), simulator)
    if not runs:
        print("no test found")
        return 1
    if elsewhere:
        print(f"{args.label}: {len(elsewhere)} runs of these lists are kept to the other "
              f"simulator: {' '.join(elsewhere)}", flush=True)
    known = read_known(ROOT / args.known)

    results = []
    lock = threading.Lock()

    def record(name, status, why, seconds):
        with lock:
            record_locked(name, status, why, seconds)

    def record_locked(name, status, why, seconds):
        if status == "FAIL" and name in known:
            status = "XFAIL"
            why = f"known issue: {known[name]}"
        elif status == "PASS" and name in known:
            status = "XPASS"
        results.append((name, status, why, seconds))
        print(f"{status:5s} {args.label:9s} {name:40s} {seconds:7.1f} s  {why}", flush=True)

    if args.sim == "verilator":
        run_verilator(runs, quick_tops, args, outdir, record)
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(execute, run, args, outdir, {}) for run in runs]
            for future in concurrent.futures.as_completed(futures):
                record(*future.result())

    # a run that left no result is a failure, never a silent skip
    done = {r[0] for r in results}
    for run in runs:
        if run["name"] not in done:
            record(run["name"], "FAIL", "no result from the runner", 0.0)

    passed = sum(1 for r in results if r[1] in ("PASS", "XPASS"))
    failed = sum(1 for r in results if r[1] == "FAIL")
    xfail = sum(1 for r in results if r[1] == "XFAIL")
    if xfail:
        print(f"{args.label}: {xfail} known failures, listed in doc/known_issues.rst")
    print(f"{args.label}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
