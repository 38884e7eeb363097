#!/usr/bin/env python3
# =============================================================================
# lhs_tables_gen.py
# Generates the datapath constant tables package
# =============================================================================
"""Write lhs_tables_pkg.sv, or the file named on the command line.

Every register is a ring of N stages, s'[i] = s[(i+1) mod N], in which a few
stages also take the XOR of one other stage. Rings are drawn with a fixed
random seed until the characteristic polynomial is primitive.
"""

import random
import sys
from pathlib import Path

SEED = 0x4C485354

# Prime factors of 2^n - 1 for the register widths in use
FACTORS = {
    32: [3, 5, 17, 257, 65537],
    64: [3, 5, 17, 257, 641, 65537, 6700417],
}

NUM_CHAINS = 256
NUM_GROUPS = 16
PS_TAPS = 3
SEPARATION_WINDOW = 2048


# -----------------------------------------------------------------------------
# GF(2) polynomial arithmetic on integers (bit k = coefficient of x^k)
# -----------------------------------------------------------------------------

def poly_mulmod(a, b, mod, degree):
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if (a >> degree) & 1:
            a ^= mod
    return result


def poly_powmod(base, exponent, mod, degree):
    result = 1
    while exponent:
        if exponent & 1:
            result = poly_mulmod(result, base, mod, degree)
        base = poly_mulmod(base, base, mod, degree)
        exponent >>= 1
    return result


