#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draws the one-line RTL mutants for the campaign
# =============================================================================
"""Draw one-line RTL faults for dv/mutants/mutants.csv.

Candidate lines of each class are ordered by shuf from a committed random
source, or from digests chained from --seed, and the first lines within the
per-file limits are taken.
"""

import argparse
import csv
import fnmatch
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.csv"
LEFT = HERE / "left.csv"
RANDOM_SOURCE = HERE / "random_source.txt"

FOLDERS = ["rtl/common", "rtl/core", "rtl/eng"]
EXCLUDED = {"lhs_pkg.sv", "lhs_tables_pkg.sv"}

PER_CLASS = 15
PER_FILE = 4

# =============================================================================
# Units and the test of each
# =============================================================================

# File stem prefix, unit, test (a name from a tests.list) and seed. The first
# matching prefix wins.
UNITS = [
    ("lhs_link_fifo", "common", "link_fifo", 5),
    ("lhs_link_resync", "common", "link_fifo", 5),
    ("lhs_reset_sync", "common", "reset_sync", 1),
    ("lhs_hs_sync", "common", "hs_sync", 1),
    ("lhs_sync", "common", "sync", 1),
    ("lhs_ram_sp", "common", "ram_sp", 1),
    ("lhs_clk_gate", "common", "clk_gate", 1),
    ("lhs_cmd_queue", "regs", "regs_random", 1),
    ("lhs_regs", "regs", "regs_random", 1),
    ("lhs_tap", "tap", "tap_reg_access", 1),
    ("lhs_pwr_price", "pwr", "pwr_random", 1),
    ("lhs_pwr", "pwr", "pwr_random", 1),
    ("lhs_sched", "sched", "sched_groups", 1),
    ("lhs_dma", "dma", "dma_basic", 1),
    ("lhs_log", "log", "log_basic", 1),
    ("lhs_sess_rec", "sess", "sess_mem_random", 1),
    ("lhs_sess_rules", "sess", "sess_mem_random", 1),
    ("lhs_sess_cred", "sess", "sess_random", 1),
    ("lhs_sess", "sess", "sess_random", 1),
    ("lhs_core", "top", "top_multi_random", 1),
    ("lhs_iso", "eng", "eng_iso", 1),
    ("lhs_seed_ring", "stim", "stim", 1),
    ("lhs_stim", "stim", "stim", 1),
    ("lhs_resp", "resp", "resp", 1),
    ("lhs_sig_buf", "resp", "resp", 1),
    ("lhs_occ", "eng", "eng_basic", 1),
    ("lhs_mbist", "mbist", "mbist_random", 1),
    ("lhs_bira", "bira", "bira_random", 1),
    ("lhs_mem_port", "eng", "eng_mem", 1),
    ("lhs_eng_conf", "eng", "eng_mem", 1),
    ("lhs_eng_record", "eng", "eng_mem", 1),
    ("lhs_eng", "eng", "eng_basic", 1),
]

# =============================================================================
# Line classes
# =============================================================================

# A line is control when it is part of an if or case condition, or when the
# signal it assigns has one of these words between its underscores. Every
# other logic line is datapath.
CONTROL_WORDS = {
    "state", "valid", "ready", "req", "ack", "en", "enable", "count", "cnt",
    "ptr", "full", "empty", "busy", "done", "start", "stop", "go", "grant",
    "pending", "wait", "timeout", "pause", "abort", "push", "pop", "alloc",
    "remove", "live", "idle", "last", "hold", "up", "phase", "settle",
}

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "longint",
    "shortint", "localparam", "parameter", "typedef", "input", "output",
    "inout", "genvar", "import", "export", "package", "endpackage",
    "interface", "endinterface", "struct", "enum", "union", "var", "tri",
}

SKIP_WORDS = {
    "always_ff", "always_comb", "always_latch", "always", "initial", "final",
    "begin", "end", "else", "endcase", "endmodule", "endfunction", "endtask",
    "generate", "endgenerate", "default",
}

IDENT = r"[A-Za-z_]\w*"


