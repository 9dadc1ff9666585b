#!/usr/bin/env python3
"""Runs every testbench of the project in one simulator and summarizes the results."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_LINE = re.compile(r"^\s*RESULT: PASS\b", re.MULTILINE)


def discover(filters, list_name="tests"):
    runs = []
    for flist in sorted(ROOT.glob("dv/**/tb_*.f")):
        top = flist.stem
        tests_file = flist.with_suffix("." + list_name)
        entries = []
        if not tests_file.exists() and list_name != "tests":
            continue
        if tests_file.exists():
            for line in tests_file.read_text().splitlines():
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                words = line.split()
                if len(words) < 2:
                    raise SystemExit(f"{tests_file}: line needs a name and a seed: {line}")
                name, seed, rest = words[0], words[1], words[2:]
                post = [w[len("@post="):] for w in rest if w.startswith("@post=")]
                stream = [w[len("@stream="):] for w in rest if w.startswith("@stream=")]
                unknown = [w for w in rest if w.startswith("@")
                           and not w.startswith(("@post=", "@stream="))]
                if unknown:
                    raise SystemExit(f"{tests_file}: unknown word {unknown[0]}: {line}")
                plusargs = [w for w in rest if not w.startswith("@")]
                entries.append((name, int(seed), plusargs, post[0] if post else None,
                                stream[0] if stream else None))
        else:
            entries.append((top, 1, [], None, None))
        for name, seed, plusargs, post, stream in entries:
            if filters and not any(f in name or f in top for f in filters):
                continue
            runs.append({"flist": flist, "top": top, "name": f"{top}:{name}", "seed": seed,
                         "plusargs": plusargs, "post": post, "stream": stream})
    # The top-level runs are the longest, so they start first and the short
    # unit runs fill the cores at the end. Each list keeps its own order.
    runs.sort(key=lambda run: run["flist"].parent.name != "top")
    return runs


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


def run_cmd(cmd, log, timeout, cwd):
    start = time.time()
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                  timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nRUNNER: wall-clock limit of {timeout} s reached\n")
            code = -1
    return code, time.time() - start


# Instrumented builds: line, branch and user coverage of the design, with the
# testbenches left out by the configuration file. Short split units keep the
# compile of the top-level model parallel. The test programs run from an
# initial block, whose code the model builds with OPT_SLOW, so that level is
# raised too: at -O0 the frame-long top-level runs took about a third longer.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "rtl/lint/coverage.vlt",
                  "--output-split", "4000", "--output-split-cfuncs", "2000",
                  "-MAKEFLAGS", "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1"]


def verilator_build(flist, top, outdir, extra, log, timeout, build_jobs):
    """Compile one testbench once; returns the path of the binary or None."""
    mdir = outdir / "obj" / top
    mdir.mkdir(parents=True, exist_ok=True)
    binary = mdir / "sim"
    stamp = mdir / "built.stamp"
    # Nested file lists make the exact inputs hard to follow, so any newer
    # source in the tree forces a rebuild
    sources = [p for folder in ("rtl", "dv") for p in (ROOT / folder).rglob("*")
               if p.suffix in (".sv", ".svh", ".v", ".f", ".c", ".h", ".vlt")]
    newest = max((p.stat().st_mtime for p in sources), default=0)
    if binary.exists() and stamp.exists() and stamp.stat().st_mtime >= newest:
        return binary
    cmd = (["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
            "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-O1",
            "--build-jobs", str(build_jobs),
            "--top-module", top, "-Mdir", str(mdir), "-o", "sim", "-f", str(flist)]
           + extra)
    code, seconds = run_cmd(cmd, log, timeout, ROOT)
    with open(log, "a") as out:
        out.write(f"RUNNER: build of {top} took {seconds:.0f} s\n")
    if code != 0:
        return None
    stamp.touch()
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
    checker = None
    if run["stream"]:
        checker = start_stream_check(run["stream"], rundir, rundir / f"{args.label}_stream.log")
    code, seconds = run_cmd(cmd, log, args.timeout, ROOT)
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="template", choices=["template", "verilator"])
    parser.add_argument("--sim-cmd", default=os.environ.get("SIM_CMD", ""))
    parser.add_argument("--label", default="sim")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--list", default="tests",
                        help="suffix of the run lists: tests for CI, release before a release")
    parser.add_argument("--verilator-flags", default="")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage and keep one data file "
                             "per passing run")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of one model (default: the cores shared among the "
                             "builds that run at once)")
    parser.add_argument("filters", nargs="*")
    args = parser.parse_args()

    if args.sim == "template" and not args.sim_cmd:
        raise SystemExit("no simulator command given")
    outdir = ROOT / args.out / args.label
    outdir.mkdir(parents=True, exist_ok=True)
    runs = discover(args.filters, args.list)
    if not runs:
        print("no test found")
        return 1
    known = read_known(ROOT / args.known)

    builds = {}
    if args.sim == "verilator":
        tops = sorted({(r["top"], r["flist"]) for r in runs})
        extra = shlex.split(args.verilator_flags)
        build_jobs = args.build_jobs or max(1, (os.cpu_count() or 2) // min(args.jobs, len(tops)))
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {}
            for top, flist in tops:
                blog = outdir / f"build_{top}.log"
                blog.write_text("")
                flags = list(extra)
                if args.coverage:
                    flags += COVERAGE_FLAGS
                futures[pool.submit(verilator_build, flist, top, outdir, flags, blog,
                                    max(args.timeout, 2400), build_jobs)] = top
            for future in concurrent.futures.as_completed(futures):
                builds[futures[future]] = future.result()

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(execute, run, args, outdir, builds) for run in runs]
        for future in concurrent.futures.as_completed(futures):
            name, status, why, seconds = future.result()
            if status == "FAIL" and name in known:
                status = "XFAIL"
                why = f"known issue: {known[name]}"
            elif status == "PASS" and name in known:
                status = "XPASS"
            results.append((name, status, why, seconds))
            print(f"{status:5s} {args.label:9s} {name:40s} {seconds:7.1f} s  {why}", flush=True)

    passed = sum(1 for r in results if r[1] in ("PASS", "XPASS"))
    failed = sum(1 for r in results if r[1] == "FAIL")
    xfail = sum(1 for r in results if r[1] == "XFAIL")
    if xfail:
        print(f"{args.label}: {xfail} known failures, listed in doc/known_issues.rst")
    print(f"{args.label}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
