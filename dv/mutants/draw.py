#!/usr/bin/env python3
# Draw one-line RTL faults for mutation testing

import argparse
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
RANDOM_SOURCE = os.path.join(HERE, "random_source.bin")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
HEADER = [
    "# Deliberate test bugs, planted one at a time in copies of rtl/ for mutation testing.",
    "# The RTL itself never holds them. status: open, a result of dv/mutants/run.py --update,",
    "# 'equivalent: PROOF' for a fault proved equivalent by the named proof of dv/mutants/equiv,",
    "# 'waived: REASON' for a fault that no test can see (two at most), or 'known: REASON'",
    "# for a survivor that stays in the known issues until a test or a proof covers it.",
]

DECLARATION = re.compile(
    r"^\s*(module|endmodule|input|output|inout|wire|reg|integer|genvar|parameter|localparam|"
    r"`include|`define|`timescale|function|endfunction|task|endtask|generate|endgenerate)\b"
)
STATE = re.compile(r"\bstate\w*\s*<=")
ALWAYS = re.compile(r"^\s*always\b")
LOOP = re.compile(r"\b(for|while|repeat|forever)\b")


def op_eq(code):
    return code.replace("==", "!=", 1) if "==" in code and "===" not in code else None


def op_ne(code):
    return code.replace("!=", "==", 1) if "!=" in code and "!==" not in code else None


def op_lt(code):
    return sub_once(r"(?<![<\-])<(?![<=])", "<=", code)


def op_gt(code):
    return sub_once(r"(?<![>\-=])>(?![>=])", ">=", code)


def op_plus_one(code):
    return sub_once(r"\+\s*((?:\d+)?'[dD])?1\b(?!')", lambda m: "- " + (m.group(1) or "") + "1", code)


def op_plus_two(code):
    return sub_once(r"\+(\s*)((?:\d+)?'[dD])?1\b(?!')", lambda m: "+" + m.group(1) + (m.group(2) or "") + "2", code)


def op_minus_two(code):
    return sub_once(r"-(\s*)((?:\d+)?'[dD])?1\b(?!')", lambda m: "-" + m.group(1) + (m.group(2) or "") + "2", code)


def op_and(code):
    return code.replace("&&", "||", 1) if "&&" in code else None


def op_or(code):
    return code.replace("||", "&&", 1) if "||" in code else None


def op_tilde(code):
    return sub_once(r"~(?=[\w(])", "", code)


def op_not(code):
    return sub_once(r"!(?=[\w(])", "", code)


def op_bit(code):
    match = re.search(r"(\d+)'[bB]([01_]+)\b", code)
    if not match:
        return None
    digits = match.group(2)
    last = len(digits) - 1
    while digits[last] == "_":
        last -= 1
    flipped = digits[:last] + ("1" if digits[last] == "0" else "0") + digits[last + 1 :]
    return code[: match.start(2)] + flipped + code[match.end(2) :]


def op_negate(code, one_bit):
    match = re.match(r"^(\s*)(\w+)(\s*<=\s*)(.+?)(\s*;\s*)$", code)
    if not match or match.group(2) not in one_bit:
        return None
    return match.group(1) + match.group(2) + match.group(3) + "~(" + match.group(4) + ")" + match.group(5)


OPERATORS = [
    ("eq_to_ne", op_eq),
    ("ne_to_eq", op_ne),
    ("lt_to_le", op_lt),
    ("gt_to_ge", op_gt),
    ("plus1_to_minus1", op_plus_one),
    ("plus1_to_plus2", op_plus_two),
    ("minus1_to_minus2", op_minus_two),
    ("and_to_or", op_and),
    ("or_to_and", op_or),
    ("drop_tilde", op_tilde),
    ("drop_not", op_not),
    ("flip_bit", op_bit),
    ("negate_rhs", None),
]


def sub_once(pattern, replacement, code):
    changed, count = re.subn(pattern, replacement, code, count=1)
    return changed if count else None


def one_bit_names(text):
    names = set()
    for match in re.finditer(r"\b(?:output\s+)?reg\s+(?!\[)(?:signed\s+)?([\w\s,]+?);", text):
        for name in match.group(1).split(","):
            names.add(name.strip())
    return names


def split_comment(line):
    index = line.find("//")
    if index < 0:
        return line, ""
    return line[:index], line[index:]


def always_blocks(lines):
    """Map each line number inside an always block to whether that block branches."""
    inside = {}
    block = []
    depth = 0
    for number, line in enumerate(lines, start=1):
        code, _ = split_comment(line)
        if not block and not ALWAYS.match(code):
            continue
        block.append(number)
        depth += len(re.findall(r"\bbegin\b|\bcase[zx]?\b", code))
        closes = len(re.findall(r"\bend\b|\bendcase\b", code))
        depth -= closes
        if depth <= 0 and (closes or ";" in code):
            text = "\n".join(split_comment(lines[index - 1])[0] for index in block)
            branches = re.search(r"\bif\b|\bcase[zx]?\b", text) is not None
            for index in block:
                inside[index] = branches
            block = []
            depth = 0
    return inside


