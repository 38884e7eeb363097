#!/usr/bin/env python3
# =============================================================================
# check_datapath.py
# GF(2) checks of the datapath tables and RTL sequences
# =============================================================================
"""GF(2) checks of the datapath tables and of RTL sequences.

Simulations run through tools/sim.sh in the work folder, with the seed taken
from LHS_SEED.
"""

import argparse
import os
import random
import re
import subprocess
import sys
from pathlib import Path

import numpy as np
import galois

ROOT = Path(__file__).resolve().parents[2]
TABLES = ROOT / "rtl" / "common" / "lhs_tables_pkg.sv"
DUMP_LIST = ROOT / "dv" / "galois" / "tb_galois_dump.f"
SIM_SCRIPT = ROOT / "tools" / "sim.sh"

GF2 = galois.GF(2)

NUM_CHAINS = 256
NUM_GROUPS = 16
CHAINS_PER_GROUP = 16
MIN_SEPARATION = 1 << 30
CUBE_LENGTH = 100
CUBES_PER_MODE = 24
MAX_CARE_BITS = 48

failures = []


def check(condition, message):
    status = "ok  " if condition else "FAIL"
    print(f"{status} {message}")
    if not condition:
        failures.append(message)


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------

def read_tables():
    text = TABLES.read_text()
    tables = {}
    for name, value in re.findall(r"localparam logic \[\d+:0\]\s+(\w+)\s*=\s*\d+'h([0-9a-fA-F]+);", text):
        tables[name] = int(value, 16)
    for name, body in re.findall(r"localparam int unsigned (\w+) \[\d+\] = '\{([^}]*)\};", text):
        tables[name] = [int(v) for v in re.findall(r"\d+", body)]
    return tables


def ring_matrix(tables, prefix, width):
    """Next state s' = A s, with s[i] the coefficient of bit i."""
    matrix = np.zeros((width, width), dtype=int)
    mask = tables[f"{prefix}_INJ_MASK"]
    sources = tables[f"{prefix}_INJ_SRC"]
    for i in range(width):
        matrix[i, (i + 1) % width] ^= 1
        if (mask >> i) & 1:
            matrix[i, sources[i]] ^= 1
    return GF2(matrix)


def to_vector(value, width):
    return GF2([(value >> i) & 1 for i in range(width)])


def to_int(vector):
    bits = np.asarray(vector.view(np.ndarray), dtype=np.uint8)[::-1]
    return int("".join("1" if b else "0" for b in bits), 2) if len(bits) else 0


def phase_matrix(tables):
    matrix = np.zeros((NUM_CHAINS, 64), dtype=int)
    for c in range(NUM_CHAINS):
        for name in ("PS_TAP_A", "PS_TAP_B", "PS_TAP_C"):
            matrix[c, tables[name][c]] ^= 1
    return GF2(matrix)


def characteristic_poly(matrix):
    """Characteristic polynomial from the Krylov sequence of stage 0.

    When the Krylov vectors span the space, the minimal polynomial of that
    sequence is the characteristic polynomial of the matrix.
    """
    width = matrix.shape[0]
    vector = GF2.Zeros(width)
    vector[0] = 1
    krylov = [vector]
    for _ in range(width):
        krylov.append(matrix @ krylov[-1])
    basis = GF2(np.array(krylov[:width])).T
    if np.linalg.matrix_rank(basis) != width:
        return None
    coefficients = np.linalg.solve(basis, krylov[width])
    return galois.Poly([1] + [int(coefficients[i]) for i in range(width - 1, -1, -1)], field=GF2)


def check_polynomial(tables, prefix, width):
    matrix = ring_matrix(tables, prefix, width)
    poly = characteristic_poly(matrix)
    published = galois.Poly.Int(tables[f"{prefix}_POLY"])
    check(poly is not None and poly == published,
          f"{prefix}: characteristic polynomial equals {prefix}_POLY ({poly})")
    check(poly is not None and poly.is_primitive(), f"{prefix}: characteristic polynomial is primitive")
    return matrix, poly


