#!/usr/bin/env python3
# =============================================================================
# run_tests.py
# Finds, runs and judges every registered test
# =============================================================================
"""Run every test listed in a dv/**/tests.list file.

Each line of a tests.list reads

    NAME  FILELIST  TOP  SEEDS  [PLUSARGS...]  [known]

FILELIST is relative to the repository root, SEEDS is a comma-separated list
and a trailing word "known" marks a test whose failure is listed in
doc/known_issues.rst. A trailing "known:SIMULATOR" (for example
"known:verilator") marks it only in that simulator. A TOP of the form
python:SCRIPT runs SCRIPT (relative to the repository root) with the seed in
LHS_SEED and the plusargs as arguments. Every seed is one run in its own folder.

A run passes when it exits 0, prints "TEST PASSED" and prints no line that
starts with ERROR or FATAL, or with %Error or %Fatal after an optional time
stamp in brackets.

A simulator that builds ahead of the run builds each testbench (FILELIST and
TOP) once, and every run of that testbench uses the build. A testbench that
does not build fails every one of its runs. With --coverage each run writes
its coverage file into its folder, and results.json in the output folder lists
every run with its outcome.
"""

import argparse
import concurrent.futures
import heapq
import itertools
import json
import os
import re
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SIM_SCRIPT = ROOT / "tools" / "sim.sh"
FAIL_LINE = re.compile(r"^(ERROR|FATAL)|^(\[[^\]]*\]\s*)?%(Error|Fatal)")
PASS_LINE = re.compile(r"^TEST PASSED\s*$", re.MULTILINE)


@dataclass
class Run:
    name: str
    filelist: str
    top: str
    seed: int
    plusargs: list = field(default_factory=list)
    known: bool = False
    source: str = ""

    @property
    def label(self):
        return f"{self.name}.s{self.seed}"

    @property
    def bench(self):
        return f"{Path(self.filelist).parent.as_posix().replace('/', '_')}.{self.top}"


def simulator_names():
    result = subprocess.run([str(ROOT / "tools" / "sim.sh"), "--names"],
                            capture_output=True, text=True, check=False)
    names = result.stdout.split()
    if result.returncode != 0 or not names:
        sys.exit("FATAL: tools/sim.sh --names gave no simulator names")
    return set(names)


def parse_lists(seed_override, simulator=None):
    runs = []
    errors = []
    known_words = {"known"} | {f"known:{name}" for name in simulator_names()}
    for path in sorted((ROOT / "dv").rglob("tests.list")):
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            where = f"{path.relative_to(ROOT)}:{number}"
            if len(words) < 4:
                errors.append(f"{where}: expected NAME FILELIST TOP SEEDS")
                continue
            last = words[-1]
            known = last == "known" or (simulator is not None and last == f"known:{simulator}")
            if last.startswith("known"):
                if last not in known_words:
                    errors.append(f"{where}: unknown mark '{last}' "
                                  f"(one of {', '.join(sorted(known_words))})")
                    continue
                words = words[:-1]
            name, filelist, top, seeds = words[:4]
            try:
                seed_list = [int(s) for s in seeds.split(",") if s]
            except ValueError:
                errors.append(f"{where}: bad seed list '{seeds}'")
                continue
            if seed_override is not None:
                seed_list = [seed_override]
            for seed in seed_list:
                runs.append(Run(name, filelist, top, seed, words[4:], known, where))
    return runs, errors


def judge(returncode, log):
    if returncode != 0:
        return False, f"exit code {returncode}"
    for line in log.splitlines():
        if FAIL_LINE.match(line):
            return False, line.strip()[:120]
    if not PASS_LINE.search(log):
        return False, "no TEST PASSED line"
    return True, ""


def run_command(command, cwd, env, timeout):
    """Run a command in its own process group, which a time-out ends whole."""
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, output.decode(errors="replace"), False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return -1, output.decode(errors="replace"), True


def sim_env(out_dir, run, coverage):
    env = dict(os.environ, SIM_BUILD_DIR=str(out_dir / "build" / run.bench))
    if coverage:
        env["SIM_COVERAGE"] = "1"
    return env


def build(bench_runs, simulator, out_dir, timeout, coverage):
    """Build one testbench for all of its runs, or say why it failed."""
    run = bench_runs[0]
    work = out_dir / "build" / f"{run.bench}.log"
    work.mkdir(parents=True, exist_ok=True)
    filelist = ROOT / run.filelist
    if not filelist.is_file():
        return run.bench, False, f"missing file list {run.filelist}", 0.0
    command = [str(SIM_SCRIPT), simulator, str(work), str(filelist), run.top, "1"]
    env = dict(sim_env(out_dir, run, coverage), SIM_BUILD_ONLY="1")
    start = time.monotonic()
    code, log, timed_out = run_command(command, work, env, timeout)
    ok = code == 0
    reason = "" if ok else f"testbench did not build (see {work}/build.log)"
    if timed_out:
        log += f"\nFATAL: build did not end after {timeout} s\n"
        reason = f"testbench build took over {timeout} s"
    (work / "run.log").write_text(log)
    return run.bench, ok, reason, time.monotonic() - start


