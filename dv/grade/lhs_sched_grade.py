#!/usr/bin/env python3
# =============================================================================
# lhs_sched_grade.py
# Stuck-at grading of lhs_sched under engine patterns
# =============================================================================
"""Stuck-at fault grading of the lhs_sched gate netlist with kyupy.

Every flop and every data input is taken as a scan cell, loaded with the
patterns that the engine's PRPG, phase shifter and low-toggle hold produce.
"""

import argparse
import random
import re
import subprocess
import sys
import traceback
from collections import Counter
from pathlib import Path

import numpy as np
from kyupy import log as kyupy_log
from kyupy import logic_sim, numba, techlib, verilog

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

TABLE_NAMES = ("PRPG_INJ_MASK", "PRPG_INJ_SRC", "WEIGHT_INJ_MASK", "WEIGHT_INJ_SRC",
               "PS_TAP_A", "PS_TAP_B", "PS_TAP_C", "WEIGHT_TAP_A", "WEIGHT_TAP_B", "WEIGHT_TAP_C")

# Node kinds of the netlist once the gates are resolved
KNOWN_KINDS = {"input", "output", "__fork__", "__const0__", "__const1__",
               "INV1", "AND2", "OR2", "XOR2", "MUX21", "DFF"}

# Fields of each line kind that the dump testbench writes, all hexadecimal
DUMP_FIELDS = {"S": 2, "C": 1, "M": 2, "K": 1, "P": 0}

# Simple gates as Yosys writes them. The flop reset is held inactive in test,
# so it is kept as an extra flop input that no pattern reaches.
GATES = techlib.TechLib(r"""
$_NOT_     input(A)     output(Y) Y=INV1(A)       ;
$_AND_     input(A,B)   output(Y) Y=AND2(A,B)     ;
$_OR_      input(A,B)   output(Y) Y=OR2(A,B)      ;
$_XOR_     input(A,B)   output(Y) Y=XOR2(A,B)     ;
$_MUX_     input(A,B,S) output(Y) Y=MUX21(A,B,S)  ;
$_DFF_PN0_ input(C,D,R) output(Q) Q=DFF(D,C,R)    ;
$_DFF_PN1_ input(C,D,R) output(Q) Q=DFF(D,C,R)    ;
""")

failures = []


class GradingError(Exception):
    pass


def check(condition, message):
    print(f"{'ok  ' if condition else 'FAIL'} {message}")
    if not condition:
        failures.append(message)


def require(condition, message):
    """A check that the rest of the grading depends on."""
    check(condition, message)
    if not condition:
        raise GradingError(message)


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


def scan_loads(inputs, cells, length):
    """Cell k sits in chain k / length at position k mod length, counted from
    the scan input, so it holds the chain input of shift length - 1 - position."""
    chain = np.arange(cells) // length
    position = np.arange(cells) % length
    return inputs[:, length - 1 - position, chain].T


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


def check_model(work, sim, tables, prpg_seed, weight_seed, length):
    steps = CHECK_PATTERNS * length
    plain, prpg = chain_inputs(tables, prpg_seed, weight_seed, 0, CHECK_PATTERNS, length)
    lines = simulate(work, sim, "plain", ["+phase=sequence", f"+count={steps}",
                                          f"+prpg_seed={prpg_seed:x}", f"+weight_seed={weight_seed:x}"])
    states = [int(l[1], 16) for l in lines if l[0] == "S"]
    chains = [int(l[1], 16) for l in lines if l[0] == "C"]
    expected = plain.reshape(steps, NUM_CHAINS)
    check(len(chains) == steps and len(states) == steps and
          all(states[t] == to_int(prpg[t]) for t in range(steps)) and
          all(chains[t] == to_int(expected[t]) for t in range(steps)),
          f"plain: {len(chains)} RTL chain inputs equal the model")

    # Reseeding every load with the model's own start state reproduces an
    # unbroken session, which the dump testbench does not run in low-toggle mode
    seeds = work / "start_states.txt"
    seeds.write_text("".join(f"{to_int(prpg[n * length]):016x}\n" for n in range(CHECK_PATTERNS)))
    for mode in (1, 2, 3):
        held, _ = chain_inputs(tables, prpg_seed, weight_seed, mode, CHECK_PATTERNS, length)
        lines = simulate(work, sim, f"mode{mode}", ["+phase=cubes", f"+count={length}", f"+seeds={seeds}",
                                                    f"+weight_seed={weight_seed:x}", f"+mode={mode}"])
        chains = [int(l[1], 16) for l in lines if l[0] == "C"]
        expected = held.reshape(steps, NUM_CHAINS)
        check(len(chains) == steps and all(chains[t] == to_int(expected[t]) for t in range(steps)),
              f"{MODES[mode]}: {len(chains)} RTL chain inputs equal the model")


# -----------------------------------------------------------------------------
# Netlist, scan cells and faults
# -----------------------------------------------------------------------------

