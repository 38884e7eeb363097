#!/usr/bin/env python3
# =============================================================================
# lhs_sched_grade.py
# Stuck-at and transition grading of lhs_sched
# =============================================================================
"""Stuck-at and transition fault grading of the lhs_sched gate netlist with
kyupy.

Every flop and every data input is taken as a scan cell, loaded with the
patterns that the engine's PRPG, phase shifter and low-toggle hold produce.
"""

import argparse
import random
import re
import subprocess
import sys
import time
import traceback
from collections import Counter
from pathlib import Path

import numpy as np

import scan_faults
from scan_faults import DirectSim, FaultSim, GradingError, ScanChains, check, require

ROOT = Path(__file__).resolve().parents[2]
TABLES = ROOT / "rtl" / "common" / "lhs_tables_pkg.sv"
DUMP_LIST = ROOT / "dv" / "galois" / "tb_galois_dump.f"
SIM_SCRIPT = ROOT / "tools" / "sim.sh"

NUM_CHAINS = 256
NUM_GROUPS = 16
CHAINS_PER_GROUP = 16
PATTERNS = 8192
FIRST_PASS = 512
REPORT_AT = (512, 1024, 2048, 4096, 8192)
CHECK_PATTERNS = 4
# Inputs held for the whole test: the clock, the reset inactive and test mode on
HELD = {"clk_i": 0, "rst_ni": 1, "test_en_i": 1}

MODES = {0: "plain", 1: "weight 1/2", 2: "weight 1/4", 3: "weight 1/8"}
LAUNCHES = ("LOC", "LOS")

# Transition faults checked against the direct two-frame simulation per launch
CROSS_DETECTED = 24
CROSS_UNDETECTED = 8

TABLE_NAMES = ("PRPG_INJ_MASK", "PRPG_INJ_SRC", "WEIGHT_INJ_MASK", "WEIGHT_INJ_SRC",
               "PS_TAP_A", "PS_TAP_B", "PS_TAP_C", "WEIGHT_TAP_A", "WEIGHT_TAP_B", "WEIGHT_TAP_C")

# Fields of each line kind that the dump testbench writes, all hexadecimal
DUMP_FIELDS = {"S": 2, "C": 1, "M": 2, "K": 1, "P": 0}


# -----------------------------------------------------------------------------
# Stimulus model
# -----------------------------------------------------------------------------

def read_tables():
    require(TABLES.is_file(), f"constant tables {TABLES} present")
    text = TABLES.read_text()
    tables = {}
    for name, value in re.findall(r"localparam logic \[\d+:0\]\s+(\w+)\s*=\s*\d+'h([0-9a-fA-F]+);", text):
        tables[name] = int(value, 16)
    for name, body in re.findall(r"localparam int unsigned (\w+) \[\d+\] = '\{([^}]*)\};", text):
        tables[name] = [int(v) for v in re.findall(r"\d+", body)]
    missing = [name for name in TABLE_NAMES if name not in tables]
    require(not missing, f"constant tables parsed ({', '.join(missing) or 'none'} missing)")
    return tables


def ring_states(tables, prefix, width, seed, steps):
    """States 0 .. steps-1 of a ring register, one row of bits per state."""
    neighbor = np.array([(i + 1) % width for i in range(width)])
    inject = np.array([(tables[f"{prefix}_INJ_MASK"] >> i) & 1 for i in range(width)], dtype=np.uint8)
    source = np.array(tables[f"{prefix}_INJ_SRC"])
    state = np.array([(seed >> i) & 1 for i in range(width)], dtype=np.uint8)
    states = np.empty((steps, width), dtype=np.uint8)
    for t in range(steps):
        states[t] = state
        state = state[neighbor] ^ (inject & state[source])
    return states


def chain_inputs(tables, prpg_seed, weight_seed, mode, patterns, length):
    """Chain input after each step, as [pattern, shift, chain]."""
    steps = patterns * length
    prpg = ring_states(tables, "PRPG", 64, prpg_seed, steps)
    weight = ring_states(tables, "WEIGHT", 32, weight_seed, steps)

    fresh_value = (prpg[:, tables["PS_TAP_A"]] ^ prpg[:, tables["PS_TAP_B"]] ^
                   prpg[:, tables["PS_TAP_C"]]).reshape(patterns, length, NUM_CHAINS)

    a = weight[:, tables["WEIGHT_TAP_A"]]
    b = weight[:, tables["WEIGHT_TAP_B"]]
    c = weight[:, tables["WEIGHT_TAP_C"]]
    fresh = {0: np.ones_like(a), 1: a, 2: a & b, 3: a & b & c}[mode].reshape(patterns, length, NUM_GROUPS)
    fresh[:, 0, :] = 1

    # Each group repeats its value from the last fresh step of the load
    shift = np.arange(length).reshape(1, length, 1)
    last = np.maximum.accumulate(np.where(fresh == 1, shift, 0), axis=1)
    last = np.repeat(last, CHAINS_PER_GROUP, axis=2)
    return np.take_along_axis(fresh_value, last, axis=1), prpg