def strip_comments(lines):
    """Return the code of each line with comments blanked out."""
    code = []
    in_block = False
    for line in lines:
        out = []
        i = 0
        in_string = False
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    i = end + 2
                    in_block = False
                continue
            char = line[i]
            if char == '"':
                in_string = not in_string
            if not in_string and line.startswith("//", i):
                break
            if not in_string and line.startswith("/*", i):
                in_block = True
                i += 2
                continue
            out.append(char)
            i += 1
        code.append("".join(out).rstrip())
    return code


def depth_change(text):
    return text.count("(") + text.count("{") - text.count(")") - text.count("}")


def first_word(text):
    match = re.match(r"\s*(`?\w+)", text)
    return match.group(1) if match else ""


def is_instance(text):
    words = re.match(r"\s*(" + IDENT + r")\s*(#\s*\(|" + IDENT + r"\s*\(|$)", text)
    return bool(words) and words.group(1) not in DECL_WORDS | SKIP_WORDS | {
        "if", "case", "unique", "priority", "for", "assign", "return", "module",
        "function", "task", "unique0"}


def only_begin_end(text):
    words = re.sub(r":\s*\w+", "", text)
    words = re.sub(r"[\s;]", " ", words).split()
    return bool(words) and all(w in SKIP_WORDS or w.endswith(":") for w in words)


def split_label(text):
    """Split a leading case label (ISO_IDLE:, 4'd3:) from the statement."""
    match = re.match(r"(\s*[\w'., ]+?:)(?!:)(\s*)(.*)$", text)
    if match and not re.search(r"[=?]", match.group(1)):
        return match.group(1) + match.group(2), match.group(3)
    return "", text


def find_assignment(text):
    """Index just past the assignment operator at paren depth 0, or -1."""
    depth = 0
    i = 0
    while i < len(text):
        char = text[i]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            before = text[i - 1] if i else ""
            after = text[i + 1] if i + 1 < len(text) else ""
            if after == "=" or before in "=!>":
                i += 2
                continue
            return i + 1
        i += 1
    return -1


def target_name(text):
    match = re.match(r"\s*(?:assign\s+)?\{?\s*(" + IDENT + r")", text)
    return match.group(1) if match else ""


def control_name(name):
    words = [w for w in re.split(r"[_\d]+", name.lower()) if w]
    return any(w in CONTROL_WORDS or any(len(c) >= 4 and w.startswith(c) for c in CONTROL_WORDS)
               for w in words)


def scan_file(path):
    """Yield (line number, code, kind, region start, target) for logic lines.

    kind is "cond" for if and case conditions and "stmt" for assignments;
    the region start is the column where operators may act.
    """
    lines = path.read_text().splitlines()
    code = strip_comments(lines)
    state = None
    depth = 0
    target = ""
    ifdef_skip = 0
    for number, text in enumerate(code, 1):
        stripped = text.strip()
        if not stripped:
            continue

        # Simulation-only blocks
        if re.match(r"`(ifndef|ifdef)\s+SYNTHESIS", stripped) or ifdef_skip:
            if stripped.startswith(("`ifdef", "`ifndef")):
                ifdef_skip += 1
            elif stripped.startswith("`endif"):
                ifdef_skip -= 1
            continue

        if state is None:
            word = first_word(stripped)
            depth = 0
            if word.startswith("`"):
                state = "macro"
            elif word == "module":
                state = "header"
            elif word in ("function", "task"):
                state = "decl"
            elif word in DECL_WORDS:
                state = "decl"
            elif stripped.startswith(".") or stripped.startswith(")"):
                state = "inst"
            elif word == "assign":
                state = "stmt"
                target = target_name(stripped)
                start = find_assignment(text)
            elif word == "for":
                state = "loop"
            elif re.match(r"(end\s+)?(else\s+)?if\b", stripped) or \
                    re.match(r"(unique|priority|unique0)?\s*case[zx]?\b", stripped):
                state = "cond"
                start = text.index("(") if "(" in text else len(text)
            elif only_begin_end(stripped):
                continue
            elif word == "return":
                state = "stmt"
                target = ""
                start = text.index("return") + len("return")
            elif re.match(IDENT + r"(\s*\[[^\]]*\])*\s+" + IDENT + r"\s*(\[[^\]]*\]\s*)*[;,=]",
                          stripped) and find_assignment(stripped) != stripped.find("=") + 1 \
                    or re.match(IDENT + r"(::\w+)?(\s*\[[^\]]*\])*\s+" + IDENT + r"\s*(\[[^\]]*\]\s*)*;",
                                stripped):
                state = "decl"
            elif is_instance(stripped) and find_assignment(stripped) < 0:
                state = "inst"
            else:
                label, rest = split_label(text)
                position = find_assignment(rest)
                if position < 0:
                    state = "other"
                else:
                    state = "stmt"
                    target = target_name(rest)
                    start = len(label) + position
            first = True
        else:
            first = False
            start = 0

        # The asynchronous reset test of a register block is no candidate
        reset_test = first and re.match(r"\s*if\s*\(\s*!\s*\w+_ni\s*\)", text)

        # Lint sinks (unused_*) carry no logic
        sink = target.startswith("unused")

        if state in ("cond", "stmt") and not reset_test and not sink:
            yield number, text, state, start if first else len(text) - len(text.lstrip()), \
                target, first

        # Statement end
        depth += depth_change(stripped)
        if state == "header":
            if depth <= 0 and stripped.endswith(";") and ("(" in "".join(code[:number]) and
                                                           ")" in stripped or stripped == ";"):
                state = None
        elif state == "macro":
            if depth <= 0:
                state = None
        elif state in ("cond", "loop"):
            if depth <= 0:
                state = None
        elif state == "inst":
            if depth <= 0 and stripped.endswith(";"):
                state = None
        else:
            if depth <= 0 and (stripped.endswith(";") or stripped.endswith("begin")
                               or stripped.endswith("end")):
                state = None


