#!/usr/bin/env python3
"""Draws mutants (deliberate test bugs) from RTL files and appends them to mutants.tsv.

Lines are drawn with `shuf --random-source=SEED_FILE` from the candidate lines of the files
named (blank, comment, declaration-only and assertion lines are skipped, and so are lines
that already have a row). Each drawn line gets one fault from the fixed operator list below,
picked by a hash of the file name and line, so a draw is repeatable. Rows are only ever
appended; existing rows are never redrawn or renumbered.

  draw_mutants.py --count 20 rtl/bmb_accum.sv rtl/bmb_accum_bank.sv=test-accum

The seed file dv/tests/cases/mutants_seed.bin is 64 KiB of SHA-256 output: the digests of
b"bamberg-tcspc mutants %d" for 0, 1, 2 ... laid end to end (enough for shuf to permute about
20,000 candidate lines).

FILE=TARGET names the make target that should kill the file's mutants; without it the
target is test-<unit>, the unit being the file name's first word after bmb_
(rtl/bmb_accum_bank.sv -> test-accum).

--since REV draws only from lines that `git diff -w REV` shows as added or changed in the
working tree, so new logic can get rows of its own without drawing from the rest of a file:

  draw_mutants.py --count 3 --since 3d263a2 rtl/bmb_selftest.sv=test-top-selftest
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HEADER = [
    "# Deliberate test bugs: each row is a mutation of one RTL line that its target test must",
    "# catch (kill). run_mutants.py applies a row to a copy of rtl/ under the build folder,",
    "# never to the product RTL. Rows are drawn by draw_mutants.py and only appended. The",
    "# target is the one test that exercises the line, or several separated by spaces when the",
    "# row needs them all. A row that survives needs a better test, or a reason in the waiver",
    "# column (an equivalent mutant with its proof, say).",
]
COLUMNS = ["id", "file", "line", "category", "old", "new", "target", "operator", "waiver"]

DEFAULT_SEED = "dv/tests/cases/mutants_seed.bin"
DEFAULT_TABLE = "dv/mutants/mutants.tsv"

# Lines that only declare or structure, never mutated
SKIP_START = re.compile(
    r"^(module|endmodule|import|package|endpackage|parameter|localparam|typedef|logic|wire|reg|"
    r"bit|byte|int|integer|input|output|inout|genvar|function|endfunction|task|endtask|"
    r"begin|end|endcase|endgenerate|generate|default\s*:\s*;|always_ff|always_comb|always|"
    r"initial|final|struct|enum|union|for\s*\(|`|\)|\(|assert|assume|cover|return\s*;)\b|^[\)\(;,]")
ASSERTION = re.compile(r"\b(assert|assume|cover|\$display|\$error|\$fatal|\$warning|\$info)\b")
CONTROL = re.compile(
    r"\b(if|case|unique|priority)\b|\?|valid|ready|busy|start|done|state|_en\b|req|grant|"
    r"full|empty|last|stall|fire|phase|abort|clear|drain|hit|match|sel", re.I)


def strip_comment(text):
    """Code part of a line: text before //, with string literals left alone."""
    in_string = False
    for i, ch in enumerate(text):
        if ch == '"':
            in_string = not in_string
        elif not in_string and text.startswith("//", i):
            return text[:i]
    return text


def in_range_bracket(code, pos):
    """True where pos sits inside [...] that holds a ':' (a part-select or a range)."""
    depth = 0
    start = None
    for i in range(pos - 1, -1, -1):
        if code[i] == "]":
            depth += 1
        elif code[i] == "[":
            if depth == 0:
                start = i
                break
            depth -= 1
    if start is None:
        return False
    depth = 0
    for i in range(start + 1, len(code)):
        if code[i] == "[":
            depth += 1
        elif code[i] == "]":
            if depth == 0:
                return ":" in code[start + 1:i]
            depth -= 1
    return False


def paren_depth(code, pos):
    """How many parentheses are open at pos (a nonblocking <= is never inside one)."""
    return code[:pos].count("(") - code[:pos].count(")")


