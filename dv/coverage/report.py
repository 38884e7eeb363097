#!/usr/bin/env python3
# =============================================================================
# report.py
# Line, branch and cover-point figures of a coverage run
# =============================================================================
"""Judge the coverage files of a run of dv/run_tests.py --coverage.

Line and branch points of every file of the shipped build are summed over the
coverage files of the passing runs and given per module, less the exclusions.
The cover points named in the verification plan are read from the same files,
and each must have every bin hit. Every run, every module figure and every
cover point counts as one check, and the report ends with the pass and fail
counts.
"""

import argparse
import concurrent.futures
import json
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
POINT_NAME = re.compile(r"^(?:(cg_\w+)\.)?((?:cp|x)_\w+)$")
EXCLUSION = re.compile(r'^(\S+)\s+(\S+)\s+("[^"]+"|[^"\s]+)\s+(\S.*)$')


# =============================================================================
# Inputs
# =============================================================================

def read_filelist(path, seen=None):
    """Source files of a file list, following -F and -f."""
    seen = seen if seen is not None else []
    for line in path.read_text().splitlines():
        text = line.split("//", 1)[0].strip()
        if not text or text.startswith("+"):
            continue
        if text.startswith(("-F", "-f")):
            read_filelist((path.parent / text[2:].strip()).resolve(), seen)
        elif text.endswith((".sv", ".v")):
            seen.append((path.parent / text).resolve())
    return seen


def read_exclusions(path, files, problems):
    """FILE FIRST[-LAST] TEXT REASON lines. TEXT must stand on line FIRST."""
    ranges = defaultdict(list)
    if not path.is_file():
        problems.append(f"{path}: no exclusion file")
        return ranges
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        where = f"{os.path.relpath(path, ROOT)}:{number}"
        match = EXCLUSION.match(text)
        if not match:
            problems.append(f"{where}: not FILE FIRST[-LAST] TEXT REASON")
            continue
        name, span, mark, _reason = match.groups()
        mark = mark.strip('"')
        if name not in files:
            problems.append(f"{where}: {name} is not a file of the shipped build")
            continue
        first, _, last = span.partition("-")
        try:
            first, last = int(first), int(last or first)
        except ValueError:
            problems.append(f"{where}: bad line range '{span}'")
            continue
        source = files[name].read_text().splitlines()
        if not 1 <= first <= last <= len(source):
            problems.append(f"{where}: {name} has no lines {span}")
            continue
        if mark not in source[first - 1]:
            problems.append(f"{where}: {name} line {first} does not hold '{mark}'")
            continue
        ranges[name].append((first, last))
    return ranges


def parse_point(text):
    """Fields of one coverage point key."""
    fields = {}
    for part in text.split("\x01")[1:]:
        key, _, value = part.partition("\x02")
        fields[key] = value
    return fields


def expand_lines(text):
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_coverage(paths, problems, jobs=1):
    """Sums of every point over the files, read in jobs parts at once."""
    size = -(-len(paths) // max(1, jobs)) or 1
    parts = [paths[start:start + size] for start in range(0, len(paths), size)]
    code = defaultdict(int)
    bins = defaultdict(int)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, len(parts))) as pool:
        for part_code, part_bins, part_problems in pool.map(read_part, parts):
            for key, count in part_code.items():
                code[key] += count
            for key, count in part_bins.items():
                bins[key] += count
            problems.extend(part_problems)
    return code, bins


def read_part(paths):
    problems = []
    code = defaultdict(int)
    bins = defaultdict(int)
    for path in paths:
        lines = path.read_text(errors="replace").splitlines()
        if not lines or not lines[0].startswith("# SystemC::Coverage"):
            problems.append(f"{path}: not a coverage file")
            continue
        for line in lines[1:]:
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                problems.append(f"{path}: unparsed line '{line[:60]}'")
                continue
            fields = parse_point(match.group(1))
            count = int(match.group(2))
            kind = fields.get("t")
            if kind == "line":
                # A line point stands for a block, and S lists its lines
                name = Path(fields["f"]).name
                for line_number in expand_lines(fields.get("S", fields["l"])):
                    code[(name, line_number, "", kind, "")] += count
            elif kind == "branch":
                key = (Path(fields["f"]).name, int(fields["l"]), fields.get("n", ""),
                       kind, fields.get("o", ""))
                code[key] += count
            elif kind == "covergroup":
                hier = fields["h"]
                bin_name = fields["bin"]
                owner = hier[:len(hier) - len(bin_name) - 1]
                point = owner.rsplit(".", 1)[-1]
                group = owner.rsplit(".", 2)[-2] if owner.count(".") else ""
                group = group.split("::")[-1]
                bins[(group, point, bin_name)] += count
    return code, bins, problems


def read_plan(path):
    """Cover point names in the first column of the plan's tables."""
    names = []
    for line in path.read_text().splitlines():
        words = line.split()
        if words and POINT_NAME.match(words[0]) and words[0] not in names:
            names.append(words[0])
    return names