# =============================================================================
# Operators
# =============================================================================

def mask_brackets(text):
    """Blank the inside of [...] so indices and widths are never mutated."""
    out = []
    depth = 0
    for char in text:
        if char == "[":
            out.append(char if depth == 0 else " ")
            depth += 1
        elif char == "]":
            depth -= 1
            out.append(char if depth == 0 else " ")
        else:
            out.append(" " if depth else char)
    return "".join(out)


def replace_first(pattern, text, start, replace):
    masked = mask_brackets(text)
    for match in re.finditer(pattern, masked[start:]):
        lo = start + match.start()
        hi = start + match.end()
        new = replace(text[lo:hi])
        if new is not None:
            return text[:lo] + new + text[hi:]
    return None


def op_equality(text, start, kind, first):
    return replace_first(r"(?<![=!<>])(==|!=)(?!=)", text, start,
                         lambda s: "!=" if s == "==" else "==")


def op_relation(text, start, kind, first):
    swap = {"<=": "<", "<": "<=", ">=": ">", ">": ">="}
    return replace_first(r"(?<![<>=\-|])(<=|>=|<|>)(?![<>=])", text, start,
                         lambda s: swap[s])


def op_logical(text, start, kind, first):
    return replace_first(r"&&|\|\|", text, start,
                         lambda s: "||" if s == "&&" else "&&")


def op_bitwise(text, start, kind, first):
    return replace_first(r"(?<![&|])(&|\|)(?![&|=-])", text, start,
                         lambda s: "|" if s == "&" else "&")


def operand_end(text, position):
    """End of the operand that starts at position (after blanks), or -1."""
    while position < len(text) and text[position] in " ~":
        position += 1
    if position < len(text) and text[position] == "(":
        depth = 0
        for i in range(position, len(text)):
            depth += {"(": 1, ")": -1}.get(text[i], 0)
            if depth == 0:
                return i + 1
        return -1
    match = re.compile(r"(" + IDENT + r"(?:\.\w+)*|\d*'[bdh][0-9a-fA-F_]+|\d+)(?:\s*\[[^\]]*\])*"
                       ).match(text, position)
    return match.end() if match else -1


def op_xor_drop(text, start, kind, first):
    masked = mask_brackets(text)
    match = re.compile(r"(?<=[\w)\]'])\s*\^(?!~)").search(masked, start)
    if not match:
        return None
    end = operand_end(masked, match.end())
    if end < 0:
        return None
    return text[:match.start()] + text[end:]


def op_arith(text, start, kind, first):
    return replace_first(r"(?<=[\w)\]'])\s*[+\-](?![+\-:=>])", text, start,
                         lambda s: s.replace("+", "-") if "+" in s else s.replace("-", "+"))


