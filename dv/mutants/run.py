#!/usr/bin/env python3
# =============================================================================
# run.py
# Applies each mutant to a copy and runs its test
# =============================================================================
"""Run the rows of dv/mutants/mutants.csv, each on its own copy of the sources.

Every test and seed of the selected rows first runs on the sources as they
are. A row whose test fails there is NOT RUN, because its test cannot tell
the mutant from the product.

Outcomes: KILLED (the test failed), SURVIVED (it passed), NO BUILD, TIME-OUT,
LINE GONE and NOT RUN. The last line reads "N passed, N failed", where passed
counts killed mutants and failed counts survivors, time-outs and rows that
did not run. Rows that do not build or whose line is gone are listed apart.
"""

import argparse
import concurrent.futures
import csv
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.csv"
COPIED = ["rtl", "dv", "tools"]

COMPILE_ERROR = re.compile(r"^\S+:\d+:(\d+:)? (error|fatal error):", re.MULTILINE)
TIME_OUT = re.compile(r"^FATAL: no end after \d+ s", re.MULTILINE)
FIRST_ERROR = re.compile(r"^(?:ERROR|FATAL):?\s*(?:\S+:\d+:\s*)?(.*)$", re.MULTILINE)
PASS_ROW = re.compile(r"^PASS\s+(\S+)", re.MULTILINE)
# A test listed as a known failure reports KNOWN where it fails, and the
# baseline has shown that it passes on the product
FAIL_ROW = re.compile(r"^(?:FAIL|KNOWN)\s+(\S+)\s.*?(?:\((.*)\))?$", re.MULTILINE)


def read_table(path):
    with open(path) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines))


