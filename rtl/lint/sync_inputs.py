#!/usr/bin/env python3
# =============================================================================
# sync_inputs.py
# Refuses logic in front of a synchronizer input
# =============================================================================

import argparse
import json
import os
import subprocess
import sys

SCRIPT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "sync_inputs.ys")

# Checked input of each synchronizer wrapper
SYNC_INPUTS = {
    "lhs_sync": "d_i",
    "lhs_reset_sync": "rst_ni",
}

# Word-level flop cells as the reader and the optimizer leave them
FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
    "$sdffce", "$dffsr", "$dffsre", "$ff",
}


def base_type(cell_type):
    return cell_type.split("$")[0] if not cell_type.startswith("$") else cell_type


def run_yosys(args, json_path):
    read = ["read_slang -D SYNTHESIS --keep-hierarchy --top", args.top]
    for file_list in args.file_list:
        read += ["-F", file_list]
    command = [
        os.environ.get("YOSYS", "yosys"), "-q", "-l", os.path.join(args.out, "yosys.log"),
        "-p", " ".join(read),
        "-p", "script " + SCRIPT,
        "-p", "write_json -selected " + json_path,
    ]
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
    except OSError as error:
        sys.exit(f"sync check: cannot run {command[0]}: {error}")
    if result.returncode != 0:
        sys.stdout.write(result.stdout)
        sys.exit(f"sync check: {command[0]} failed, see {args.out}/yosys.log")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", action="append", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    json_path = os.path.join(args.out, "sync_inputs.json")
    if os.path.exists(json_path):
        os.remove(json_path)
    run_yosys(args, json_path)

    with open(json_path) as handle:
        module = json.load(handle)["modules"].get(args.top)
    if module is None:
        sys.exit(f"sync check: {args.top} is missing from the netlist")

    # Drivers of every net
    allowed = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                allowed[bit] = f"input {name}"

    drivers = {}
    for name, cell in module["cells"].items():
        kind = base_type(cell["type"])
        for port, direction in cell.get("port_directions", {}).items():
            if direction != "output":
                continue
            for bit in cell["connections"][port]:
                drivers[bit] = (name, kind, cell.get("attributes", {}).get("src", "?"))

    nets = {}
    for name, net in module["netnames"].items():
        if not net.get("hide_name"):
            for bit in net["bits"]:
                nets.setdefault(bit, name)

    # Every input bit from a flop, a synchronizer, a port or a constant
    checked = 0
    faults = set()
    for name, cell in module["cells"].items():
        kind = base_type(cell["type"])
        if kind not in SYNC_INPUTS:
            continue
        checked += 1
        port = SYNC_INPUTS[kind]
        for bit in cell["connections"].get(port, []):
            if isinstance(bit, str) or bit in allowed:
                continue
            if bit not in drivers:
                faults.add(f"{name}.{port} has an undriven bit (net {nets.get(bit, '?')})")
                continue
            # A wrapper output counts as a flop. The reset synchronizer's
            # test-mode bypass is static in operation.
            driver, driver_kind, source = drivers[bit]
            if driver_kind in FLOP_TYPES or driver_kind in SYNC_INPUTS:
                continue
            faults.add(f"{name}.{port} is driven by {driver_kind} at {source} "
                       f"(net {nets.get(bit, '?')}), not by a flop")

    if checked == 0:
        sys.exit(f"sync check: no synchronizer found in {args.top}")
    for fault in sorted(faults):
        print(f"sync input: {args.top}: {fault}")
    print(f"{checked} synchronizers checked in {args.top}, {len(faults)} faults")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