def discrete_logs(field, values):
    """Logs to the base x by Pohlig-Hellman, vectorized over the values.

    The field's own log overflows for exponents above 2^63, and 2^64 - 1 is
    square-free with small prime factors, so baby-step giant-step per factor
    is quick.
    """
    order = field.order - 1
    generator = field(2)
    residues = []
    moduli = []
    for prime in galois.factors(order)[0]:
        cofactor = order // prime
        base = generator ** cofactor
        targets = values ** cofactor
        # Baby steps balance the giant steps taken for every value at once
        steps = min(prime, int((prime * len(values)) ** 0.5) + 1)
        table = {}
        power = field(1)
        for j in range(steps):
            table.setdefault(int(power), j)
            power = power * base
        giant = (base ** steps) ** -1
        found = [None] * len(values)
        current = targets.copy()
        for i in range(prime // steps + 1):
            for k, value in enumerate(current.tolist()):
                if found[k] is None and value in table:
                    found[k] = (i * steps + table[value]) % prime
            if all(f is not None for f in found):
                break
            current = current * giant
        residues.append(found)
        moduli.append(prime)
    logs = []
    for k in range(len(values)):
        logs.append(int(galois.crt([r[k] for r in residues], moduli)))
    check(all(int(generator ** log) == int(value) for log, value in zip(logs, values)),
          "phase shifter: channel logs verified by exponentiation")
    return logs


def channel_logs(tables, matrix, poly):
    """Phase of every chain's sequence, as a discrete log in GF(2^64).

    Row e0 A^k stands for x^k, so a chain's row v = q B, with B the rows
    e0 A^0 .. e0 A^63, stands for q(x), and v A^d stands for q(x) x^d.
    """
    width = 64
    basis = []
    row = GF2.Zeros(width)
    row[0] = 1
    for _ in range(width):
        basis.append(row)
        row = row @ matrix
    basis = GF2(np.array(basis))
    field = galois.GF(2 ** width, irreducible_poly=poly, primitive_element=2, verify=False)
    phase = phase_matrix(tables)
    coefficients = phase @ np.linalg.inv(basis)
    elements = field([to_int(coefficients[c]) for c in range(NUM_CHAINS)])
    return discrete_logs(field, elements)


def check_tables(tables):
    prpg, prpg_poly = check_polynomial(tables, "PRPG", 64)
    weight, _ = check_polynomial(tables, "WEIGHT", 32)
    mask_prpg, _ = check_polynomial(tables, "MASK_PRPG", 64)
    misr, _ = check_polynomial(tables, "MISR", 64)

    taps = list(zip(tables["PS_TAP_A"], tables["PS_TAP_B"], tables["PS_TAP_C"]))
    check(len(taps) == NUM_CHAINS and all(len(set(t)) == 3 for t in taps),
          "phase shifter: every chain takes three distinct PRPG stages")
    phase = phase_matrix(tables)
    check(np.linalg.matrix_rank(phase) == 64, "phase shifter: channel functions span all 64 stages")

    logs = channel_logs(tables, prpg, prpg_poly)
    order = (1 << 64) - 1
    ordered = sorted(logs)
    gaps = [(ordered[(i + 1) % NUM_CHAINS] - ordered[i]) % order for i in range(NUM_CHAINS)]
    separation = min(gaps)
    check(len(set(logs)) == NUM_CHAINS and separation >= MIN_SEPARATION,
          f"phase shifter: smallest channel separation 2^{separation.bit_length() - 1} "
          f"shifts, at least 2^{MIN_SEPARATION.bit_length() - 1}")

    pairs = list(zip(tables["MASK_TAP_A"], tables["MASK_TAP_B"]))
    check(len(set(pairs)) == NUM_CHAINS and all(a != b for a, b in pairs),
          "mask expansion: 256 distinct pairs of distinct stages")
    for name in ("WEIGHT_TAP_A", "WEIGHT_TAP_B", "WEIGHT_TAP_C"):
        check(len(tables[name]) == NUM_GROUPS and max(tables[name]) < 32, f"{name}: 16 stages of 32")
    check(all(len({tables["WEIGHT_TAP_A"][g], tables["WEIGHT_TAP_B"][g], tables["WEIGHT_TAP_C"][g]}) == 3
              for g in range(NUM_GROUPS)), "weighting: three distinct stages per group")
    return prpg, weight, mask_prpg, misr, phase


# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

def simulate(work, sim, seed, name, plusargs):
    out = work / f"{name}.txt"
    log = work / f"{name}.log"
    command = [str(SIM_SCRIPT), sim, str(work / f"sim_{name}"), str(DUMP_LIST), "tb_galois_dump",
               str(seed), f"+out={out}"] + plusargs
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    text = result.stdout.decode(errors="replace")
    log.write_text(text)
    clean = not any(line.startswith(("ERROR", "FATAL", "%Error")) for line in text.splitlines())
    ok = result.returncode == 0 and clean and out.is_file()
    check(ok, f"simulation {name} ran (log {log})")
    if not ok:
        return []
    return [line.split() for line in out.read_text().splitlines() if line.strip()]


def check_sequence(work, sim, seed, rng, prpg, weight, phase):
    prpg_seed = rng.getrandbits(64) | 1
    weight_seed = rng.getrandbits(32) | 1
    lines = simulate(work, sim, seed, "sequence",
                     ["+phase=sequence", "+count=300", f"+prpg_seed={prpg_seed:x}",
                      f"+weight_seed={weight_seed:x}"])
    states = [l for l in lines if l[0] == "S"]
    chains = [l for l in lines if l[0] == "C"]
    if not states:
        return
    state = to_vector(prpg_seed, 64)
    wstate = to_vector(weight_seed, 32)
    prpg_ok = weight_ok = chain_ok = True
    for (_, s_hex, w_hex), (_, c_hex) in zip(states, chains):
        prpg_ok &= int(s_hex, 16) == to_int(state)
        weight_ok &= int(w_hex, 16) == to_int(wstate)
        chain_ok &= int(c_hex, 16) == to_int(phase @ state)
        state = prpg @ state
        wstate = weight @ wstate
    check(len(states) == 300, f"sequence: {len(states)} steps dumped")
    check(prpg_ok, "sequence: RTL PRPG states equal A^t times the seed")
    check(weight_ok, "sequence: RTL weighting PRPG states equal W^t times the seed")
    check(chain_ok, "sequence: RTL chain inputs equal the phase-shifter matrix times the PRPG state")


def check_misr(work, sim, seed, misr):
    lines = simulate(work, sim, seed, "misr", ["+phase=misr", "+count=300"])
    if not lines:
        return
    state = GF2.Zeros(64)
    ok = True
    for _, data_hex, misr_hex in lines:
        data = int(data_hex, 16)
        compacted = 0
        for slice_index in range(NUM_CHAINS // 64):
            compacted ^= (data >> (64 * slice_index)) & ((1 << 64) - 1)
        state = misr @ state + to_vector(compacted, 64)
        ok &= int(misr_hex, 16) == to_int(state)
    check(len(lines) == 300 and ok, f"misr: {len(lines)} RTL signatures equal the matrix model")


def check_mask(work, sim, seed, rng, tables, mask_prpg):
    mask_seed = rng.getrandbits(64) | 1
    lines = simulate(work, sim, seed, "mask", ["+phase=mask", "+count=200", f"+mask_seed={mask_seed:x}"])
    if not lines:
        return
    state = to_vector(mask_seed, 64)
    ok = True
    masked = 0
    for _, mask_hex in lines:
        value = to_int(state)
        expected = 0
        for c in range(NUM_CHAINS):
            if (value >> tables["MASK_TAP_A"][c]) & (value >> tables["MASK_TAP_B"][c]) & 1:
                expected |= 1 << c
        ok &= int(mask_hex, 16) == expected
        masked += bin(expected).count("1")
        state = mask_prpg @ state
    fraction = masked / (len(lines) * NUM_CHAINS)
    check(len(lines) == 200 and ok, f"mask: {len(lines)} RTL masks equal the expanded mask PRPG")
    check(0.2 < fraction < 0.3, f"mask: {100 * fraction:.1f}% of chains masked")


# -----------------------------------------------------------------------------
# Cube solving
# -----------------------------------------------------------------------------

def solve(rows, values, rng):
    """One solution of rows x = values over GF(2), free variables random, or None."""
    augmented = GF2(np.hstack([np.array(rows), np.array(values).reshape(-1, 1)]))
    reduced = augmented.row_reduce().view(np.ndarray)
    width = len(rows[0])
    pivots = []
    for r in range(reduced.shape[0]):
        nonzero = np.nonzero(np.array(reduced[r, :width]))[0]
        if len(nonzero) == 0:
            if reduced[r, width] != 0:
                return None
            continue
        pivots.append((r, nonzero[0]))
    pivot_columns = {c for _, c in pivots}
    solution = [rng.getrandbits(1) if c not in pivot_columns else 0 for c in range(width)]
    for r, c in pivots:
        value = int(reduced[r, width])
        for j in range(width):
            if j not in pivot_columns and reduced[r, j]:
                value ^= solution[j]
        solution[c] = value
    return GF2(solution)


def fresh_steps(tables, weight, weight_seed, mode, patterns, length):
    """Step at which each group last took fresh data, per pattern and shift."""
    state = to_vector(weight_seed, 32)
    table = []
    for _ in range(patterns):
        last = [0] * NUM_GROUPS
        rows = []
        for s in range(length):
            value = to_int(state)
            for g in range(NUM_GROUPS):
                a = (value >> tables["WEIGHT_TAP_A"][g]) & 1
                b = (value >> tables["WEIGHT_TAP_B"][g]) & 1
                c = (value >> tables["WEIGHT_TAP_C"][g]) & 1
                fresh = {0: 1, 1: a, 2: a & b, 3: a & b & c}[mode]
                if s == 0 or fresh:
                    last[g] = s
            rows.append(list(last))
            state = weight @ state
        table.append(rows)
    return table


def check_cubes(work, sim, seed, rng, tables, prpg, weight, phase, mode):
    length = CUBE_LENGTH
    weight_seed = rng.getrandbits(32) | 1
    schedule = fresh_steps(tables, weight, weight_seed, mode, CUBES_PER_MODE, length)

    # Rows of every shift: chain c at shift t is phase[c] A^t seed
    powers = [GF2.Identity(64)]
    for _ in range(length):
        powers.append(prpg @ powers[-1])

    cubes = []
    seeds = []
    unsolved = 0
    for p in range(CUBES_PER_MODE):
        care = MAX_CARE_BITS if p % 3 == 0 else rng.randint(1, MAX_CARE_BITS)
        cells = rng.sample([(c, j) for c in range(NUM_CHAINS) for j in range(length)], care)
        cube = {cell: rng.getrandbits(1) for cell in cells}
        rows = []
        values = []
        for (c, j), v in cube.items():
            shift = length - 1 - j
            step = schedule[p][shift][c // CHAINS_PER_GROUP]
            rows.append((phase[c] @ powers[step]).tolist())
            values.append(v)
        solution = solve(rows, values, rng)
        if solution is None:
            unsolved += 1
            solution = GF2([rng.getrandbits(1) for _ in range(64)])
            cube = None
        else:
            ok = bool(np.all((GF2(np.array(rows)) @ solution) == GF2(values)))
            check(ok, f"cubes mode {mode}: pattern {p} solution satisfies its {care} equations")
        cubes.append(cube)
        seeds.append(to_int(solution))

    seed_file = work / f"seeds_mode{mode}.txt"
    seed_file.write_text("".join(f"{s:016x}\n" for s in seeds))
    lines = simulate(work, sim, seed, f"cubes_mode{mode}",
                     ["+phase=cubes", f"+count={length}", f"+seeds={seed_file}",
                      f"+weight_seed={weight_seed:x}", f"+mode={mode}"])
    loads = []
    current = []
    for line in lines:
        if line[0] == "C":
            current.append(int(line[1], 16))
        elif line[0] == "P":
            loads.append(current)
            current = []
    check(len(loads) == CUBES_PER_MODE, f"cubes mode {mode}: {len(loads)} loads dumped")

    solved = 0
    exact = 0
    for cube, shifts in zip(cubes, loads):
        if cube is None:
            continue
        solved += 1
        if all(((shifts[length - 1 - j] >> c) & 1) == v for (c, j), v in cube.items()):
            exact += 1
    # Held shifts repeat one PRPG state, so low-toggle mode encodes fewer cubes
    allowed = CUBES_PER_MODE // 10 if mode == 0 else CUBES_PER_MODE // 2
    check(unsolved <= allowed,
          f"cubes mode {mode}: {CUBES_PER_MODE - unsolved} of {CUBES_PER_MODE} cubes solved, "
          f"at most {allowed} unsolvable")
    check(solved > 0 and exact == solved,
          f"cubes mode {mode}: {exact} of {solved} solved cubes come out of the RTL chain inputs exactly")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--work", default=".", help="folder for simulations and dumps")
    parser.add_argument("--sim", default="default", help="simulator name passed to tools/sim.sh")
    parser.add_argument("--skip-sim", action="store_true", help="check the tables only")
    args = parser.parse_args()

    seed = int(os.environ.get("LHS_SEED", "1"))
    rng = random.Random(seed)
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    tables = read_tables()
    prpg, weight, mask_prpg, misr, phase = check_tables(tables)

    if not args.skip_sim:
        check_sequence(work, args.sim, seed, rng, prpg, weight, phase)
        check_misr(work, args.sim, seed, misr)
        check_mask(work, args.sim, seed, rng, tables, mask_prpg)
        check_cubes(work, args.sim, seed, rng, tables, prpg, weight, phase, 0)
        check_cubes(work, args.sim, seed, rng, tables, prpg, weight, phase, 2)

    print(f"{len(failures)} failed checks")
    if failures:
        print("FATAL: GF(2) checks failed")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