# -----------------------------------------------------------------------------
# Model check against the RTL stimulus
# -----------------------------------------------------------------------------

def simulate(work, sim, name, plusargs):
    out = work / f"{name}.txt"
    log = work / f"{name}.log"
    command = [str(SIM_SCRIPT), sim, str(work / f"sim_{name}"), str(DUMP_LIST), "tb_galois_dump", "1",
               f"+out={out}"] + plusargs
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    text = result.stdout.decode(errors="replace")
    log.write_text(text)
    clean = not any(line.startswith(("ERROR", "FATAL", "%Error")) for line in text.splitlines())
    ok = result.returncode == 0 and clean and out.is_file()
    check(ok, f"stimulus simulation {name} ran (log {log})")
    return parse_dump(out) if ok else []


def parse_dump(path):
    lines = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        parsed = (fields[0] in DUMP_FIELDS and len(fields) == 1 + DUMP_FIELDS[fields[0]] and
                  all(re.fullmatch(r"[0-9a-fA-F]+", f) for f in fields[1:]))
        if not parsed:
            require(False, f"line {number} of {path} parsed ({line.strip()[:40]})")
        lines.append(fields)
    check(True, f"{len(lines)} lines of {path} parsed")
    return lines


def to_int(bits):
    return int("".join("1" if b else "0" for b in bits[::-1]), 2)