def prepare(row, folder):
    """Copy the sources into folder and apply the row. Returns an error or ''."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(ROOT / name, folder / name, symlinks=True)

    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "line gone"
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    target.write_text("".join(lines))
    return ""


def read_dispositions(path):
    """Survivors that are proved equivalent or waived, by id."""
    if not path.exists():
        return {}
    lines = [l for l in path.read_text().splitlines() if l and not l.startswith("#")]
    table = {r["id"]: r for r in csv.DictReader(lines)}
    waived = [i for i, r in table.items() if r["disposition"] == "waived"]
    if len(waived) > 2:
        raise SystemExit(f"more than two waived mutants: {' '.join(waived)}")
    return table


def run_one(row, out_dir, timeout):
    folder = out_dir / row["id"]
    start = time.monotonic()
    problem = prepare(row, folder)
    if problem:
        return row, "LINE GONE", problem, 0.0

    command = [sys.executable, str(folder / "dv" / "run_tests.py"), "-j", "1",
               "--seed", row["seed"], "--timeout", str(timeout),
               "--out", str(folder / "out"), f"^{re.escape(row['test'])}$"]
    result = subprocess.run(command, cwd=folder, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT)
    summary = result.stdout.decode(errors="replace")
    (folder / "summary.log").write_text(summary)
    elapsed = time.monotonic() - start

    # The run's own log, not the build log that sits beside it
    logs = [l for l in (folder / "out").rglob("run.log")
            if l.parent.name == f"{row['test']}.s{row['seed']}"]
    log = logs[0].read_text(errors="replace") if logs else ""
    if PASS_ROW.search(summary):
        return row, "SURVIVED", "", elapsed
    if TIME_OUT.search(log):
        return row, "TIME-OUT", f"no end after {timeout} s", elapsed
    # A build ahead of the run leaves its compile errors in the build log
    every_log = log + "".join(l.read_text(errors="replace")
                              for l in (folder / "out").rglob("run.log") if l not in logs)
    error = COMPILE_ERROR.search(every_log)
    if error:
        first = every_log[error.start():].splitlines()[0]
        return row, "NO BUILD", first[:120], elapsed
    failed = FAIL_ROW.search(summary)
    if failed:
        first = FIRST_ERROR.search(log)
        reason = first.group(1) if first else (failed.group(2) or "failed")
        return row, "KILLED", reason.strip()[:120], elapsed
    return row, "NOT RUN", summary.strip().splitlines()[-1][:120] if summary.strip() else \
        "no runner output", elapsed


def baseline(rows, out_dir, jobs, timeout):
    """Runs each test and seed of the rows on the sources as they are.

    Returns the set of (test, seed) that did not pass.
    """
    by_seed = {}
    for row in rows:
        by_seed.setdefault(row["seed"], set()).add(row["test"])
    failing = set()
    for seed, tests in sorted(by_seed.items()):
        names = "|".join(re.escape(t) for t in sorted(tests))
        command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "-j", str(jobs),
                   "--seed", seed, "--timeout", str(timeout),
                   "--out", str(out_dir / "baseline" / f"s{seed}"), f"^({names})$"]
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT)
        summary = result.stdout.decode(errors="replace")
        passed = {m.group(1) for m in PASS_ROW.finditer(summary)}
        for test in tests:
            if f"{test}.s{seed}" not in passed:
                failing.add((test, seed))
                print(f"baseline  {test}.s{seed} fails on the product", flush=True)
    return failing


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default=str(TABLE), help="mutant table")
    parser.add_argument("--units", default="",
                        help="comma- or space-separated units to run (default: all)")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"),
                        help="folder for the mutant copies")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="mutants in parallel")
    parser.add_argument("--timeout", type=int, default=300,
                        help="wall-clock seconds per test run")
    args = parser.parse_args()

    rows = read_table(args.table)
    units = set(re.split(r"[,\s]+", args.units.strip())) - {""}
    ids = set(args.ids.split(",")) - {""}
    if units:
        rows = [r for r in rows if r["unit"] in units]
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    if not rows:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1

    out_dir = Path(args.out).resolve()
    results = {}
    failing = baseline(rows, out_dir, max(1, args.jobs), args.timeout)
    for row in rows:
        if (row["test"], row["seed"]) in failing:
            results[row["id"]] = ("NOT RUN", f"{row['test']}.s{row['seed']} fails on the product")
            print(f"{'NOT RUN':9} {row['id']}  {row['unit']:6} "
                  f"{Path(row['file']).name + ':' + row['line']:26} "
                  f"{row['test']}.s{row['seed']:3}    0.0 s  (fails on the product)", flush=True)
    rows = [r for r in rows if (r["test"], r["seed"]) not in failing]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, r, out_dir, args.timeout) for r in rows]
        for future in concurrent.futures.as_completed(futures):
            row, status, reason, elapsed = future.result()
            results[row["id"]] = (status, reason)
            where = f"{Path(row['file']).name}:{row['line']}"
            detail = f"  ({reason})" if reason else ""
            print(f"{status:9} {row['id']}  {row['unit']:6} {where:26} "
                  f"{row['test']}.s{row['seed']:3} {elapsed:6.1f} s{detail}", flush=True)

    # A survivor with a disposition is set apart with its reason
    dispositions = read_dispositions(HERE / "dispositions.csv")
    for mutant, (status, reason) in list(results.items()):
        if status == "SURVIVED" and mutant in dispositions:
            entry = dispositions[mutant]
            results[mutant] = (entry["disposition"].upper(), entry["reason"])

    passed = sum(s == "KILLED" for s, _ in results.values())
    apart = {i: v for i, v in results.items()
             if v[0] in ("NO BUILD", "LINE GONE", "EQUIVALENT", "WAIVED")}
    failed = len(results) - passed - len(apart)
    for mutant, (status, reason) in sorted(apart.items()):
        print(f"excluded  {mutant}  {status.lower()}: {reason}")
    survivors = sorted(i for i, v in results.items() if v[0] == "SURVIVED")
    if survivors:
        print(f"survived: {' '.join(survivors)}")
    not_run = sorted(i for i, v in results.items() if v[0] in ("NOT RUN", "TIME-OUT"))
    if not_run:
        print(f"not run or timed out: {' '.join(not_run)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