def candidates(path):
    """Return (control, other) lists of (line number, text, operators)."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    one_bit = one_bit_names("\n".join(lines))
    blocks = always_blocks(lines)
    control = []
    other = []
    in_block_comment = False
    for number, line in enumerate(lines, start=1):
        code, _ = split_comment(line)
        if in_block_comment:
            in_block_comment = "*/" not in code
            continue
        if "/*" in code:
            in_block_comment = "*/" not in code
            continue
        if not code.strip() or DECLARATION.match(code) or LOOP.search(code):
            continue
        operators = []
        for name, function in OPERATORS:
            changed = op_negate(code, one_bit) if function is None else function(code)
            if changed is not None and changed != code:
                operators.append(name)
        if not operators:
            continue
        entry = (number, line, operators)
        if blocks.get(number, False) or STATE.search(code):
            control.append(entry)
        else:
            other.append(entry)
    return control, other


def apply_operator(path, line, name):
    code, comment = split_comment(line)
    function = dict(OPERATORS)[name]
    if function is None:
        with open(path, encoding="utf-8") as handle:
            changed = op_negate(code, one_bit_names(handle.read()))
    else:
        changed = function(code)
    return changed + comment


def shuf_pick(items, count):
    """Pick count (line, operator) pairs on distinct lines, in the order shuf gives with the committed source."""
    pairs = [(entry, operator) for entry in items for operator in entry[-1]]
    if count <= 0 or not pairs:
        return []
    text = "".join(f"{index}\n" for index in range(len(pairs)))
    result = subprocess.run(
        ["shuf", f"--random-source={RANDOM_SOURCE}"],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    )
    picks = []
    lines = set()
    for word in result.stdout.split():
        entry, operator = pairs[int(word)]
        if (entry[0], entry[1]) in lines:
            continue
        lines.add((entry[0], entry[1]))
        picks.append((entry, operator))
        if len(picks) == count:
            break
    return picks


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"ERROR: {TABLE}: row with {len(fields)} fields: {line!r}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w", encoding="utf-8") as handle:
        for line in HEADER:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw one-line faults of a unit into dv/mutants/mutants.tsv.")
    parser.add_argument("unit", help="unit name: its files are rtl/pgw_UNIT.v and rtl/pgw_UNIT_*.v")
    parser.add_argument("count", type=int, help="how many faults to draw")
    parser.add_argument("--test", required=True, help="test of dv/tests/tests.txt that should catch them")
    parser.add_argument("--files", nargs="*", help="RTL files of the unit, in place of the default")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table")
    args = parser.parse_args()

    os.chdir(REPO)
    files = args.files or sorted(glob.glob(f"rtl/pgw_{args.unit}.v") + glob.glob(f"rtl/pgw_{args.unit}_*.v"))
    if not files:
        sys.exit(f"ERROR: no RTL files for unit {args.unit}")
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}

    # Gather the lines not yet drawn
    control = []
    other = []
    for path in files:
        unit_control, unit_other = candidates(path)
        control += [(path,) + entry for entry in unit_control if (path, str(entry[0])) not in taken]
        other += [(path,) + entry for entry in unit_other if (path, str(entry[0])) not in taken]
    print(f"draw: {args.unit}: {len(control)} control lines, {len(other)} other lines free", flush=True)

    # Split the count between control logic and the rest
    want_control = min((args.count + 1) // 2, len(control))
    want_other = min(args.count - want_control, len(other))
    want_control = min(args.count - want_other, len(control))
    picks = shuf_pick(control, want_control) + shuf_pick(other, want_other)
    if len(picks) < args.count:
        print(f"draw: only {len(picks)} of {args.count} faults can be drawn", flush=True)

    next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] + [0])
    new_rows = []
    for (path, number, line, _), operator in picks:
        changed = apply_operator(path, line, operator)
        row = {
            "id": f"M{next_id:04d}",
            "unit": args.unit,
            "file": path,
            "line": str(number),
            "old": line.strip(),
            "new": changed.strip(),
            "test": args.test,
            "status": "open",
        }
        next_id += 1
        new_rows.append(row)
        print(f"draw: {row['id']} {path}:{number} [{operator}] {row['old']}  ->  {row['new']}", flush=True)
    if not args.dry_run:
        write_table(rows + new_rows)
        print(f"draw: {len(new_rows)} rows added to {os.path.relpath(TABLE, REPO)}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
