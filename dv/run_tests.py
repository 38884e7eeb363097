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
doc/known_issues.rst. A TOP of the form python:SCRIPT runs SCRIPT (relative
to the repository root) with the seed in LHS_SEED and the plusargs as
arguments. Every seed is one run in its own folder.

A run passes when it exits 0, prints "TEST PASSED" and prints no line that
starts with ERROR or FATAL, or with %Error or %Fatal after an optional time
stamp in brackets.
"""

import argparse
import concurrent.futures
import os
import re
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


def parse_lists(seed_override):
    runs = []
    errors = []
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
            known = words[-1] == "known"
            if known:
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


def execute(run, simulator, out_dir, timeout):
    work = out_dir / run.label
    work.mkdir(parents=True, exist_ok=True)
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
        env = dict(os.environ, SIM_BUILD_DIR=str(out_dir / f"{run.name}.build"))
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=work, env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout)
        log = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        log = (expired.stdout or b"").decode(errors="replace")
        log += f"\nFATAL: no end after {timeout} s\n"
        code = -1
    elapsed = time.monotonic() - start
    (work / "run.log").write_text(log)
    passed, reason = judge(code, log)
    return run, passed, reason, elapsed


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
    args = parser.parse_args()

    runs, errors = parse_lists(args.seed)
    for error in errors:
        print(f"FAIL  {error}")
    pattern = re.compile(args.filter)
    runs = [r for r in runs if pattern.search(r.name)]
    if not runs and not errors:
        print("no test matches")
        print("0 passed, 1 failed")
        return 1

    out_dir = Path(args.out).resolve() / args.sim
    passed = failed = known = 0
    # Each simulator build may use two threads of its own
    workers = max(1, args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(execute, r, args.sim, out_dir, args.timeout) for r in runs]
        for future in concurrent.futures.as_completed(futures):
            run, ok, reason, elapsed = future.result()
            if ok:
                status = "PASS"
                passed += 1
            elif run.known:
                status = "KNOWN"
                known += 1
            else:
                status = "FAIL"
                failed += 1
            detail = f"  ({reason})" if reason else ""
            print(f"{status:5} {run.label:32} {elapsed:6.1f} s{detail}", flush=True)

    failed += len(errors)
    if known:
        print(f"{known} known failures, not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