def is_primitive(poly, degree):
    if not poly & 1:
        return False
    order = (1 << degree) - 1
    if poly_powmod(2, order, poly, degree) != 1:
        return False
    return all(poly_powmod(2, order // q, poly, degree) != 1 for q in FACTORS[degree])


def berlekamp_massey(bits):
    """Connection polynomial of a binary sequence, as an integer."""
    c, b = 1, 1
    length, shift = 0, 1
    for n, bit in enumerate(bits):
        d = bit
        for i in range(1, length + 1):
            d ^= ((c >> i) & 1) & bits[n - i]
        if d:
            t = c
            c ^= b << shift
            if 2 * length <= n:
                length = n + 1 - length
                b = t
                shift = 1
            else:
                shift += 1
        else:
            shift += 1
    return c, length


def reciprocal(poly, degree):
    return int(format(poly, f"0{degree + 1}b")[::-1], 2)


# -----------------------------------------------------------------------------
# Ring structures
# -----------------------------------------------------------------------------

def ring_step(state, width, inj):
    nxt = ((state >> 1) | ((state & 1) << (width - 1)))
    for dst, src in inj.items():
        nxt ^= ((state >> src) & 1) << dst
    return nxt


def ring_row_step(row, width, inj):
    """Row vector v -> v A, so that (v A) s = v (A s)."""
    nxt = ((row << 1) | (row >> (width - 1))) & ((1 << width) - 1)
    for dst, src in inj.items():
        nxt ^= ((row >> dst) & 1) << src
    return nxt


def ring_charpoly(width, inj):
    state = 1
    bits = []
    for _ in range(4 * width):
        bits.append(state & 1)
        state = ring_step(state, width, inj)
    conn, length = berlekamp_massey(bits)
    if length != width:
        return None
    return reciprocal(conn, width)


def find_ring(rng, width, count):
    while True:
        dsts = sorted(rng.sample(range(width), count))
        srcs = rng.sample(range(width), count)
        inj = dict(zip(dsts, srcs))
        if any(s in (d, (d + 1) % width) for d, s in inj.items()):
            continue
        # spread the feedback across the ring
        if any((s - d) % width < width // 8 for d, s in inj.items()):
            continue
        poly = ring_charpoly(width, inj)
        if poly is not None and is_primitive(poly, width):
            return inj, poly


# -----------------------------------------------------------------------------
# Phase shifter and mask expansion
# -----------------------------------------------------------------------------

def balanced_tuples(rng, width, count, size):
    """Distinct tuples of distinct stages, every stage used equally often."""
    usage = [0] * width
    tuples = []
    seen = set()
    while len(tuples) < count:
        order = sorted(range(width), key=lambda b: (usage[b], rng.random()))
        pick = tuple(sorted(order[:size]))
        if pick in seen:
            pick = tuple(sorted(rng.sample(order[:size + 4], size)))
            if pick in seen:
                continue
        seen.add(pick)
        tuples.append(pick)
        for b in pick:
            usage[b] += 1
    return tuples


def window_rows(width, inj, tap):
    row = 0
    for bit in tap:
        row |= 1 << bit
    rows = []
    for _ in range(SEPARATION_WINDOW):
        rows.append(row)
        row = ring_row_step(row, width, inj)
    return rows


def find_phase_shifter(rng, width, inj):
    """Balanced tap triples whose channels are at least the window apart.

    Candidates are taken greedily, least-used stages first, and each is kept
    only when none of its next SEPARATION_WINDOW rows meets a row of a chain
    already placed.
    """
    usage = [0] * width
    taken = set()
    taps = []
    while len(taps) < NUM_CHAINS:
        order = sorted(range(width), key=lambda b: (usage[b], rng.random()))
        pick = tuple(sorted(rng.sample(order[:PS_TAPS + 3], PS_TAPS)))
        rows = window_rows(width, inj, pick)
        if taken.intersection(rows):
            continue
        taken.update(rows)
        taps.append(pick)
        for b in pick:
            usage[b] += 1
    return taps


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------

def sv_int_array(name, values, per_line=16, comment=None):
    lines = []
    if comment:
        lines.append(f"  // {comment}")
    lines.append(f"  localparam int unsigned {name} [{len(values)}] = '{{")
    rows = [values[i:i + per_line] for i in range(0, len(values), per_line)]
    for index, row in enumerate(rows):
        text = ", ".join(f"{v:2d}" for v in row)
        tail = "," if index < len(rows) - 1 else ""
        lines.append(f"    {text}{tail}")
    lines.append("  };")
    return lines


def ring_block(prefix, width, inj, poly, title):
    mask = 0
    srcs = [0] * width
    for dst, src in inj.items():
        mask |= 1 << dst
        srcs[dst] = src
    hex_digits = (width + 1 + 3) // 4
    lines = [
        "  // " + "=" * 75,
        f"  // {title}",
        "  // " + "=" * 75,
        "",
        f"  localparam logic [{width}:0]   {prefix}_POLY     = {width + 1}'h{poly:0{hex_digits}x};",
        f"  localparam logic [{width - 1}:0]   {prefix}_INJ_MASK = {width}'h{mask:0{width // 4}x};",
        "",
    ]
    lines += sv_int_array(f"{prefix}_INJ_SRC", srcs, comment="Injected source stage, used where INJ_MASK is set")
    lines.append("")
    return lines


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(__file__).with_name("lhs_tables_pkg.sv")
    rng = random.Random(SEED)

    prpg_inj, prpg_poly = find_ring(rng, 64, 4)
    weight_inj, weight_poly = find_ring(rng, 32, 3)
    mprpg_inj, mprpg_poly = find_ring(rng, 64, 4)
    misr_inj, misr_poly = find_ring(rng, 64, 4)

    ps_taps = find_phase_shifter(rng, 64, prpg_inj)
    mask_taps = balanced_tuples(rng, 64, NUM_CHAINS, 2)

    weight_a = list(range(NUM_GROUPS))
    weight_b = [g + NUM_GROUPS for g in range(NUM_GROUPS)]
    weight_c = [(g + 5) % NUM_GROUPS for g in range(NUM_GROUPS)]

    rule = "// " + "=" * 77
    lines = [
        rule,
        "// lhs_tables_pkg.sv",
        "// Datapath constant tables, generated by lhs_tables_gen.py",
        rule,
        "",
        "package lhs_tables_pkg;",
        "",
    ]
    lines += ring_block("PRPG", 64, prpg_inj, prpg_poly, "Stimulus PRPG, ring generator")
    lines += ring_block("WEIGHT", 32, weight_inj, weight_poly, "Weighting PRPG, ring generator")
    lines += ring_block("MASK_PRPG", 64, mprpg_inj, mprpg_poly, "Mask PRPG, ring generator")
    lines += ring_block("MISR", 64, misr_inj, misr_poly, "MISR, ring structure")

    lines += ["  // " + "=" * 75, "  // Phase shifter, three PRPG stages per chain", "  // " + "=" * 75, ""]
    for k, name in enumerate(("PS_TAP_A", "PS_TAP_B", "PS_TAP_C")):
        lines += sv_int_array(name, [t[k] for t in ps_taps])
        lines.append("")

    lines += ["  // " + "=" * 75, "  // Low-toggle weighting bits per group", "  // " + "=" * 75, ""]
    lines += sv_int_array("WEIGHT_TAP_A", weight_a)
    lines += sv_int_array("WEIGHT_TAP_B", weight_b)
    lines += sv_int_array("WEIGHT_TAP_C", weight_c)
    lines.append("")

    lines += ["  // " + "=" * 75, "  // Mask expansion, two mask PRPG stages per chain", "  // " + "=" * 75, ""]
    for k, name in enumerate(("MASK_TAP_A", "MASK_TAP_B")):
        lines += sv_int_array(name, [t[k] for t in mask_taps])
        lines.append("")

    lines.append("endpackage")
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
