#!/usr/bin/env python3
# ============================================================================
# draw.py: draw mutant lines of one unit
# ============================================================================
import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/mutants.csv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]
TABLE_HEADER = ("# Deliberate test bugs: each row is a one-line fault that run.py applies to a copy\n"
                "# of rtl/, never to the product, to check that the named test catches it.\n")

SKIPPED_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule\b|package\b|endpackage\b|typedef\b|"
    r"function\b|endfunction\b|task\b|endtask\b|generate\b|endgenerate\b|genvar\b|"
    r"localparam\b|parameter\b|input\b|output\b|inout\b|always_ff\b|always_comb\b|"
    r"always\b|initial\b|begin\b|end\b|else\s*(begin)?\s*$|endcase\b|default\s*:\s*(begin)?\s*$|"
    r"\)\s*;|\);|\(\s*$|#\s*\()")
DECLARATION = re.compile(
    r"^\s*[A-Za-z_]\w*(\s*::\s*\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;")
CONTROL_NAME = re.compile(
    r"(state|valid|ready|_en\b|enable|busy|req|ack|pend|count|cnt|done|start|sof|term|"
    r"ptr|full|empty|err|cancel|sel|flag|lock|drop|armed|toggle)", re.IGNORECASE)
CONTROL_TEXT = re.compile(r"(\bif\s*\(|\bcase\s*\(|\?|==|!=|&&|\|\||\bunique\b|\bpriority\b)")


