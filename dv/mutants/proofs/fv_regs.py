#!/usr/bin/env python3
# =============================================================================
# fv_regs.py
# Writes register equality checks for a two-copy miter
# =============================================================================
"""Write an always_comb block that asserts every register of one copy equal
to the same register of the other.

LIST is a file of register names as Yosys 'select -write' gives them
(module/name), GOLD and MUTANT are the instance names in the miter, and every
further name is left out, so that the miter can check it under its own
condition. A name left out that is not in the list is an error, so a renamed
register cannot drop out of the proof unseen. With --start COND every register
that is not left out is also assumed equal in both copies while COND holds,
for registers without a reset.
"""

import sys
from pathlib import Path


def main():
    args = sys.argv[1:]
    start = None
    if args[:1] == ["--start"] and len(args) > 1:
        start = args[1]
        args = args[2:]
    if len(args) < 4:
        raise SystemExit("usage: fv_regs.py [--start COND] LIST GOLD MUTANT OUT.svh [SKIPPED...]")
    listing, gold, mutant, out = args[:4]
    skipped = set(args[4:])
    names = sorted({line.strip().split("/", 1)[-1]
                    for line in Path(listing).read_text().splitlines() if line.strip()})
    missing = skipped - set(names)
    if missing:
        raise SystemExit(f"not a register: {' '.join(sorted(missing))}")
    if not names:
        raise SystemExit("no register listed")
    lines = ["// Every register of both copies equal, as fv_regs.py wrote it", "always_comb begin"]
    for name in names:
        if name not in skipped:
            lines.append(f"  assert ({gold}.{name} == {mutant}.{name});")
    lines.append("end")
    if start:
        lines += ["", "// Equal from the start as well", "always_comb begin", f"  if ({start}) begin"]
        for name in names:
            if name not in skipped:
                lines.append(f"    assume ({gold}.{name} == {mutant}.{name});")
        lines += ["  end", "end"]
    Path(out).write_text("\n".join(lines) + "\n")
    print(f"{out}: {len(names) - len(skipped)} registers")


if __name__ == "__main__":
    main()
