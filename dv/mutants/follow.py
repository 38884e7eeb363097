#!/usr/bin/env python3
# =============================================================================
# follow.py
# Follows mutant rows to the moved text of their lines
# =============================================================================
"""Follow each row of dv/mutants/mutants.csv to its line after an edit.

A row whose line number no longer holds its old text is moved to the line
that does, the nearest one to the old number where the text occurs more than
once. Text that differs only in white space (after reformatting) counts as
the same line, and the row then takes the file's spacing for both its old
and its new text. A row whose text is found nowhere is reported as gone and
left unchanged, so that it can be moved to left.csv with its reason.

With --write the table is rewritten in place; otherwise the changes are
only printed.
"""

import argparse
import csv
import io
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"


def squeeze(text):
    return " ".join(text.split())


def squeezed_map(text):
    """The squeezed text and, for each of its characters, the index in text."""
    out = []
    where = []
    run_start = None
    for index, char in enumerate(text.strip()):
        if char.isspace():
            if run_start is None:
                run_start = index
            continue
        if run_start is not None and out:
            out.append(" ")
            where.append(run_start)
        run_start = None
        out.append(char)
        where.append(index)
    lead = len(text) - len(text.lstrip())
    return "".join(out), [i + lead for i in where]


def respaced_new(line, old, new):
    """Applies the change from old to new to line, which squeezes to old."""
    old_sq = squeeze(old)
    new_sq = squeeze(new)
    prefix = 0
    while prefix < min(len(old_sq), len(new_sq)) and old_sq[prefix] == new_sq[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old_sq), len(new_sq)) - prefix
           and old_sq[-1 - suffix] == new_sq[-1 - suffix]):
        suffix += 1
    text = line.strip()
    _, where = squeezed_map(text)
    start = where[prefix] if prefix < len(where) else len(text)
    stop_index = len(old_sq) - suffix
    stop = where[stop_index] if stop_index < len(where) else len(text)
    return text[:start] + new_sq[prefix:len(new_sq) - suffix] + text[stop:]


def follow(row):
    """Returns (status, row) with status kept, moved, respaced or gone."""
    path = ROOT / row["file"]
    if not path.exists():
        return "gone", row
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return "kept", row

    exact = [i + 1 for i, l in enumerate(lines) if l.strip() == row["old"]]
    if exact:
        best = min(exact, key=lambda n: abs(n - number))
        return "moved", dict(row, line=str(best))

    loose = [i + 1 for i, l in enumerate(lines) if squeeze(l) == squeeze(row["old"])]
    if loose:
        best = min(loose, key=lambda n: abs(n - number))
        text = lines[best - 1]
        changed = dict(row, line=str(best), old=text.strip(),
                       new=respaced_new(text, row["old"], row["new"]))
        return "respaced", changed
    return "gone", row


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--write", action="store_true", help="rewrite mutants.csv")
    args = parser.parse_args()

    raw = TABLE.read_text().splitlines(keepends=True)
    header = [l for l in raw if l.startswith("#")]
    rows = list(csv.DictReader([l for l in raw if not l.startswith("#")]))
    fields = list(rows[0].keys())

    result = []
    gone = 0
    for row in rows:
        status, new_row = follow(row)
        if status != "kept":
            print(f"{status:9} {row['id']}  {row['file']}:{row['line']} -> {new_row['line']}")
        gone += status == "gone"
        result.append(new_row)

    if args.write:
        buffer = io.StringIO()
        writer = csv.DictWriter(buffer, fieldnames=fields, lineterminator="\n")
        writer.writeheader()
        writer.writerows(result)
        TABLE.write_text("".join(header) + buffer.getvalue())
    print(f"{gone} rows gone")
    return 0


if __name__ == "__main__":
    sys.exit(main())
