#!/usr/bin/env python3
# =============================================================================
# follow.py
# Follows mutant rows to the moved text of their lines
# =============================================================================
"""Follow each row of dv/mutants/mutants.csv to its line after an edit.

A row is followed through the history of its file: from the newest commit
in which the committed table's line number holds the row's old text, the
line is carried through the changes up to the work tree. Where that line
still holds the old text the row takes it, even if a hand edit of the table
put the row on another line with the same text. Otherwise a row whose line
number no longer holds its old text is moved to the line that does, the
nearest one to the old number where the text occurs more than once. Text
that differs only in white space (after reformatting) counts as
the same line, and the row then takes the file's spacing for both its old
and its new text. A row whose text is found nowhere is reported as gone and
left unchanged, so that it can be moved to left.csv with its reason.

Two edits keep a line whose text changed. A line removed from its file by a
commit that adds the same line to another RTL file of that commit is carried
to that file. A line whose only change is that names were replaced by names
that did not occur before, none of the old names being left in the file's
code, is renamed. In both cases the row's operator is applied again to the
line as it now reads, and the row keeps its unit, test and seed.

With --write the table is rewritten in place; otherwise the changes are
only printed.
"""

import argparse
import csv
import difflib
import io
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.csv"

sys.path.insert(0, str(HERE))
import draw  # noqa: E402

TOKEN = re.compile(r"`?[A-Za-z_]\w*|\d*'[sS]?[bdhoBDHO][0-9a-fA-FxXzZ_]+|\d+|\S")
NAME = re.compile(r"[A-Za-z_]\w*")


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


def git(*args):
    """Output of a read-only git command in the repository, or None."""
    try:
        result = subprocess.run(["git", *args], cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.DEVNULL, text=True)
    except OSError:
        return None
    return result.stdout if result.returncode == 0 else None


def committed_lines():
    """Line of each row in the committed table, by id."""
    text = git("show", "HEAD:dv/mutants/mutants.csv")
    if text is None:
        return {}
    rows = csv.DictReader(l for l in io.StringIO(text) if not l.startswith("#"))
    return {r["id"]: int(r["line"]) for r in rows}


def traced_line(row, number, lines):
    """The work-tree line that line number of the row's file has become.

    Starts at the newest commit in which that line holds the row's old text
    and follows the unchanged runs of the file up to the work tree.
    """
    commits = git("log", "--format=%H", "--", row["file"])
    for commit in (commits or "").split():
        before = git("show", f"{commit}:{row['file']}")
        if before is None:
            continue
        before = before.splitlines()
        if number > len(before) or before[number - 1].strip() != row["old"]:
            continue
        matcher = difflib.SequenceMatcher(None, before, lines, autojunk=False)
        for tag, lo, hi, to, _ in matcher.get_opcodes():
            if tag == "equal" and lo <= number - 1 < hi:
                return to + number - lo
        return None
    return None


# =============================================================================
# Carried and renamed lines
# =============================================================================

def code_names(lines):
    """Every name in the code of lines, comments left out."""
    return set(NAME.findall("\n".join(draw.strip_comments(lines))))


def is_rename(old, new, new_names):
    """True when new is old with names replaced, none of them left in new_names."""
    old_tokens = TOKEN.findall(draw.strip_comments([old])[0])
    new_tokens = TOKEN.findall(draw.strip_comments([new])[0])
    if len(old_tokens) != len(new_tokens) or old_tokens == new_tokens:
        return False
    pairs = {}
    for was, now in zip(old_tokens, new_tokens):
        if was == now:
            continue
        if not (NAME.fullmatch(was) and NAME.fullmatch(now)) or was in new_names:
            return False
        if pairs.setdefault(was, now) != now:
            return False
    return True


