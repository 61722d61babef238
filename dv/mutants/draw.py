#!/usr/bin/env python3
# ============================================================================
# draw.py  Draws one-line RTL faults into the mutant table
# ============================================================================
"""Appends mutants of one unit to mutants.tsv.

Reset branches, loop headers and assertion sections are never drawn, nor a
line whose text occurs more than once in its file, because a row is found by
its text once edits above it move its line.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from datapath logic. The fault of a line is the first operator
of OPERATORS that applies to it. Rows already in the table are never redrawn.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import tempfile

OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<!\+)\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-:\[])-(?![->:])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("band-to-bor", r"(?<![&])&(?![&])", "|"),
    ("bor-to-band", r"(?<![|])\|(?![|])", "&"),
    ("fill-zero-to-one", r"'0", "'1"),
]

SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|inout|parameter|localparam|"
    r"typedef|logic|assert|assume|cover|property|endproperty|\$|else\s*$|end\b|"
    r"begin\b|endcase|default:\s*;|\)|\(|genvar|function|endfunction|return\b)"
)
LOGIC = re.compile(r"(<=|=|\bif\s*\(|\?)")
CONTROL = re.compile(
    r"\bif\s*\(|\bcase\b|\?|==|!=|&&|\|\||valid|ready|state|count|ptr|mask|"
    r"full|empty|busy|done|req|ack|_q\s*<=\s*1'b"
)


def candidate_lines(path):
    lines = path.read_text().splitlines()
    uses = collections.Counter(text.strip() for text in lines)
    in_assertions = False
    reset_indent = None
    result = []
    for number, text in enumerate(lines, start=1):
        indent = len(text) - len(text.lstrip())
        if reset_indent is not None:
            if indent <= reset_indent and text.strip().startswith("end"):
                reset_indent = None
            continue
        if re.search(r"if\s*\(\s*!rst_ni\s*\)", text):
            reset_indent = indent
            continue
        if re.search(r"`ifndef\s+SYNTHESIS|Assertions", text):
            in_assertions = True
        if in_assertions:
            continue
        if SKIP.match(text) or not LOGIC.search(text):
            continue
        if re.search(r"rst_ni|^\s*for\s*\(", text):
            continue
        if uses[text.strip()] > 1:
            continue
        code = text.split("//")[0]
        if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            continue
        kind = "control" if CONTROL.search(code) else "data"
        result.append((number, kind, text))
    return result


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            return name, new_code + sep + comment
    return None, text


def shuf_pick(items, count, seed):
    if not items or count == 0:
        return []
    numbered = "\n".join(str(i) for i in range(len(items))) + "\n"
    with tempfile.NamedTemporaryFile(prefix="opk_shuf_", suffix=".bin") as source:
        source.write((seed * 4096).encode())
        source.flush()
        out = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input=numbered, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="opunake")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else []
    header = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest"
    if not rows:
        rows = [header]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in rows[1:]}
    next_id = 1 + max([int(r.split("\t")[0][1:]) for r in rows[1:]] or [0])

    pool = {"control": [], "data": []}
    for name in args.files:
        path = pathlib.Path(name)
        for number, kind, text in candidate_lines(path):
            if (name, str(number)) not in taken:
                pool[kind].append((name, number, kind, text))

    control_count = (args.count + 1) // 2
    picks = shuf_pick(pool["control"], control_count, args.seed + args.unit + "c")
    picks += shuf_pick(pool["data"], args.count - len(picks), args.seed + args.unit + "d")

    for name, number, kind, text in picks:
        operator, new_text = mutate(text)
        rows.append("\t".join([
            f"M{next_id:02d}", args.unit, name, str(number), kind, operator,
            text.strip(), new_text.strip(), args.test]))
        next_id += 1

    table.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
