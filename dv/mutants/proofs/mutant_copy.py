#!/usr/bin/env python3
# =============================================================================
# mutant_copy.py
# Writes a renamed mutant copy of RTL files for a miter
# =============================================================================
"""Write mutant_NAME.sv for every NAME.sv given, in the current folder or in
the folder given by --out.

Every module defined in the given files is renamed to mutant_NAME, also where
it is instantiated, and the row ID of the mutant table is applied to the copy
of its own file. The row's old text must still be on its line.
"""

import csv
import re
import sys
from pathlib import Path


def main():
    args = sys.argv[1:]
    out = Path(".")
    if args[:1] == ["--out"] and len(args) > 1:
        out = Path(args[1])
        args = args[2:]
    if len(args) < 3:
        raise SystemExit("usage: mutant_copy.py [--out DIR] TABLE ID FILE.sv...")
    table, mutant, files = Path(args[0]), args[1], [Path(f) for f in args[2:]]
    out.mkdir(parents=True, exist_ok=True)

    lines = [l for l in table.read_text().splitlines() if l and not l.startswith("#")]
    rows = {r["id"]: r for r in csv.DictReader(lines)}
    if mutant not in rows:
        raise SystemExit(f"no row {mutant} in {table}")
    row = rows[mutant]
    target = Path(row["file"]).name
    if target not in [f.name for f in files]:
        raise SystemExit(f"row {mutant} changes {target}, which is not given")

    texts = {f: f.read_text() for f in files}
    names = set()
    for text in texts.values():
        names.update(re.findall(r"^\s*module\s+(\w+)", text, re.MULTILINE))
    pattern = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")

    for path, text in texts.items():
        if path.name == target:
            body = text.splitlines(keepends=True)
            number = int(row["line"])
            if number > len(body) or body[number - 1].strip() != row["old"]:
                raise SystemExit(f"row {mutant}: old text not on line {number} of {target}")
            line = body[number - 1]
            indent = line[:len(line) - len(line.lstrip())]
            body[number - 1] = indent + row["new"] + "\n"
            text = "".join(body)
        (out / f"mutant_{path.name}").write_text(pattern.sub(r"mutant_\1", text))
        print(f"mutant_{path.name}")


if __name__ == "__main__":
    main()