def find_condition(code):
    """(start, end) of the condition inside if (...), or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for i in range(match.end() - 1, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), i
    return None


def candidates(code):
    """(operator, start, end, replacement) for every fault the fixed list allows on a line."""
    out = []

    def add(op, pattern, repl, check=None):
        for m in re.finditer(pattern, code):
            if check is None or check(m):
                out.append((op, m.start(), m.end(), repl))

    def not_in_range(m):
        return not in_range_bracket(code, m.start())

    def binary(m):
        return not_in_range(m) and re.search(r"[\w\)\]']\s*$", code[:m.start()]) is not None

    add("eq_to_ne", r"(?<![=!<>])==(?!=)", "!=")
    add("ne_to_eq", r"!=(?!=)", "==")
    add("lt_to_le", r"(?<![<])<(?![<=])", "<=")
    add("le_to_lt", r"(?<![<])<=", "<", check=lambda m: paren_depth(code, m.start()) > 0)
    add("gt_to_ge", r"(?<![-=>|])>(?![>=])", ">=")
    add("ge_to_gt", r"(?<![>])>=", ">")
    add("and_to_or", r"&&", "||")
    add("or_to_and", r"\|\|", "&&")
    add("plus_to_minus", r"(?<![+])\+(?![+:=])", "-", check=binary)
    add("minus_to_plus", r"(?<![-])-(?![-:>=])", "+", check=binary)
    add("increment_removed", r"\+\s*1'b1\b", "+ 1'b0")
    add("increment_removed", r"\+\s*1\b(?!')", "+ 0")
    add("const_flip", r"\b1'b0\b", "1'b1")
    add("const_flip", r"\b1'b1\b", "1'b0")
    add("const_flip", r"(?<![\w'])'0\b", "'1")
    add("const_flip", r"(?<![\w'])'1\b", "'0")
    add("not_dropped", r"~(?![\^&|])", "")
    add("not_dropped", r"!(?!=)", "")
    cond = find_condition(code)
    if cond and code[cond[0]:cond[1]].strip() not in ("1'b1", "1'b0"):
        out.append(("cond_true", cond[0], cond[1], "1'b1"))
        out.append(("cond_false", cond[0], cond[1], "1'b0"))
    return out


def candidate_lines(path):
    """(line_number, text) of the lines that may be mutated."""
    lines = open(path).read().split("\n")
    result = []
    in_block_comment = False
    skip_depth = 0  # inside `ifndef SYNTHESIS (assertions)
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if re.match(r"`ifndef\s+SYNTHESIS\b", stripped) or (skip_depth and stripped.startswith("`if")):
            skip_depth += 1
            continue
        if skip_depth:
            if stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        code = strip_comment(stripped).rstrip()
        if not code or SKIP_START.match(code) or ASSERTION.search(code) or "\t" in text:
            continue
        if re.search(r"begin\s*:\s*g_", code):  # a generate condition: elaboration, not logic
            continue
        if code.startswith(".") and not re.search(r"[=!<>&|+\-~?]", code):
            continue
        if candidates(code):
            result.append((number, stripped))
    return result


def pick(key, count):
    digest = hashlib.sha256(key.encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def default_target(path):
    stem = os.path.basename(path)
    stem = re.sub(r"\.sv$", "", stem)
    stem = re.sub(r"^bmb_", "", stem)
    return "test-" + stem.split("_")[0]


def read_table(path):
    rows = []
    if os.path.exists(path):
        for text in open(path).read().split("\n"):
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            fields = text.split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_new_table(path):
    with open(path, "w") as table:
        table.write("\n".join(HEADER) + "\n" + "\t".join(COLUMNS) + "\n")


def shuffled(items, seed):
    """The items in the order `shuf --random-source=seed` gives."""
    with tempfile.NamedTemporaryFile("w", delete=False) as listing:
        listing.write("".join(f"{i}\n" for i in range(len(items))))
    try:
        order = subprocess.run(["shuf", f"--random-source={seed}", listing.name], check=True,
                               capture_output=True, text=True).stdout.split()
    finally:
        os.unlink(listing.name)
    return [items[int(i)] for i in order]


def changed_lines(path, rev):
    """Line numbers of path that git diff rev marks as added or changed, whitespace aside."""
    diff = subprocess.run(["git", "diff", "-w", "-U0", rev, "--", path], check=True,
                          capture_output=True, text=True).stdout
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(hunk.group(1))
        length = 1 if hunk.group(2) is None else int(hunk.group(2))
        numbers.update(range(start, start + length))
    return numbers


def line_fault(path, text):
    """The fault a line gets, ((operator, new text), category); repeatable per file and line."""
    code = strip_comment(text).rstrip()
    options = candidates(code)
    op, start, end, repl = options[pick(f"{path}:{text}", len(options))]
    new_code = code[:start] + repl + code[end:]
    category = "control" if op in ("cond_true", "cond_false") or CONTROL.search(code) else "data"
    return (op, new_code + text[len(code):]), category


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--count", type=int, required=True, help="rows to append")
    parser.add_argument("--table", default=DEFAULT_TABLE)
    parser.add_argument("--seed", default=DEFAULT_SEED, help="committed random source for shuf")
    parser.add_argument("--target", help="target for files named without =TARGET")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, append nothing")
    parser.add_argument("--since", metavar="REV",
                        help="draw only lines added or changed since this git revision")
    parser.add_argument("--category", choices=["control", "data"],
                        help="draw only lines whose fault falls in this category")
    parser.add_argument("files", nargs="+", metavar="FILE[=TARGET]")
    args = parser.parse_args()

    if not os.path.exists(args.seed):
        sys.exit(f"draw_mutants: no seed file {args.seed}")
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows} | {(row["file"], row["old"]) for row in rows}

    pool = []
    for spec in args.files:
        path, _, target = spec.partition("=")
        target = target or args.target or default_target(path)
        if not os.path.exists(path):
            sys.exit(f"draw_mutants: no file {path}")
        changed = changed_lines(path, args.since) if args.since else None
        for number, text in candidate_lines(path):
            if (path, str(number)) in taken or (path, text) in taken:
                continue
            if changed is not None and number not in changed:
                continue
            if args.category and line_fault(path, text)[1] != args.category:
                continue
            pool.append((path, number, text, target))
    if len(pool) < args.count:
        sys.exit(f"draw_mutants: only {len(pool)} candidate lines left for {args.count} rows")

    drawn = shuffled(pool, args.seed)[:args.count]
    drawn.sort(key=lambda item: (item[0], item[1]))
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows if row["id"].lstrip("M").isdigit()] or [0])

    new_rows = []
    for path, number, text, target in drawn:
        (op, new_text), category = line_fault(path, text)
        new_rows.append([f"M{next_id:04d}", path, str(number), category, text, new_text, target, op, ""])
        next_id += 1

    for row in new_rows:
        print("\t".join(row))
    if args.dry_run:
        return 0
    if not os.path.exists(args.table):
        write_new_table(args.table)
    with open(args.table, "a") as table:
        for row in new_rows:
            table.write("\t".join(row) + "\n")
    print(f"draw_mutants: appended {len(new_rows)} rows to {args.table}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