def mapped_line(before, after, number):
    """The line of after that line number of before has become, or None."""
    matcher = difflib.SequenceMatcher(None, [l.strip() for l in before],
                                      [l.strip() for l in after], autojunk=False)
    names = None
    for tag, lo, hi, to, top in matcher.get_opcodes():
        if not lo <= number - 1 < hi:
            continue
        if tag == "equal":
            return to + number - lo
        if tag != "replace":
            return None
        names = code_names(after)
        text = before[number - 1].strip()
        found = [n for n in range(to, top) if is_rename(text, after[n].strip(), names)]
        offset = to + number - 1 - lo
        if offset in found:
            return offset + 1
        return found[0] + 1 if len(found) == 1 else None
    return None


def show(commit, name):
    text = git("show", f"{commit}:{name}")
    return None if text is None else text.splitlines()


def carried_line(row, number):
    """(file, line) in the work tree that the row's line has become, or None.

    Starts at the newest commit in which line number of the row's file holds
    the old text and follows it commit by commit, into another RTL file of the
    commit that removed it where that file holds the same line.
    """
    name = row["file"]
    start = None
    for commit in (git("log", "--format=%H", "--", name) or "").split():
        before = show(commit, name)
        if before and number <= len(before) and before[number - 1].strip() == row["old"]:
            start = commit
            break
    if start is None:
        return None

    while True:
        later = (git("log", "--reverse", "--format=%H", f"{start}..HEAD", "--", name)
                 or "").split()
        if not later:
            break
        commit = later[0]
        after = show(commit, name) or []
        moved = mapped_line(before, after, number)
        if moved is None:
            changed = (git("diff-tree", "--no-commit-id", "--name-only", "-r", commit)
                       or "").split()
            for other in changed:
                if other == name or not other.startswith("rtl/") or not other.endswith(".sv"):
                    continue
                other_after = show(commit, other) or []
                moved = mapped_line(before, other_after, number)
                if moved is not None:
                    name, after = other, other_after
                    break
            if moved is None:
                return None
        before, number, start = after, moved, commit

    path = ROOT / name
    if not path.exists():
        return None
    moved = mapped_line(before, path.read_text().splitlines(), number)
    return None if moved is None else (name, moved)


def reapplied(row, name, number):
    """The row on line number of file name, its operator applied again."""
    path = ROOT / name
    source = path.read_text().splitlines()
    operators = {op_name: function for op_name, _, function in draw.OPERATORS}
    for line, code, kind, start, _, first in draw.scan_file(path):
        if line != number:
            continue
        new_code = operators[row["operator"]](code, start, kind, first)
        if new_code is None or new_code == code:
            return None
        original = source[number - 1]
        return dict(row, file=name, line=str(number), old=original.strip(),
                    new=(new_code + original[len(code):]).strip())
    return None


def follow(row, committed=None):
    """Returns (status, row) with status kept, moved, respaced, carried,
    renamed or gone."""
    path = ROOT / row["file"]
    lines = path.read_text().splitlines() if path.exists() else []
    number = int(row["line"])

    # A line removed or rewritten by a commit is followed through the history
    exact = [i + 1 for i, l in enumerate(lines) if l.strip() == row["old"]]
    if exact != [number]:
        carried = carried_line(row, committed or number)
        if carried is not None and carried[0] != row["file"]:
            changed = reapplied(row, *carried)
            if changed is not None:
                return "carried", changed
        elif carried is not None and carried[1] not in exact:
            changed = reapplied(row, *carried)
            if changed is not None:
                return "renamed", changed
    if not path.exists():
        return "gone", row

    # A line that occurs more than once is taken from the history first
    if len(exact) > 1 or number > len(lines) or lines[number - 1].strip() != row["old"]:
        traced = traced_line(row, committed or number, lines)
        if traced in exact:
            if traced == number:
                return "kept", row
            return "moved", dict(row, line=str(traced))

    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return "kept", row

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

    committed = committed_lines()
    result = []
    gone = 0
    for row in rows:
        status, new_row = follow(row, committed.get(row["id"]))
        if status != "kept":
            where = new_row["line"] if new_row["file"] == row["file"] else \
                f"{new_row['file']}:{new_row['line']}"
            print(f"{status:9} {row['id']}  {row['file']}:{row['line']} -> {where}")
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