def execute(run, simulator, out_dir, timeout, coverage):
    work = out_dir / run.label
    work.mkdir(parents=True, exist_ok=True)
    (work / "coverage.dat").unlink(missing_ok=True)
    if run.top.startswith("python:"):
        script = ROOT / run.top.split(":", 1)[1]
        command = [sys.executable, str(script)] + run.plusargs
        env = dict(os.environ, LHS_SEED=str(run.seed))
    else:
        filelist = ROOT / run.filelist
        if not filelist.is_file():
            return run, False, f"missing file list {run.filelist}", 0.0
        command = [str(SIM_SCRIPT), simulator, str(work), str(filelist), run.top,
                   str(run.seed)] + run.plusargs
        env = dict(sim_env(out_dir, run, coverage), SIM_BUILD_DONE="1")
    start = time.monotonic()
    code, log, timed_out = run_command(command, work, env, timeout)
    if timed_out:
        log += f"\nFATAL: no end after {timeout} s\n"
    elapsed = time.monotonic() - start
    (work / "run.log").write_text(log)
    passed, reason = judge(code, log)
    return run, passed, reason, elapsed


def write_results(out_dir, results, errors, kept):
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "results.json").write_text(json.dumps(
        {"runs": kept + results, "list_errors": errors}, indent=1) + "\n")


def report(run, ok, reason, elapsed, counts, results, out_dir):
    if ok:
        status = "PASS"
    elif run.known:
        status = "KNOWN"
    else:
        status = "FAIL"
    counts[status] += 1
    results.append({"name": run.name, "seed": run.seed, "status": status,
                    "reason": reason, "seconds": round(elapsed, 1),
                    "folder": str(out_dir / run.label)})
    detail = f"  ({reason})" if reason else ""
    print(f"{status:5} {run.label:32} {elapsed:6.1f} s{detail}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("filter", nargs="?", default="",
                        help="run only tests whose name matches this regular expression")
    parser.add_argument("--sim", default="default",
                        help="simulator name passed to tools/sim.sh (default: its own choice)")
    parser.add_argument("--seed", type=int, default=None,
                        help="run every test with this seed instead of its list")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                        help="runs in parallel (default: number of processors)")
    parser.add_argument("--out", default=str(ROOT / "build" / "test"),
                        help="folder for the run folders")
    parser.add_argument("--timeout", type=int, default=300,
                        help="seconds before a run counts as failed")
    parser.add_argument("--build-timeout", type=int, default=1800,
                        help="seconds before a testbench build counts as failed")
    parser.add_argument("--coverage", action="store_true",
                        help="collect coverage in every simulator run")
    parser.add_argument("--reuse-builds", action="store_true",
                        help="run on the testbench builds already in the output folder")
    parser.add_argument("--merge", action="store_true",
                        help="keep the results.json entries of runs not run this time")
    args = parser.parse_args()

    runs, errors = parse_lists(args.seed, args.sim)
    for error in errors:
        print(f"FAIL  {error}")
    pattern = re.compile(args.filter)
    runs = [r for r in runs if pattern.search(r.name)]
    if not runs and not errors:
        print("no test matches")
        print("0 passed, 1 failed")
        return 1

    out_dir = Path(args.out).resolve() / args.sim
    counts = {"PASS": 0, "FAIL": 0, "KNOWN": 0}
    results = []
    kept = []
    labels = {r.label for r in runs}
    if args.merge and (out_dir / "results.json").is_file():
        old = json.loads((out_dir / "results.json").read_text())["runs"]
        kept = [r for r in old if f"{r['name']}.s{r['seed']}" not in labels]
    workers = max(1, args.jobs)

    # Each testbench is built once, the one with most runs first. Its runs
    # then wait in one queue with the runs of every other built testbench,
    # ordered by their line in the tests.list, so that the long runs placed
    # at the head of a list start first whichever build ends first. A run is
    # started only when a worker is free. Scripts need no build.
    benches = {}
    for run in runs:
        key = "" if run.top.startswith("python:") else run.bench
        benches.setdefault(key, []).append(run)
    ready = []
    tickets = itertools.count()

    def queue(run):
        line = int(run.source.rsplit(":", 1)[1])
        heapq.heappush(ready, (line, run.seed, next(tickets), run))

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        pending = set()

        def fill():
            while ready and len(pending) < workers:
                run = heapq.heappop(ready)[-1]
                pending.add(pool.submit(execute, run, args.sim, out_dir, args.timeout,
                                        args.coverage))

        for key, bench_runs in sorted(benches.items(), key=lambda kv: -len(kv[1])):
            if key and not args.reuse_builds:
                pending.add(pool.submit(build, bench_runs, args.sim, out_dir,
                                        args.build_timeout, args.coverage))
            else:
                for run in bench_runs:
                    queue(run)
        fill()
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if isinstance(result[0], Run):
                    report(*result, counts, results, out_dir)
                    write_results(out_dir, results, errors, kept)
                    continue
                bench, ok, reason, elapsed = result
                print(f"{'BUILT' if ok else 'NOBLD':5} {bench:32} {elapsed:6.1f} s"
                      f"{'  (' + reason + ')' if reason else ''}", flush=True)
                for run in benches[bench]:
                    if ok:
                        queue(run)
                    else:
                        report(run, False, reason, 0.0, counts, results, out_dir)
            fill()

    failed = counts["FAIL"] + len(errors)
    write_results(out_dir, results, errors, kept)
    if counts["KNOWN"]:
        print(f"{counts['KNOWN']} known failures, not counted")
    print(f"{counts['PASS']} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
