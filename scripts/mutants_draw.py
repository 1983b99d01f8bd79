#!/usr/bin/env python3
# ============================================================================
# mutants_draw.py : draw mutant lines from one unit's RTL
# ============================================================================

import argparse
import glob
import re
import subprocess
import sys

TABLE = "mutants/mutants.tsv"
RANDOM_SOURCE = "dv/tests/cases/mutants_shuf_source.bin"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "target", "kind", "waiver"]

HEADER = """\
# ============================================================================
# mutants.tsv : mutant table
# ============================================================================
# Deliberate one-line test bugs. Each row is applied only to a copy of the
# RTL tree under build/mutants/<id>/, never to the product files. A row is
# killed when its test target fails on that copy. A survivor gets a new test,
# an eqy proof of equivalence (last column starting "equivalent:", run by
# scripts/mutants_equiv.sh) or a waiver with its reason in the last column.
"""

# Declarations, port connections, directives, comment lines, constant
# functions and generate structure are never drawn. A net declared with an
# expression is.
DECLARATION = re.compile(
    r"^(?:(?:module|endmodule|input|output|inout|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|task|endtask)\b|wire\b[^=]*$|[`.)(*]|/\*)")
ELABORATION = re.compile(r"^(?:for\b.*|.*\bbegin\s*:\s*\w+)$")
TARGET = re.compile(r"^(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?(\w+)")
CONTROL_NAMES = re.compile(
    r"(valid|ready|state|count|pointer|index|producer|consumer|head|tail|phase|credit|"
    r"pending|enable|full|empty|push|pop|select|grant|request|last|done|busy|stall|bank)")


def operand_end(text, start):
    depth = 0
    index = start
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return index
            depth -= 1
        index += 1
    return index


def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = operand_end(text, open_index + 1)
    if close_index >= len(text):
        return None
    condition = text[open_index + 1:close_index]
    return text[:open_index + 1] + "!(" + condition + ")" + text[close_index:]


def swap_mux(text):
    match = re.search(r"\?\s*([\w.'\[\]]+)\s*:\s*([\w.'\[\]]+)\s*;", text)
    if not match:
        return None
    return (text[:match.start()] + "? " + match.group(2) + " : " + match.group(1) + ";" +
            text[match.end():])


def stuck_register(text):
    match = re.search(r"\b(\w+)_reg(\s*<=\s*)(\w+)_next\b", text)
    if not match or match.group(1) != match.group(3):
        return None
    return text[:match.start()] + match.group(1) + "_reg" + match.group(2) + \
        match.group(1) + "_reg" + text[match.end():]


def drop_term(text):
    matches = list(
        re.finditer(r"(?<=[\w\])])\s*(&&|\|\||&|\||\^)\s*([!~]?[\w.]+(\[[^\]]*\])?)(?=\s*[;)])",
                    text))
    if not matches:
        return None
    match = matches[-1]
    return text[:match.start()] + text[match.end():]


def substitute(pattern, replacement):
    def apply(text):
        new, count = re.subn(pattern, replacement, text, count=1)
        return new if count else None
    return apply


# Fixed operator list, tried in this order from a rotating start
OPERATORS = [
    ("equal_to_not_equal", substitute(r"(?<![=!<>])==(?!=)", "!=")),
    ("not_equal_to_equal", substitute(r"!=(?!=)", "==")),
    ("and_to_or", substitute(r"&&", "||")),
    ("or_to_and", substitute(r"\|\|", "&&")),
    ("invert_condition", invert_condition),
    ("stuck_register", stuck_register),
    ("plus_one_to_minus_one", substitute(r"\+\s*(1'b1|1'd1|1)\b", r"- \1")),
    ("minus_one_to_plus_one", substitute(r"(?<=\s)-\s*(1'b1|1'd1|1)\b", r"+ \1")),
    ("flip_bit_constant", substitute(r"1'b([01])", lambda match: "1'b" + "10"[int(match.group(1))])),
    ("index_plus_one", substitute(r"\[(\w+)\]", r"[\1 + 1'b1]")),
    ("swap_mux_arms", swap_mux),
    ("drop_term", drop_term),
    ("remove_negation", substitute(r"[!~](?!=)(?=[\w(])", "")),
]


def candidates(files):
    for path in files:
        with open(path) as handle:
            lines = handle.read().split("\n")
        in_function = False
        for number, raw in enumerate(lines, start=1):
            text = raw.split("//")[0].strip()
            if re.match(r"(function|endfunction)\b", text):
                in_function = text.startswith("function")
            if in_function or not text or DECLARATION.match(text) or ELABORATION.match(text):
                continue
            mutations = []
            for name, operator in OPERATORS:
                new = operator(text)
                if new is not None and new != text:
                    mutations.append((name, new))
            if not mutations:
                continue
            target = TARGET.match(text)
            control = bool(re.search(r"\bif\b|==|!=|&&|\|\||\?", text)) or \
                bool(target and CONTROL_NAMES.search(target.group(1)))
            yield path, number, raw.strip(), "control" if control else "data", mutations


def read_table():
    rows = []
    try:
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or line.startswith("id\t") or not line.strip():
                    continue
                rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    except FileNotFoundError:
        pass
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines with shuf.")
    parser.add_argument("unit", help="unit folder under rtl/")
    parser.add_argument("control", type=int, help="rows in control logic")
    parser.add_argument("data", type=int, help="rows in data logic")
    parser.add_argument("--file", action="append", help="draw only from these files")
    parser.add_argument("--target", help="test target, default test-<unit>")
    parser.add_argument("--dry-run", action="store_true", help="print the rows only")
    args = parser.parse_args()

    files = args.file or sorted(glob.glob("rtl/%s/*.v" % args.unit))
    if not files:
        sys.exit("no RTL files for unit %s" % args.unit)

    pool = {"%s:%d" % (path, number): (path, number, old, kind, mutations)
            for path, number, old, kind, mutations in candidates(files)}
    order = subprocess.run(["shuf", "--random-source=" + RANDOM_SOURCE],
                           input="\n".join(sorted(pool)) + "\n", capture_output=True,
                           text=True, check=True).stdout.split()

    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    wanted = {"control": args.control, "data": args.data}
    added = []
    for key in order:
        path, number, old, kind, mutations = pool[key]
        if wanted[kind] == 0 or (path, old) in taken:
            continue
        name, new = mutations[next_id % len(mutations)]
        added.append([
            "M%03d" % next_id, args.unit, path, str(number), old, new,
            args.target or "test-" + args.unit, kind, ""
        ])
        taken.add((path, old))
        wanted[kind] -= 1
        next_id += 1

    if any(wanted.values()):
        print("only %d rows could be drawn" % len(added), file=sys.stderr)

    if args.dry_run:
        for row in added:
            print("\t".join(row))
        return

    new_table = not rows
    with open(TABLE, "a") as handle:
        if new_table and handle.tell() == 0:
            handle.write(HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
            print("\t".join(row))


if __name__ == "__main__":
    main()
