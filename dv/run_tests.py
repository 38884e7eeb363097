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
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SIM_SCRIPT = ROOT / "tools" / "sim.sh"
FAIL_LINE = re.compile(r"^(ERROR|FATAL)|^(\[[^\]]*\]\s*)?%(Error|Fatal)")
PASS_LINE = re.compile(r"^TEST PASSED\s*$", re.MULTILINE)
BUILD_NICENESS = 5

# Bytes of a run's output kept in its log
LOG_LIMIT = 64 << 20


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


def judge(returncode, first_fail, passed):
    if returncode != 0:
        return False, f"exit code {returncode}"
    if first_fail:
        return False, first_fail.strip()[:120]
    if not passed:
        return False, "no TEST PASSED line"
    return True, ""


def run_command(command, cwd, env, timeout, log_path, timeout_line, niceness=0):
    """Run a command in its own process group, which a time-out ends whole.

    The output goes to log_path as it comes and is judged line by line, so
    that a run that prints without end holds no memory. Past LOG_LIMIT bytes
    the lines are judged but not kept. Returns the exit code (-1 after a
    time-out, which also adds timeout_line to the log), whether it timed out,
    the first line that fails a run and whether a line passes it.
    """
    if niceness:
        command = ["nice", "-n", str(niceness)] + command
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, expire)
    timer.start()
    first_fail, passed, kept, dropped = None, False, 0, 0
    with open(log_path, "w") as log:
        for raw in process.stdout:
            line = raw.decode(errors="replace")
            if first_fail is None and FAIL_LINE.match(line):
                first_fail = line
            passed = passed or bool(PASS_LINE.match(line))
            if kept < LOG_LIMIT:
                log.write(line)
                kept += len(raw)
            else:
                dropped += 1
        process.wait()
        timer.cancel()
        if dropped:
            log.write(f"... {dropped} more lines of output, judged but not kept\n")
        if expired.is_set():
            log.write(f"\n{timeout_line}\n")
    return (-1 if expired.is_set() else process.returncode), expired.is_set(), first_fail, passed


def sim_env(out_dir, run, coverage):
    env = dict(os.environ, SIM_BUILD_DIR=str(out_dir / "build" / run.bench))
    if coverage:
        env["SIM_COVERAGE"] = "1"
    return env


def source_bytes(filelist, seen=None):
    """Bytes of the sources that a file list names, nested lists included."""
    seen = set() if seen is None else seen
    if filelist in seen or not filelist.is_file():
        return 0
    seen.add(filelist)
    total = 0
    words = filelist.read_text().split()
    for index, word in enumerate(words):
        if word in ("-F", "-f") and index + 1 < len(words):
            total += source_bytes((filelist.parent / words[index + 1]).resolve(), seen)
        elif not word.startswith(("-", "+")) and (index == 0 or words[index - 1] not in ("-F", "-f")):
            path = filelist.parent / word
            total += path.stat().st_size if path.is_file() else 0
    return total


def worker_limit(jobs, jobs_from):
    """The number of runs allowed at once, read again at each start."""
    if jobs_from:
        try:
            return max(1, min(jobs, int(Path(jobs_from).read_text().split()[0])))
        except (OSError, ValueError, IndexError):
            pass
    return jobs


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
    # Builds run at a lower priority, because their compilers take more
    # cores than their worker for a while, and runs and proofs beside them
    # have wall-clock limits. A lower one still would hold up the top-level
    # builds, and with them the longest runs.
    start = time.monotonic()
    code, timed_out, _, _ = run_command(command, work, env, timeout, work / "run.log",
                                        f"FATAL: build did not end after {timeout} s",
                                        BUILD_NICENESS)
    ok = code == 0
    reason = "" if ok else f"testbench did not build (see {work}/build.log)"
    if timed_out:
        reason = f"testbench build took over {timeout} s"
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
    code, _, first_fail, passed = run_command(command, work, env, timeout, work / "run.log",
                                              f"FATAL: no end after {timeout} s")
    elapsed = time.monotonic() - start
    passed, reason = judge(code, first_fail, passed)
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
    parser.add_argument("--skip", default="",
                        help="leave out these runs, given as NAME.sSEED separated by spaces")
    parser.add_argument("--only", default="",
                        help="run only these runs, given as NAME.sSEED separated by spaces")
    parser.add_argument("--jobs-from", metavar="FILE",
                        help="read the number of runs in parallel from FILE before each "
                             "start, at most --jobs, so that it can change during the campaign")
    args = parser.parse_args()

    runs, errors = parse_lists(args.seed, args.sim)
    for error in errors:
        print(f"FAIL  {error}")
    # A run named in --skip or --only must be in a list, so that a renamed
    # test is not left out unseen. A seed override makes other runs.
    skip, only = set(args.skip.split()), set(args.only.split())
    if args.seed is None:
        for label in sorted((skip | only) - {r.label for r in runs}):
            errors.append(f"--skip or --only names {label}, which no list holds")
            print(f"FAIL  {errors[-1]}")
    pattern = re.compile(args.filter)
    runs = [r for r in runs if pattern.search(r.name) and r.label not in skip
            and (not only or r.label in only)]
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

    # Each testbench is built once. Testbenches fall into size classes, one
    # for each power of two of their source bytes, and a larger class goes
    # first, its builds ahead of its runs. The runs of a class start in the
    # order of their line in the tests.list, whichever build ends first. So
    # the long runs at the head of the top-level and targets lists start as
    # soon as their builds end, ahead of the builds of the unit testbenches,
    # whose short runs fill the end. A build or run starts only when a worker
    # is free. Scripts need no build and go last.
    benches = {}
    for run in runs:
        key = "" if run.top.startswith("python:") else run.bench
        benches.setdefault(key, []).append(run)
    sizes = {key: source_bytes(ROOT / bench_runs[0].filelist) if key else 0
             for key, bench_runs in benches.items()}
    ready = []
    tickets = itertools.count()

    def queue(run):
        key = "" if run.top.startswith("python:") else run.bench
        line = int(run.source.rsplit(":", 1)[1])
        heapq.heappush(ready, ((-sizes[key].bit_length(), 1, line, run.seed), next(tickets), run))

    for key, bench_runs in benches.items():
        if key and not args.reuse_builds:
            size = sizes[key]
            heapq.heappush(ready, ((-size.bit_length(), 0, -size, -len(bench_runs)),
                                   next(tickets), key))
        else:
            for run in bench_runs:
                queue(run)

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        pending = set()

        def fill():
            while ready and len(pending) < worker_limit(workers, args.jobs_from):
                item = heapq.heappop(ready)[-1]
                if isinstance(item, Run):
                    pending.add(pool.submit(execute, item, args.sim, out_dir, args.timeout,
                                            args.coverage))
                else:
                    pending.add(pool.submit(build, benches[item], args.sim, out_dir,
                                            args.build_timeout, args.coverage))

        fill()
        while pending:
            done, pending = concurrent.futures.wait(
                pending, timeout=5 if args.jobs_from else None,
                return_when=concurrent.futures.FIRST_COMPLETED)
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
