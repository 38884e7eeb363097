#!/usr/bin/env python3
# =============================================================================
# unit_counts.py
# Cells and registers per unit from a synthesis log
# =============================================================================

# Reads the cell usage that tools/synth.tcl prints for a run with kept units
# and sums the cells, registers and area of each module over its variants
# (m$1, m__hash), leaving out the cells of the units below it.

import collections
import re
import sys

SECTION = re.compile(r"^=== (\S+) ===$")
ROW = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
REGISTER = re.compile(r"^(DFF|DHL|DLL|SDF)")


def main():
    if len(sys.argv) != 2:
        print("usage: unit_counts.py SYNTH_LOG")
        return 2
    cells = collections.Counter()
    registers = collections.Counter()
    area = collections.Counter()
    places = collections.Counter()
    module = None
    with open(sys.argv[1]) as log:
        for line in log:
            match = SECTION.match(line.rstrip("\n"))
            if match:
                name = match.group(1)
                module = None if name == "design" else re.sub(r"(\$\d+|__[0-9a-f]+)$", "", name)
                if module:
                    places[module] += 1
                continue
            if line.startswith("=== "):
                module = None
                continue
            match = ROW.match(line.rstrip("\n"))
            if module and match:
                count, cell_area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
                if cell == "cells":
                    cells[module] += count
                    area[module] += cell_area
                elif REGISTER.match(cell):
                    registers[module] += count
    if not cells:
        print("no cell usage by module in the log")
        return 1
    print(f"{'Unit':18} {'Places':>6} {'Cells':>8} {'Registers':>9} {'Area um2':>10}")
    for name in sorted(cells, key=lambda unit: -cells[unit]):
        print(f"{name:18} {places[name]:6d} {cells[name]:8d} {registers[name]:9d} "
              f"{area[name]:10.1f}")
    print(f"{'total':18} {'':6} {sum(cells.values()):8d} {sum(registers.values()):9d} "
          f"{sum(area.values()):10.1f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