def load_netlist(path):
    require(Path(path).is_file(), f"gate netlist {path} present")

    # The reader skips cells it does not know and only warns, so every warning fails
    warnings = []
    warn = kyupy_log.warn
    kyupy_log.warn = lambda message: (warnings.append(message), warn(message))
    try:
        circuit = verilog.load(str(path), tlib=GATES)
    finally:
        kyupy_log.warn = warn
    require(not warnings, f"netlist read without warnings ({len(warnings)}{': ' + warnings[0] if warnings else ''})")
    circuit.resolve_tlib_cells(GATES)
    unknown = sorted({n.kind for n in circuit.nodes} - KNOWN_KINDS)
    require(not unknown, f"every netlist cell is a simple gate or flop ({', '.join(unknown) or 'none'} unknown)")
    names = {n.name for n in circuit.io_nodes}
    missing = [name for name in HELD if name not in names]
    require(not missing, f"held inputs present ({', '.join(missing) or 'none'} missing)")

    # Named wires that nothing reads are left as forks without outputs. The
    # simulator's scheduler then never reaches the logic that drives them, so
    # they are removed with any logic that only they read.
    keep = set(circuit.io_nodes) | {n for n in circuit.nodes if n.kind == "DFF"}
    sys.setrecursionlimit(100000)
    for node in list(circuit.nodes):
        if node.circuit is not None and node not in keep and all(o is None for o in node.outs):
            circuit.remove_dangling_nodes(node, keep=list(keep))

    circuit.eliminate_1to1_forks()
    return circuit


def collapse(circuit, ops):
    """Equivalence classes of stuck-at faults on op outputs, as (line, value)
    representatives and class sizes. Tie lines are left out."""
    lines = [int(l) for l in ops[:, 1]]
    kept = [l for l in lines if not circuit.lines[l].driver.kind.startswith("__const")]
    parent = {}

    def find(key):
        while parent.setdefault(key, key) != key:
            parent[key] = parent[parent[key]]
            key = parent[key]
        return key

    def union(x, y):
        parent[find(x)] = find(y)

    line_set = set(kept)
    for op in ops:
        kind, out = op[0], int(op[1])
        ins = [int(x) for x in op[2:4] if int(x) in line_set]
        if kind == logic_sim.sim.AND2:
            for i in ins:
                union((i, 0), (out, 0))
        elif kind == logic_sim.sim.OR2:
            for i in ins:
                union((i, 1), (out, 1))
        elif kind == logic_sim.sim.INV1 and ins and circuit.lines[out].driver.kind == "INV1":
            union((ins[0], 0), (out, 1))
            union((ins[0], 1), (out, 0))

    classes = Counter(find((l, v)) for l in kept for v in (0, 1))
    return list(classes.keys()), list(classes.values())


@numba.njit
def fanout_cone(start, readers_start, readers, stamp, generation):
    """Op indices in the fanout of op start, in topological order."""
    stack = [start]
    cone = [start]
    stamp[start] = generation
    while len(stack) > 0:
        op = stack.pop()
        for k in range(readers_start[op], readers_start[op + 1]):
            reader = readers[k]
            if stamp[reader] != generation:
                stamp[reader] = generation
                stack.append(reader)
                cone.append(reader)
    result = np.array(cone, dtype=np.int64)
    result.sort()
    return result


class FaultSim:
    def __init__(self, circuit, sims):
        self.circuit = circuit
        self.logic = logic_sim.LogicSim(circuit, sims=sims, m=2)
        ops = self.logic.ops
        self.ops = ops
        self.c_locs = self.logic.c_locs
        op_of_line = {int(l): k for k, l in enumerate(ops[:, 1])}
        self.op_of_line = op_of_line

        reads = [[] for _ in range(len(ops))]
        for k, op in enumerate(ops):
            for x in op[2:6]:
                if int(x) in op_of_line:
                    reads[op_of_line[int(x)]].append(k)
        self.readers_start = np.cumsum([0] + [len(r) for r in reads]).astype(np.int64)
        self.readers = np.array([k for r in reads for k in r], dtype=np.int64)
        self.stamp = np.zeros(len(ops), dtype=np.int64)
        self.generation = 0

        observed_locs = set(int(x) for x in self.logic.poppo_c_locs)
        self.observed = np.array([int(self.c_locs[l]) in observed_locs for l in ops[:, 1]])
        self.point_name = {}
        for i, node in enumerate(circuit.s_nodes):
            if len(node.ins) > 0:
                self.point_name[int(self.c_locs[self.logic.ppo_offset + i])] = node.name

    def good(self, loads):
        """Loads every scan cell, one row of pattern bits per s_node index."""
        sims = self.logic.sims
        self.logic.s[0, :, 0, :] = 0
        for index, bits in loads.items():
            self.logic.s[0, index, 0, :] = np.packbits(bits[:sims], bitorder="little")
        self.logic.s_to_c()
        self.logic.c_prop()
        self.reference = self.logic.c.copy()

    def first_detection(self, line, value):
        """First detecting pattern of one fault, or -1."""
        self.generation += 1
        cone = fanout_cone(self.op_of_line[line], self.readers_start, self.readers, self.stamp, self.generation)
        sub = self.ops[cone]
        c = self.logic.c
        mask = np.full(c.shape[-1], 255, dtype=np.uint8)
        logic_sim._prop_cpu(sub, self.c_locs, c, line, mask, value)
        outputs = self.c_locs[sub[:, 1]]
        seen = outputs[self.observed[cone]]
        first = -1
        if len(seen) > 0:
            diff = np.bitwise_or.reduce(c[seen, 0, :] ^ self.reference[seen, 0, :], axis=0)
            hits = np.flatnonzero(np.unpackbits(diff, bitorder="little"))
            if len(hits) > 0:
                first = int(hits[0])
        c[outputs] = self.reference[outputs]
        return first

    def observation_points(self, line):
        self.generation += 1
        cone = fanout_cone(self.op_of_line[line], self.readers_start, self.readers, self.stamp, self.generation)
        outputs = self.c_locs[self.ops[cone][:, 1]]
        return {self.point_name[int(x)] for x in outputs[self.observed[cone]] if int(x) in self.point_name}