# ============================================================================
# Fault operators
# ============================================================================
def close_paren(text, start):
    """Index of the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return -1


def invert_condition(line):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    start = match.end() - 1
    end = close_paren(line, start)
    if end < 0:
        return None
    condition = line[start + 1:end]
    return f"{line[:start + 1]}!({condition}){line[end:]}"


def swap_and_or(line):
    match = re.search(r"&&|\|\|", line)
    if not match:
        return None
    other = "||" if match.group() == "&&" else "&&"
    return line[:match.start()] + other + line[match.end():]


def inside_brackets(line, position):
    return line.count("[", 0, position) > line.count("]", 0, position)


def constant_off_by_one(line):
    code = line.split("//")[0]
    for match in re.finditer(r"(\d+)'([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])", code):
        if inside_brackets(code, match.start()):
            continue
        if match.group(4) is not None:
            value = int(match.group(4))
            new = str(value + 1) if value == 0 else str(value - 1)
            return line[:match.start()] + new + line[match.end():]
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(2).lower()]
        try:
            value = int(match.group(3).replace("_", ""), base)
        except ValueError:
            continue
        value = value - 1 if value > 0 else value + 1
        if value >= 1 << width:
            continue
        text = {10: str(value), 16: format(value, "X"), 2: format(value, "b")}[base]
        return line[:match.start()] + f"{width}'{match.group(2)}{text}" + line[match.end():]
    return None


def swap_plus_minus(line):
    match = re.search(r" ([+-]) ", line.split("//")[0])
    if not match:
        return None
    other = "-" if match.group(1) == "+" else "+"
    return line[:match.start(1)] + other + line[match.end(1):]


def drop_term(line):
    code = line.split("//")[0]
    for match in re.finditer(r"(?<=\S) (\|\||&&|\||&|\^|\+) ", code):
        index = match.end()
        depth = 0
        while index < len(code):
            char = code[index]
            if char in "([{":
                depth += 1
            elif char in ")]}":
                if depth == 0:
                    break
                depth -= 1
            elif depth == 0 and (char in ";,?:" or
                                 re.match(r" (\|\||&&|\||&|\^|\+|-) ", code[index:])):
                break
            index += 1
        if index > match.end():
            return line[:match.start()] + line[index:]
    return None


def equal_not_equal(line):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", line)
    if not match:
        return None
    other = "!=" if match.group() == "==" else "=="
    return line[:match.start()] + other + line[match.end():]


def change_bit_index(line):
    match = re.search(r"\[(\d+)\]", line)
    if not match:
        return None
    value = int(match.group(1))
    new = value - 1 if value > 0 else value + 1
    return f"{line[:match.start()]}[{new}]{line[match.end():]}"


OPERATORS = [
    ("invert condition", invert_condition),
    ("swap && and ||", swap_and_or),
    ("constant off by one", constant_off_by_one),
    ("swap + and -", swap_plus_minus),
    ("drop a term", drop_term),
    ("swap == and !=", equal_not_equal),
    ("change a bit index", change_bit_index),
]


# ============================================================================
# Line selection
# ============================================================================
def logic_lines(path):
    """(number, text) of the lines in module bodies, outside assertions."""
    lines = path.read_text(encoding="utf-8").splitlines()
    in_header = in_assertions = in_block_comment = in_typedef = False
    depth = 0
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if in_typedef or re.match(r"(typedef|localparam|parameter)\b", stripped):
            in_typedef = not re.search(r";\s*(//.*)?$", stripped)
            continue
        if re.match(r"module\b", stripped):
            in_header = True
        if in_header:
            in_header = not re.search(r"\)\s*;", stripped)
            continue
        if re.match(r"`ifndef\s+SYNTHESIS", stripped):
            in_assertions = True
            depth = 0
        if in_assertions:
            depth += stripped.startswith("`if") - stripped.startswith("`endif")
            in_assertions = depth > 0
            continue
        if not stripped or stripped.startswith(("//", "`")) or DECLARATION.match(stripped):
            continue
        if SKIPPED_LINE.match(stripped) and not re.search(r"\bif\s*\(", stripped):
            continue
        yield number, text


def choose_operator(seed, file, number, text):
    applicable = []
    for name, operator in OPERATORS:
        new = operator(text)
        if new is not None and new.strip() != text.strip():
            applicable.append((name, new))
    if not applicable:
        return None
    digest = hashlib.sha256(f"{seed}:{file}:{number}".encode()).digest()
    return applicable[int.from_bytes(digest[:4], "big") % len(applicable)]


def classify(text, new):
    target = text.split("<=")[0].split("=")[0]
    if CONTROL_TEXT.search(text) or CONTROL_NAME.search(target) or CONTROL_TEXT.search(new):
        return "control"
    return "data"


def random_source(seed, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(prefix="draw_", suffix=".bin", delete=False)
    block = hashlib.sha256(seed.encode()).digest()
    written = 0
    while written < size:
        block = hashlib.sha256(block).digest()
        handle.write(block)
        written += len(block)
    handle.close()
    return Path(handle.name)


# ============================================================================
# Table
# ============================================================================
def read_table():
    if not TABLE.is_file():
        return []
    lines = [line for line in TABLE.read_text(encoding="utf-8").splitlines()
             if line and not line.startswith("#")]
    return list(csv.DictReader(lines))


def remove_rows(ids):
    kept = [line for line in TABLE.read_text(encoding="utf-8").splitlines(keepends=True)
            if line.split(",", 1)[0] not in ids]
    TABLE.write_text("".join(kept), encoding="utf-8")


def next_id(rows):
    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    return max(numbers, default=0) + 1


def main():
    parser = argparse.ArgumentParser(description="Draws mutant lines of one unit once.")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True, help="test name that should catch the faults")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--control", type=int, help="how many of them in control logic "
                        "(default half, rounded up)")
    parser.add_argument("--files", nargs="+", help="RTL files of the unit (default rtl/UNIT.sv)")
    parser.add_argument("--seed", help="text that seeds the draw (default the unit name)")
    parser.add_argument("--replace", nargs="+", metavar="ID",
                        help="rows of this unit whose line is gone; they leave the table and the "
                        "same number of new rows is drawn")
    args = parser.parse_args()

    files = [Path(name) for name in (args.files or [f"rtl/{args.unit}.sv"])]
    seed = args.seed or args.unit
    control_wanted = (args.count + 1) // 2 if args.control is None else args.control

    rows = read_table()
    taken = set()
    if args.replace:
        leaving = [row for row in rows if row["id"] in args.replace]
        if len(leaving) != len(args.replace) or any(row["unit"] != args.unit for row in leaving):
            sys.exit(f"draw: {' '.join(args.replace)} are not all rows of {args.unit}")
        for row in leaving:
            text = Path(row["file"]).read_text(encoding="utf-8") if Path(row["file"]).is_file() else ""
            if any(line.strip() == row["old"] for line in text.splitlines()):
                sys.exit(f"draw: the line of {row['id']} is still there; only a gone line leaves")
        args.count = len(leaving)
        seed = f"{seed}:{'/'.join(args.replace)}"
        remove_rows(args.replace)
        rows = read_table()
        taken = {(row["file"], row["old"]) for row in rows}
    elif any(row["unit"] == args.unit for row in rows):
        sys.exit(f"draw: {args.unit} already has rows in {TABLE}; a unit is drawn once")

    # candidate lines, one per row of the shuf input
    candidates = {}
    for path in files:
        if not path.is_file():
            sys.exit(f"draw: {path} is missing")
        for number, text in logic_lines(path):
            if (str(path), text.strip()) in taken:
                continue
            choice = choose_operator(seed, path, number, text)
            if choice:
                candidates[f"{path}:{number}"] = (path, number, text, choice)
    if len(candidates) < args.count:
        sys.exit(f"draw: only {len(candidates)} candidate lines for {args.count} mutants")

    source = random_source(seed)
    try:
        shuffled = subprocess.run(["shuf", f"--random-source={source}"],
                                  input="\n".join(candidates) + "\n", capture_output=True,
                                  text=True, check=True).stdout.split()
    finally:
        source.unlink()

    # take control and data lines in shuffled order until each share is full
    chosen = []
    wanted = {"control": control_wanted, "data": args.count - control_wanted}
    spare = []
    for key in shuffled:
        path, number, text, (operator, new) = candidates[key]
        kind = classify(text, new)
        entry = (path, number, text, new, kind)
        if wanted[kind] > 0:
            wanted[kind] -= 1
            chosen.append(entry)
        else:
            spare.append(entry)
    shortfall = args.count - len(chosen)
    if shortfall:
        print(f"draw: too few lines of one kind; {shortfall} taken from the other")
        chosen += spare[:shortfall]

    number_id = next_id(rows)
    new_table = not TABLE.is_file()
    with open(TABLE, "a", encoding="utf-8", newline="") as handle:
        if new_table:
            handle.write(TABLE_HEADER)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        if new_table:
            writer.writeheader()
        for path, number, text, new, kind in chosen:
            row = {"id": f"M{number_id:03d}", "unit": args.unit, "file": str(path),
                   "line": number, "old": text.strip(), "new": new.strip(), "kind": kind,
                   "test": args.test}
            writer.writerow(row)
            print(f"{row['id']} {path}:{number} {kind}: {row['old']}  ->  {row['new']}")
            number_id += 1


if __name__ == "__main__":
    main()
