#!/usr/bin/env python3
# =============================================================================
# check_layout.py
# Layout sign-off figures of each laid-out block
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"missing report {path}")
    return path.read_text()


def read_pairs(path):
    pairs = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) == 2:
            pairs[words[0]] = words[1]
    return pairs


def field(table, key, path):
    if key not in table:
        raise Missing(f"no {key} in {path}")
    return table[key]


def block_figures(syn_dir, block):
    synth = syn_dir / "layout" / block / "results.txt"
    flow = syn_dir / "pnr" / block
    logs = flow / "logs" / "asap7" / block / "base"
    reports = flow / "reports" / "asap7" / block / "base"
    equiv = syn_dir / "eq" / block

    figures = {}

    # Synthesis
    synth_pairs = read_pairs(synth)
    figures["cells"] = int(field(synth_pairs, "cells", synth))
    figures["registers"] = int(field(synth_pairs, "registers", synth))
    figures["synth_s"] = float(field(synth_pairs, "seconds", synth))

    # Router
    route_path = logs / "5_2_route.json"
    route = json.loads(read_text(route_path))
    figures["drc"] = int(field(route, "detailedroute__route__drc_errors", route_path))
    figures["antenna_nets"] = int(field(route, "detailedroute__antenna__violating__nets",
                                        route_path))

    # Slack per corner and unrouted nets
    corners_path = reports / "6_corners.rpt"
    text = read_text(corners_path)
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            match = re.search(rf"^slack {corner}\s+{kind}\s+worst\s+(\S+)\s+total\s+(\S+)$",
                              text, re.M)
            if not match:
                raise Missing(f"no {kind} slack of corner {corner} in {corners_path}")
            figures[f"{kind}_{corner}"] = float(match.group(1))
            figures[f"{kind}_tns_{corner}"] = float(match.group(2))
    match = re.search(r"^nets signal (\d+) unrouted (\d+)$", text, re.M)
    if not match:
        raise Missing(f"no net count in {corners_path}")
    figures["nets"] = int(match.group(1))
    figures["unrouted"] = int(match.group(2))

    # Design rules of the finished block
    finish_path = logs / "6_report.json"
    finish = json.loads(read_text(finish_path))
    figures["layout_cells"] = int(field(finish, "finish__design__instance__count__stdcell",
                                        finish_path))
    figures["utilization"] = float(field(finish, "finish__design__instance__utilization",
                                         finish_path))
    for name in ("max_slew", "max_cap", "max_fanout"):
        figures[name] = int(field(finish, f"finish__timing__drv__{name}", finish_path))
    figures["pnr_s"] = float(read_text(flow / "pnr.time").split()[-1])

    # Equivalence, one line for each proof of the chain
    figures["equiv_exit"] = int(read_text(equiv / "exit_status").split()[0])
    figures["equiv_s"] = float(read_text(equiv / "eq.time").split()[-1])
    proofs_path = equiv / "results.txt"
    figures["proofs"] = []
    for line in read_text(proofs_path).splitlines():
        match = re.fullmatch(r"proof (\S+) exit (\d+) seconds (\d+)", line)
        if not match:
            raise Missing(f"unparsed line '{line}' in {proofs_path}")
        figures["proofs"].append((match.group(1), int(match.group(2)), int(match.group(3))))
    if not figures["proofs"]:
        raise Missing(f"no proof in {proofs_path}")
    return figures


def failures(figures):
    found = []
    if figures["unrouted"] != 0:
        found.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"] != 0:
        found.append(f"{figures['drc']} router DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_{corner}"] < 0.0:
                found.append(f"negative {kind} slack at {corner}")
    if figures["equiv_exit"] != 0:
        found.append(f"equivalence check exit {figures['equiv_exit']}")
    for name, status, _ in figures["proofs"]:
        if status != 0:
            found.append(f"equivalence proof {name} exit {status}")
    return found


def main():
    if len(sys.argv) < 3:
        print("usage: check_layout.py SYN_DIR BLOCK...")
        return 2
    syn_dir = Path(sys.argv[1])
    failed = False

    header = (f"{'Block':10} {'Cells':>8} {'Regs':>7} {'Setup WC':>9} {'Setup BC':>9} "
              f"{'Hold WC':>8} {'Hold BC':>8} {'DRC':>4} {'Unrouted':>8} {'Equiv':>5} "
              f"{'Synth s':>8} {'Layout s':>8} {'Equiv s':>8}")
    print(header)
    for block in sys.argv[2:]:
        try:
            figures = block_figures(syn_dir, block)
        except (Missing, ValueError) as error:
            print(f"{block:10} FAIL  {error}")
            failed = True
            continue
        print(f"{block:10} {figures['cells']:8d} {figures['registers']:7d} "
              f"{figures['setup_WC']:9.1f} {figures['setup_BC']:9.1f} "
              f"{figures['hold_WC']:8.1f} {figures['hold_BC']:8.1f} {figures['drc']:4d} "
              f"{figures['unrouted']:8d} {figures['equiv_exit']:5d} "
              f"{figures['synth_s']:8.0f} {figures['pnr_s']:8.0f} {figures['equiv_s']:8.0f}")
        print(f"{'':10} layout cells {figures['layout_cells']}, "
              f"utilization {100 * figures['utilization']:.1f}%, "
              f"signal nets {figures['nets']}, antenna nets {figures['antenna_nets']}, "
              f"slew {figures['max_slew']}, capacitance {figures['max_cap']}, "
              f"fan-out {figures['max_fanout']} violations")
        print(f"{'':10} proofs " + ", ".join(f"{name} exit {status} in {seconds} s"
                                            for name, status, seconds in figures["proofs"]))
        for problem in failures(figures):
            print(f"{block:10} FAIL  {problem}")
            failed = True

    print("layout check " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