# =============================================================================
# Figures
# =============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges_text(numbers):
    out = []
    for n in sorted(set(numbers)):
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("runs", help="output folder of run_tests.py (holds results.json)")
    parser.add_argument("--filelist", default=str(ROOT / "rtl" / "lhs_top.f"))
    parser.add_argument("--plan", default=str(ROOT / "doc" / "verification.rst"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    parser.add_argument("--target", type=float, default=90.0, help="percent per module")
    parser.add_argument("--holes", help="file for the uncovered lines of every module")
    parser.add_argument("--skip", default="",
                        help="runs left out of the campaign on purpose, as NAME.sSEED "
                             "separated by spaces")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                        help="coverage files read in parallel")
    args = parser.parse_args()

    passed = failed = 0
    problems = []

    def check(ok, text):
        nonlocal passed, failed
        print(f"{'PASS' if ok else 'FAIL':5} {text}")
        if ok:
            passed += 1
        else:
            failed += 1

    # Runs
    runs_dir = Path(args.runs)
    results_file = runs_dir / "results.json"
    if not results_file.is_file():
        print(f"FAIL  no run results in {results_file}")
        print("0 passed, 1 failed")
        return 1
    results = json.loads(results_file.read_text())
    coverage_files = []
    known = 0
    for run in results["runs"]:
        if run["status"] == "PASS":
            passed += 1
            data = Path(run["folder"]) / "coverage.dat"
            if data.is_file():
                coverage_files.append(data)
        elif run["status"] == "KNOWN":
            known += 1
        else:
            failed += 1
    failed += len(results.get("list_errors", []))

    # Every listed run must have a result
    sys.path.insert(0, str(ROOT / "dv"))
    from run_tests import parse_lists
    listed, _errors = parse_lists(None, "verilator")
    have = {f"{r['name']}.s{r['seed']}" for r in results["runs"]}
    skipped = set(args.skip.split())
    for run in listed:
        if run.label not in have and not run.known and run.label not in skipped:
            print(f"FAIL  {run.label} was not run")
            failed += 1
    print(f"runs: {passed} passed, {failed} failed, {known} known failures not counted, "
          f"{len(coverage_files)} coverage files")
    if skipped:
        print(f"left out on purpose: {' '.join(sorted(skipped))}")

    # Sources of the shipped build
    sources = read_filelist(Path(args.filelist).resolve())
    files = {p.name: p for p in sources}
    modules = {name: path for name, path in files.items()
               if re.search(r"^\s*module\s", path.read_text(), re.MULTILINE)}
    excluded = read_exclusions(Path(args.exclusions), files, problems)
    code, bins = read_coverage(coverage_files, problems, args.jobs)
    for problem in problems:
        check(False, problem)
    if not coverage_files:
        check(False, "no coverage file from any passing run")

    # Line and branch figures per module
    tally = {name: {"line": [0, 0], "branch": [0, 0], "holes": [], "excluded": 0}
             for name in files}
    for (name, line, _column, kind, _label), count in code.items():
        if name not in tally:
            continue
        if any(first <= line <= last for first, last in excluded.get(name, [])):
            tally[name]["excluded"] += 1
            continue
        tally[name][kind][1] += 1
        if count:
            tally[name][kind][0] += 1
        else:
            tally[name]["holes"].append(line)

    print()
    print(f"{'module':22} {'lines':>15} {'branches':>15} {'excl':>5}")
    total = {"line": [0, 0], "branch": [0, 0]}
    holes_out = []
    for name in sorted(files):
        t = tally[name]
        if t["line"][1] == 0 and t["branch"][1] == 0 and name not in modules:
            continue
        for kind in total:
            total[kind][0] += t[kind][0]
            total[kind][1] += t[kind][1]
        line_pct = percent(*t["line"])
        branch_pct = percent(*t["branch"])
        print(f"{Path(name).stem:22} {line_pct:6.1f}% {t['line'][0]:4}/{t['line'][1]:<4}"
              f"{branch_pct:6.1f}% {t['branch'][0]:4}/{t['branch'][1]:<4}{t['excluded']:5}")
        if t["holes"]:
            holes_out.append(f"{name}: {ranges_text(t['holes'])}")
    print()
    for name in sorted(files):
        t = tally[name]
        stem = Path(name).stem
        if name in modules and t["line"][1] == 0:
            # Instances and continuous assignments carry no points
            procedural = re.search(r"^\s*(always\w*|initial|function|task)\b",
                                   files[name].read_text(), re.MULTILINE)
            check(not procedural and t["excluded"] == 0,
                  f"{stem}: no line points" +
                  ("" if procedural else ", and no procedural code to hold any"))
            continue
        if t["line"][1] == 0 and t["branch"][1] == 0:
            continue
        check(percent(*t["line"]) >= args.target,
              f"{stem} lines {percent(*t['line']):.1f}%")
        check(percent(*t["branch"]) >= args.target,
              f"{stem} branches {percent(*t['branch']):.1f}%")
    check(percent(*total["line"]) >= args.target,
          f"total lines {percent(*total['line']):.1f}% ({total['line'][0]}/{total['line'][1]})")
    check(percent(*total["branch"]) >= args.target,
          f"total branches {percent(*total['branch']):.1f}% "
          f"({total['branch'][0]}/{total['branch'][1]})")
    if args.holes:
        Path(args.holes).write_text("\n".join(holes_out) + "\n")
        print(f"uncovered lines per file: {args.holes}")

    # Cover points of the plan
    print()
    plan = read_plan(Path(args.plan))
    if not plan:
        check(False, f"no cover points found in {args.plan}")
    for name in plan:
        group, point = POINT_NAME.match(name).groups()
        found = {b: c for (g, p, b), c in bins.items()
                 if p == point and (group is None or g == group)}
        if not found:
            check(False, f"cover {name}: not in the coverage files")
            continue
        missed = sorted(b for b, c in found.items() if c == 0)
        hit = len(found) - len(missed)
        text = f"cover {name}: {hit}/{len(found)} bins"
        if missed:
            text += ", never hit: " + " ".join(missed)
        check(not missed, text)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