def base_name(name):
    name = re.sub(r"\[\d+\]", "", name)
    name = re.sub(r"_reg\b", "", name)
    return re.sub(r"\s+", "", name)


# -----------------------------------------------------------------------------
# Grading
# -----------------------------------------------------------------------------

def grade(args, tables, circuit, prpg_seed, weight_seed):
    print("netlist: " + ", ".join(f"{k} {v}" for k, v in circuit.stats.items()
                                  if k in ("__comb__", "__dff__", "__io__")))
    full = FaultSim(circuit, PATTERNS)
    first = FaultSim(circuit, FIRST_PASS)
    faults, weights = collapse(circuit, full.ops)
    total = sum(weights)

    scanned = [i for i, n in enumerate(circuit.s_nodes) if len(n.outs) > 0 and n.name not in HELD]
    flops = sum(1 for i in scanned if i >= len(circuit.io_nodes))
    cells = len(scanned)
    length = -(-cells // NUM_CHAINS)
    print(f"scan cells: {cells} ({flops} flops, {cells - flops} inputs) in {NUM_CHAINS} chains of "
          f"at most {length}")
    print(f"faults: {total} stuck-at faults on {total // 2} lines, {len(faults)} after collapsing")

    if args.check_rtl:
        check_model(Path(args.work), args.sim, tables, prpg_seed, weight_seed, length)

    results = {}
    for mode in args.modes:
        inputs, _ = chain_inputs(tables, prpg_seed, weight_seed, mode, PATTERNS, length)
        bits = scan_loads(inputs, cells, length)
        loads = {index: bits[k] for k, index in enumerate(scanned)}
        for name, value in HELD.items():
            index = next(i for i, n in enumerate(circuit.s_nodes) if n.name == name)
            loads[index] = np.full(PATTERNS, value, dtype=np.uint8)
        first.good(loads)
        full.good(loads)

        detected_at = np.full(len(faults), -1)
        for k, (line, value) in enumerate(faults):
            detected_at[k] = first.first_detection(line, value)
        for k in np.flatnonzero(detected_at < 0):
            line, value = faults[k]
            detected_at[k] = full.first_detection(line, value)

        weight_array = np.array(weights)
        curve = []
        for count in REPORT_AT:
            hit = (detected_at >= 0) & (detected_at < count)
            curve.append(100.0 * weight_array[hit].sum() / total)
        results[mode] = curve
        print(f"{MODES[mode]:>10}: " + "  ".join(f"{n}: {p:6.2f}%" for n, p in zip(REPORT_AT, curve)))

        if args.hard:
            points = Counter()
            for k in np.flatnonzero(detected_at < 0):
                line, _ = faults[k]
                for name in {base_name(p) for p in full.observation_points(line)}:
                    points[name] += weights[k]
            missed = weight_array[detected_at < 0].sum()
            print(f"  {missed} undetected faults, by the scan cells or outputs that observe them:")
            for name, count in points.most_common(args.hard):
                print(f"    {count:6d}  {name}")
    return results


def run():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="gate netlist written by synthesis")
    parser.add_argument("--work", default=".", help="folder for the stimulus simulations")
    parser.add_argument("--sim", default="default", help="simulator name passed to tools/sim.sh")
    parser.add_argument("--seed", type=int, default=1, help="draws the PRPG and weighting seeds")
    parser.add_argument("--modes", type=int, nargs="+", default=[0, 1, 2, 3], choices=sorted(MODES),
                        help="toggle modes to grade")
    parser.add_argument("--check-rtl", action="store_true", help="check the model against the RTL first")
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
    results = grade(args, tables, circuit, prpg_seed, weight_seed)

    # The target needs every mode, so a partial run cannot pass
    missing = [MODES[m] for m in MODES if m not in results]
    check(not missing, f"every toggle mode graded ({', '.join(missing) or 'none'} missing)")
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
    print(f"{len(failures)} failed checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
