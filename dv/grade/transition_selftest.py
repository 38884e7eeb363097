#!/usr/bin/env python3
# =============================================================================
# transition_selftest.py
# Transition fault simulation on a hand-checked circuit
# =============================================================================
"""Grades a five-gate circuit under LOC and LOS patterns and compares the
frames and first detections with values worked out by hand."""

import argparse
import sys
import traceback
from pathlib import Path

import numpy as np

import scan_faults
from scan_faults import DirectSim, FaultSim, GradingError, ScanChains, check, require

# y = n1 | q1, q0 <= b ^ q1, q1 <= n1 = a & q0
NETLIST = r"""
module tiny(clk, rst_n, a, b, y);
  input clk;
  input rst_n;
  input a;
  input b;
  output y;
  wire q0;
  wire q1;
  wire n1;
  wire n2;
  \$_AND_ g1 (.A(a), .B(q0), .Y(n1));
  \$_XOR_ g2 (.A(b), .B(q1), .Y(n2));
  \$_OR_ g3 (.A(n1), .B(q1), .Y(y));
  \$_DFF_PN0_ f0 (.C(clk), .D(n2), .Q(q0), .R(rst_n));
  \$_DFF_PN0_ f1 (.C(clk), .D(n1), .Q(q1), .R(rst_n));
endmodule
"""

HELD = {"clk": 0, "rst_n": 1}
CHAINS = 2

# Chain inputs as [pattern][shift][chain]. Chain 0 holds a, b and chain 1
# holds q0, q1, position 0 first.
INPUTS = [[[1, 0], [1, 1]],
          [[0, 1], [1, 0]],
          [[0, 1], [0, 1]]]

# Sites are named by driver, and fanout branches by fork and reader: f0 is
# q0, f1 the q1 stem, g1 the n1 stem, g2 is n2 and g3 is y
SITES = {"a", "b", "f0", "f1", "q1>g2", "q1>g3", "g1", "n1>f1", "n1>g3", "g2", "g3"}

# Cells a, b, q0, q1 in the first frame of each pattern. LOS takes b from a
# and q1 from the q0 capture of the pattern before, or the flush (0) first.
FIRST_FRAME = {
    "LOC": [(1, 1, 1, 0), (1, 0, 0, 1), (0, 0, 1, 1)],
    "LOS": [(1, 0, 0, 0), (0, 1, 1, 1), (0, 1, 1, 1)],
}

# First detecting pattern by (site, initial value): 0 slow to rise, 1 slow to fall
EXPECTED = {
    "LOC": {("f1", 0): 0, ("q1>g2", 0): 0, ("g2", 1): 0,
            ("f0", 0): 1, ("f1", 1): 1, ("q1>g2", 1): 1, ("g1", 0): 1, ("n1>f1", 0): 1, ("n1>g3", 0): 1,
            ("q1>g3", 1): 2, ("g3", 1): 2},
    "LOS": {("b", 0): 0, ("f0", 0): 0, ("g1", 0): 0, ("n1>f1", 0): 0, ("n1>g3", 0): 0, ("g2", 0): 0,
            ("g3", 0): 0,
            ("b", 1): 1, ("f0", 1): 1},
}


def run():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default=".", help="folder for the netlist")
    args = parser.parse_args()
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    path = work / "selftest_tiny.v"
    path.write_text(NETLIST)

    circuit = scan_faults.load_netlist(path, HELD)
    scan = ScanChains(circuit, HELD, CHAINS)
    names = [circuit.s_nodes[i].name for i in scan.cells]
    require(names == ["a", "b", "f0", "f1"] and scan.length == 2,
            f"self-test: scan cells {names} in chains of {scan.length}")

    inputs = np.array(INPUTS, dtype=np.uint8)
    patterns = inputs.shape[0]
    sim = FaultSim(circuit, patterns)
    faults, weights = scan_faults.collapse(circuit, sim.ops, through_gates=False)
    sites = {scan_faults.site_name(circuit, line) for line, _ in faults}
    require(sites == SITES and sum(weights) == 2 * len(SITES),
            f"self-test: fault sites {sorted(sites)}")
    direct = DirectSim(circuit, patterns)

    for launch in ("LOC", "LOS"):
        first, second = scan_faults.launch_loads(sim, scan, inputs, launch)
        frame = [tuple(int(first[i][n]) for i in scan.cells) for n in range(patterns)]
        check(frame == FIRST_FRAME[launch], f"self-test {launch}: first frame {frame}")

        sim.frames(first, second)
        found = {}
        for line, value in faults:
            at = sim.first_detection(line, value)
            if at >= 0:
                found[(scan_faults.site_name(circuit, line), value)] = at
        expected = EXPECTED[launch]
        wrong = sorted(set(found.items()) ^ set(expected.items()))
        check(not wrong, f"self-test {launch}: {len(found)} of {2 * len(SITES)} transition faults detected, "
                         f"first patterns as worked by hand ({wrong or 'no difference'})")

        direct.prepare(*direct.frames(scan, inputs, launch))
        differ = [scan_faults.site_name(circuit, line) for line, value in faults
                  if not np.array_equal(sim.detection_bits(line, value), direct.detections(line, value))]
        check(not differ, f"self-test {launch}: direct two-frame simulation agrees on every fault "
                          f"({', '.join(differ) or 'no difference'})")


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
        check(False, f"self-test ran to the end ({type(error).__name__}: {error})")
    print(f"{len(scan_faults.failures)} failed checks")
    return 1 if scan_faults.failures else 0


if __name__ == "__main__":
    sys.exit(main())