def hex_bits(values, width):
    """Rows of bits, bit i in column i, from hexadecimal words."""
    raw = b"".join(bytes.fromhex(v.rjust(width // 4, "0")) for v in values)
    rows = np.frombuffer(raw, dtype=np.uint8).reshape(-1, width // 8)
    return np.unpackbits(rows[:, ::-1], axis=1, bitorder="little")


def check_model(work, sim, tables, prpg_seed, weight_seed, length):
    """Dumps the chain inputs of the whole plain-mode session from the RTL and
    returns them as [pattern, shift, chain]. Low-toggle modes are checked on
    a few loads."""
    steps = PATTERNS * length
    plain, prpg = chain_inputs(tables, prpg_seed, weight_seed, 0, PATTERNS, length)
    lines = simulate(work, sim, "plain", ["+phase=sequence", f"+count={steps}",
                                          f"+prpg_seed={prpg_seed:x}", f"+weight_seed={weight_seed:x}"])
    states = hex_bits([l[1] for l in lines if l[0] == "S"], 64)
    chains = hex_bits([l[1] for l in lines if l[0] == "C"], NUM_CHAINS)
    require(len(chains) == steps and len(states) == steps,
            f"plain: RTL dump holds {len(chains)} of the session's {steps} chain inputs")
    check(np.array_equal(states, prpg) and np.array_equal(chains, plain.reshape(steps, NUM_CHAINS)),
          f"plain: {len(chains)} RTL chain inputs and PRPG states equal the model")
    dumped = chains.reshape(PATTERNS, length, NUM_CHAINS)

    # Reseeding every load with the model's own start state reproduces an
    # unbroken session, which the dump testbench does not run in low-toggle mode
    seeds = work / "start_states.txt"
    seeds.write_text("".join(f"{to_int(prpg[n * length]):016x}\n" for n in range(CHECK_PATTERNS)))
    steps = CHECK_PATTERNS * length
    for mode in (1, 2, 3):
        held, _ = chain_inputs(tables, prpg_seed, weight_seed, mode, CHECK_PATTERNS, length)
        lines = simulate(work, sim, f"mode{mode}", ["+phase=cubes", f"+count={length}", f"+seeds={seeds}",
                                                    f"+weight_seed={weight_seed:x}", f"+mode={mode}"])
        chains = [int(l[1], 16) for l in lines if l[0] == "C"]
        expected = held.reshape(steps, NUM_CHAINS)
        check(len(chains) == steps and all(chains[t] == to_int(expected[t]) for t in range(steps)),
              f"{MODES[mode]}: {len(chains)} RTL chain inputs equal the model")
    return dumped


# -----------------------------------------------------------------------------
# Netlist and faults
# -----------------------------------------------------------------------------

def load_netlist(path):
    require(Path(path).is_file(), f"gate netlist {path} present")
    return scan_faults.load_netlist(path, HELD)


def base_name(name):
    name = re.sub(r"\[\d+\]", "", name)
    name = re.sub(r"_reg\b", "", name)
    return re.sub(r"\s+", "", name)


# -----------------------------------------------------------------------------
# Grading
# -----------------------------------------------------------------------------

def curve_of(detected_at, weights, total):
    weight_array = np.array(weights)
    return [100.0 * weight_array[(detected_at >= 0) & (detected_at < count)].sum() / total
            for count in REPORT_AT]


def list_hard(full, faults, weights, detected_at, count, kind):
    points = Counter()
    for k in np.flatnonzero(detected_at < 0):
        line, _ = faults[k]
        for name in {base_name(p) for p in full.observation_points(line)}:
            points[name] += weights[k]
    missed = np.array(weights)[detected_at < 0].sum()
    print(f"  {missed} undetected {kind} faults, by the scan cells or outputs that observe them:")
    for name, hits in points.most_common(count):
        print(f"    {hits:6d}  {name}")


def cross_check(circuit, scan, full, inputs, launch, faults, detected_at, seed):
    """Compares the detecting patterns of a sample of faults, all 8,192 of
    them, with the direct two-frame simulation."""
    rng = random.Random(seed)
    detected = [faults[k] for k in np.flatnonzero(detected_at >= 0)]
    undetected = [faults[k] for k in np.flatnonzero(detected_at < 0)]
    sample = (rng.sample(detected, min(CROSS_DETECTED, len(detected))) +
              rng.sample(undetected, min(CROSS_UNDETECTED, len(undetected))))
    direct = DirectSim(circuit, PATTERNS)
    direct.prepare(*direct.frames(scan, inputs, launch))
    differ = [f"{scan_faults.site_name(circuit, line)}/{'STR' if value == 0 else 'STF'}" for line, value in sample
              if not np.array_equal(full.detection_bits(line, value), direct.detections(line, value))]
    check(len(sample) == CROSS_DETECTED + CROSS_UNDETECTED and not differ,
          f"{launch}: {len(sample)} sampled transition faults detected by the same patterns in the direct "
          f"two-frame simulation ({', '.join(differ[:4]) or 'no difference'})")


def grade(args, tables, circuit, prpg_seed, weight_seed):
    print("netlist: " + ", ".join(f"{k} {v}" for k, v in circuit.stats.items()
                                  if k in ("__comb__", "__dff__", "__io__")))
    full = FaultSim(circuit, PATTERNS)
    first = FaultSim(circuit, FIRST_PASS)
    faults, weights = scan_faults.collapse(circuit, full.ops)
    total = sum(weights)
    transitions, transition_weights = scan_faults.collapse(circuit, full.ops, through_gates=False)

    scan = ScanChains(circuit, HELD, NUM_CHAINS)
    cells = len(scan.cells)
    length = scan.length
    print(f"scan cells: {cells} ({scan.flops} flops, {cells - scan.flops} inputs) in {NUM_CHAINS} chains of "
          f"at most {length}")
    print(f"faults: {total} stuck-at faults on {total // 2} lines, {len(faults)} after collapsing")
    print(f"faults: {sum(transition_weights)} transition faults on the same lines, {len(transitions)} after "
          f"collapsing")

    dumped = None
    if args.check_rtl:
        dumped = check_model(Path(args.work), args.sim, tables, prpg_seed, weight_seed, length)

    results = {}
    for mode in args.modes:
        inputs, _ = chain_inputs(tables, prpg_seed, weight_seed, mode, PATTERNS, length)
        if mode == 0 and dumped is not None:
            inputs = dumped
        loads = scan.loads(scan.load(inputs))
        first.good(loads)
        full.good(loads)
        detected_at = scan_faults.grade_faults(first, full, faults)
        results[mode] = curve_of(detected_at, weights, total)
        print(f"{MODES[mode]:>10}: " + "  ".join(f"{n}: {p:6.2f}%" for n, p in zip(REPORT_AT, results[mode])))
        if args.hard:
            list_hard(full, faults, weights, detected_at, args.hard, "stuck-at")

    # Transition faults in plain mode, from the chain inputs of the RTL
    transition_results = {}
    if dumped is not None:
        for launch in args.launches:
            start = time.monotonic()
            first_loads, second_loads = scan_faults.launch_loads(full, scan, dumped, launch)
            first.frames(first_loads, second_loads)
            full.frames(first_loads, second_loads)
            detected_at = scan_faults.grade_faults(first, full, transitions)
            curve = curve_of(detected_at, transition_weights, total)
            rise = [k for k, (_, value) in enumerate(transitions) if value == 0]
            fall = [k for k, (_, value) in enumerate(transitions) if value == 1]
            split = [100.0 * sum(transition_weights[k] for k in group if detected_at[k] >= 0) /
                     sum(transition_weights[k] for k in group) for group in (rise, fall)]
            idle = 100.0 * sum(transition_weights[k] for k in np.flatnonzero(detected_at == -2)) / total
            transition_results[launch] = curve + split + [idle]
            print(f"{launch:>10}: " + "  ".join(f"{n}: {p:6.2f}%" for n, p in zip(REPORT_AT, curve)) +
                  f"  (slow to rise {split[0]:.2f}%, slow to fall {split[1]:.2f}%, never launched {idle:.2f}%, "
                  f"{time.monotonic() - start:.0f} s)")
            cross_check(circuit, scan, full, dumped, launch, transitions, detected_at, args.seed)
            if args.hard:
                list_hard(full, transitions, transition_weights, detected_at, args.hard, f"{launch} transition")
    return results, transition_results


def run():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="gate netlist written by synthesis")
    parser.add_argument("--work", default=".", help="folder for the stimulus simulations")
    parser.add_argument("--sim", default="default", help="simulator name passed to tools/sim.sh")
    parser.add_argument("--seed", type=int, default=1, help="draws the PRPG and weighting seeds")
    parser.add_argument("--modes", type=int, nargs="+", default=[0, 1, 2, 3], choices=sorted(MODES),
                        help="toggle modes to grade")
    parser.add_argument("--launches", nargs="+", default=list(LAUNCHES), choices=LAUNCHES,
                        help="launch kinds of the transition grading")
    parser.add_argument("--check-rtl", action="store_true",
                        help="dump the plain-mode patterns from the RTL and check the model against them")
    parser.add_argument("--hard", type=int, default=12, help="observation points listed per mode")
    args = parser.parse_args()

    args.work = str(Path(args.work).resolve())
    Path(args.work).mkdir(parents=True, exist_ok=True)
    if args.check_rtl:
        require(DUMP_LIST.is_file() and SIM_SCRIPT.is_file(),
                f"stimulus testbench {DUMP_LIST} and {SIM_SCRIPT} present")
    rng = random.Random(args.seed)
    prpg_seed = rng.getrandbits(64) | 1
    weight_seed = rng.getrandbits(32) | 1
    print(f"PRPG seed {prpg_seed:016x}, weighting seed {weight_seed:08x}")

    tables = read_tables()
    circuit = load_netlist(args.netlist)
    results, transition_results = grade(args, tables, circuit, prpg_seed, weight_seed)

    # The target needs every mode, so a partial run cannot pass
    missing = [MODES[m] for m in MODES if m not in results]
    check(not missing, f"every toggle mode graded ({', '.join(missing) or 'none'} missing)")
    missing = [launch for launch in LAUNCHES if launch not in transition_results]
    check(not missing, f"transition faults graded from RTL patterns under every launch "
                       f"({', '.join(missing) or 'none'} missing)")
    if 0 in results:
        plain = results[0][-1]
        check(plain >= 90.0, f"plain mode: {plain:.2f}% stuck-at coverage after {PATTERNS} patterns, "
                             f"at least 90%")
        for mode in (1, 2, 3):
            if mode in results:
                coverage = results[mode][-1]
                check(plain - coverage <= 3.0, f"{MODES[mode]}: {coverage:.2f}% ({coverage - plain:+.2f} "
                                               f"points against plain), at most 3 points lost")


def main():
    try:
        run()
    except GradingError:
        pass
    except SystemExit as exit_request:
        if exit_request.code:
            check(False, "command line parsed")
        else:
            raise
    except BaseException as error:
        traceback.print_exc()
        check(False, f"grading ran to the end ({type(error).__name__}: {error})")
    print(f"{len(scan_faults.failures)} failed checks")
    return 1 if scan_faults.failures else 0


if __name__ == "__main__":
    sys.exit(main())