def op_invert(text, start, kind, first):
    if kind != "cond" or not first:
        return None
    match = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", text)
    if not match:
        return None
    depth = 0
    for i in range(match.end() - 1, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                inner = text[match.end():i]
                return text[:match.end()] + "!(" + inner + ")" + text[i:]
    return None


def op_ternary_swap(text, start, kind, first):
    match = re.compile(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;").search(text, start)
    if not match or match.group(1) == match.group(2):
        return None
    return (text[:match.start()] + "? " + match.group(2) + " : " + match.group(1) + ";"
            + text[match.end():])


def op_const_bit(text, start, kind, first):
    return replace_first(r"1'b[01]", text, start,
                         lambda s: "1'b0" if s == "1'b1" else "1'b1")


def op_off_by_one(text, start, kind, first):
    def bump(literal):
        sized = re.fullmatch(r"(\d+)'d(\d+)", literal)
        if sized:
            width, value = int(sized.group(1)), int(sized.group(2))
            value = value + 1 if value + 1 < (1 << width) else value - 1
            return f"{width}'d{value}"
        if re.fullmatch(r"\d+", literal):
            return str(int(literal) + 1)
        return None
    return replace_first(r"(?<![\w'])(\d+'d\d+|\d+)(?![\w'])", text, start, bump)


def op_stuck_zero(text, start, kind, first):
    if kind != "stmt" or not first or not text.rstrip().endswith(";"):
        return None
    rhs = text[start:].rstrip()[:-1].strip()
    if rhs in ("'0", "1'b0", "'b0", "0") or not rhs:
        return None
    left_side = text[:start]
    return left_side.rstrip() + " '0;"


OPERATORS = [
    ("eq_flip", "== and != swapped", op_equality),
    ("rel_edge", "< <= > >= moved by one", op_relation),
    ("logic_swap", "&& and || swapped", op_logical),
    ("bit_swap", "& and | swapped", op_bitwise),
    ("xor_drop", "one XOR term dropped", op_xor_drop),
    ("arith_swap", "+ and - swapped", op_arith),
    ("cond_invert", "if condition inverted", op_invert),
    ("ternary_swap", "?: results swapped", op_ternary_swap),
    ("const_bit", "1'b1 and 1'b0 swapped", op_const_bit),
    ("const_step", "decimal constant plus one", op_off_by_one),
    ("stuck_zero", "right side tied to '0", op_stuck_zero),
]


def pick_operator(text, start, kind, first):
    for name, _, function in OPERATORS:
        new = function(text, start, kind, first)
        if new is not None and new != text:
            return name, new
    return None, None


# =============================================================================
# Candidates and draw
# =============================================================================

def unit_of(stem):
    for prefix, unit, test, seed in UNITS:
        if stem.startswith(prefix):
            return unit, test, seed
    return None


def texts_at(revision):
    """Every RTL line of a commit, blanks squeezed, as a set."""
    names = subprocess.run(["git", "ls-tree", "-r", "--name-only", revision, "--"] + FOLDERS,
                           cwd=ROOT, check=True, stdout=subprocess.PIPE, text=True).stdout
    texts = set()
    for name in names.split():
        if not name.endswith(".sv"):
            continue
        body = subprocess.run(["git", "show", f"{revision}:{name}"], cwd=ROOT, check=True,
                              stdout=subprocess.PIPE, text=True).stdout
        texts.update(" ".join(line.split()) for line in body.splitlines())
    return texts


def candidates(patterns=(), since=None, match=None):
    """Every candidate row, or those of the files whose stem matches a pattern.

    With since, a commit, only lines whose text occurs in no RTL file of that
    commit are kept, so a line moved from one file to another is no change.
    With match, a regular expression, only lines whose code it finds are kept.
    """
    old_texts = texts_at(since) if since else None
    rows = []
    for folder in FOLDERS:
        for path in sorted((ROOT / folder).glob("*.sv")):
            if path.name in EXCLUDED:
                continue
            if patterns and not any(fnmatch.fnmatchcase(path.stem, p) for p in patterns):
                continue
            owner = unit_of(path.stem)
            if owner is None:
                sys.exit(f"no unit for {path}")
            source = path.read_text().splitlines()
            for number, code, kind, start, target, first in scan_file(path):
                # Operators act on the code; the comment is left as it was
                original = source[number - 1]
                if old_texts is not None and " ".join(original.split()) in old_texts:
                    continue
                if match is not None and not re.search(match, code):
                    continue
                operator, new_code = pick_operator(code, start, kind, first)
                if operator is None:
                    continue
                new = new_code + original[len(code):]
                klass = "control" if kind == "cond" or control_name(target) else "datapath"
                rows.append({
                    "file": str(path.relative_to(ROOT)),
                    "line": number,
                    "class": klass,
                    "operator": operator,
                    "old": original.strip(),
                    "new": new.strip(),
                    "unit": owner[0],
                    "test": owner[1],
                    "seed": owner[2],
                })
    return rows


def seeded_source(seed, folder):
    """A random source of SHA-256 digests chained from the seed, as a file."""
    path = Path(folder) / f"random_source_{seed}.txt"
    digest = hashlib.sha256(f"lhs mutant draw {seed}".encode()).hexdigest()
    lines = []
    for _ in range(RANDOM_SOURCE.stat().st_size // 65 + 1):
        lines.append(digest)
        digest = hashlib.sha256(digest.encode()).hexdigest()
    path.write_text("\n".join(lines) + "\n")
    return path


def shuffled(keys, source=RANDOM_SOURCE):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as handle:
        handle.write("\n".join(keys) + "\n")
        handle.flush()
        result = subprocess.run(["shuf", f"--random-source={source}", handle.name],
                                check=True, stdout=subprocess.PIPE, text=True)
    return result.stdout.split()


def draw(rows, taken_keys=(), per_file=None, wanted=None, source=RANDOM_SOURCE,
         per_draw=None, file_limit=PER_FILE):
    """Walk each class in shuf order and take lines within the file limits.

    taken_keys are file:line keys that are never drawn again, per_file holds
    the rows each file already has, wanted the rows to take per class,
    per_draw the most rows this draw takes from one file and file_limit the
    most rows of one file in the table.
    """
    by_key = {f"{r['file']}:{r['line']}": r for r in rows}
    per_file = dict(per_file or {})
    wanted = wanted or {"control": PER_CLASS, "datapath": PER_CLASS}
    drawn = {}
    chosen = []
    for klass in ("control", "datapath"):
        keys = sorted((k for k, r in by_key.items() if r["class"] == klass),
                      key=lambda k: (k.split(":")[0], int(k.split(":")[1])))
        taken = 0
        for key in shuffled(keys, source):
            if taken == wanted.get(klass, 0):
                break
            row = by_key[key]
            if key in taken_keys or per_file.get(row["file"], 0) >= file_limit:
                continue
            if per_draw is not None and drawn.get(row["file"], 0) >= per_draw:
                continue
            per_file[row["file"]] = per_file.get(row["file"], 0) + 1
            drawn[row["file"]] = drawn.get(row["file"], 0) + 1
            chosen.append(row)
            taken += 1
    return chosen


FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "seed"]
HEADER = ("# Deliberate test bugs: each row is applied only to a copy of rtl/ and dv/\n"
          "# by dv/mutants/run.py, never to the product. Drawn by dv/mutants/draw.py.\n")


def read_rows(path):
    if not path.exists():
        return []
    with open(path) as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(chosen, handle, first_id=1):
    writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n",
                            extrasaction="ignore")
    if first_id == 1:
        handle.write(HEADER)
        writer.writeheader()
    for number, row in enumerate(chosen, first_id):
        writer.writerow(dict(row, id=f"m{number:02d}"))


def record_draw(note):
    """Add a line that records a later draw to the comments above the table."""
    lines = TABLE.read_text().splitlines(keepends=True)
    count = 0
    while count < len(lines) and lines[count].startswith("#"):
        count += 1
    lines.insert(count, f"# {note}\n")
    TABLE.write_text("".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--write", action="store_true", help="write mutants.csv")
    parser.add_argument("--add", nargs=2, action="append", metavar=("COUNT", "CLASS"),
                        help="a later draw: append COUNT rows of CLASS to mutants.csv "
                             "(may be given once per class)")
    parser.add_argument("--seed", type=int,
                        help="draw from digests chained from this seed instead of "
                             "the committed random source")
    parser.add_argument("--files", default="",
                        help="space- or comma-separated file stem patterns (lhs_dma_*) "
                             "that limit the candidates")
    parser.add_argument("--per-file", type=int,
                        help="most rows this draw takes from one file")
    parser.add_argument("--file-limit", type=int, default=PER_FILE,
                        help=f"most rows of one file in the table (default {PER_FILE}), "
                             "for a later draw on a file that is full")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="keep only lines whose text is in no RTL file of COMMIT")
    parser.add_argument("--match", metavar="REGEX",
                        help="keep only lines whose code the regular expression finds")
    parser.add_argument("--test",
                        help="test of every row of this draw, in place of the UNITS one "
                             "(a name from a tests.list, seed 1)")
    parser.add_argument("--candidates", help="folder for the candidate lists")
    args = parser.parse_args()

    patterns = [p for p in re.split(r"[,\s]+", args.files.strip()) if p]
    rows = candidates(patterns, args.changed_since, args.match)
    if args.test:
        if not any(line.split()[:1] == [args.test]
                   for path in (ROOT / "dv").rglob("tests.list")
                   for line in path.read_text().splitlines()):
            sys.exit(f"{args.test} is in no tests.list")
        rows = [dict(r, test=args.test, seed=1) for r in rows]
    if args.candidates:
        folder = Path(args.candidates)
        folder.mkdir(parents=True, exist_ok=True)
        for klass in ("control", "datapath"):
            with open(folder / f"{klass}.txt", "w") as handle:
                for row in rows:
                    if row["class"] == klass:
                        handle.write(f"{row['file']}:{row['line']}  {row['operator']:12}  "
                                     f"{row['old']}  =>  {row['new']}\n")
    counts = {k: sum(r["class"] == k for r in rows) for k in ("control", "datapath")}
    print(f"candidates: {counts['control']} control, {counts['datapath']} datapath",
          file=sys.stderr)

    with tempfile.TemporaryDirectory() as scratch:
        source = RANDOM_SOURCE if args.seed is None else seeded_source(args.seed, scratch)

        if args.add:
            # Lines in the table or in the rows that left it are never drawn again
            table = read_rows(TABLE)
            gone = read_rows(LEFT)
            per_file = {}
            for row in table:
                per_file[row["file"]] = per_file.get(row["file"], 0) + 1
            taken_keys = {f"{r['file']}:{r['line']}" for r in table + gone}
            last = max(int(r["id"][1:]) for r in table + gone)
            wanted = {klass: int(count) for count, klass in args.add}
            chosen = draw(rows, taken_keys, per_file, wanted, source, args.per_file,
                          args.file_limit)
            if not chosen:
                sys.exit("no line left to draw")
            if args.seed is not None or patterns or args.per_file is not None or \
                    args.changed_since or args.test or args.file_limit != PER_FILE or \
                    args.match:
                options = [f"--add {count} {klass}" for count, klass in args.add]
                if args.seed is not None:
                    options.append(f"--seed {args.seed}")
                if args.per_file is not None:
                    options.append(f"--per-file {args.per_file}")
                if args.file_limit != PER_FILE:
                    options.append(f"--file-limit {args.file_limit}")
                if args.changed_since:
                    options.append(f"--changed-since {args.changed_since}")
                if args.match:
                    options.append(f"--match '{args.match}'")
                if args.test:
                    options.append(f"--test {args.test}")
                if patterns:
                    options.append(f"--files '{' '.join(patterns)}'")
                ids = f"m{last + 1:02d}" if len(chosen) == 1 else \
                    f"m{last + 1:02d} to m{last + len(chosen):02d}"
                record_draw(f"{ids}: draw.py " + " ".join(options))
            with open(TABLE, "a") as handle:
                write_table(chosen, handle, last + 1)
            return 0

        chosen = draw(rows, source=source)
    if args.write:
        if TABLE.exists():
            sys.exit(f"{TABLE.relative_to(ROOT)} exists: the draw is done once")
        with open(TABLE, "w") as handle:
            write_table(chosen, handle)
    else:
        write_table(chosen, sys.stdout)
    return 0


if __name__ == "__main__":
    sys.exit(main())
