#!/usr/bin/env python3
# ============================================================================
# check_header.py: compare the C register header with the documented map
# ============================================================================
"""Check sw/agr_regs.h against the register tables of doc/interface.rst.

The register map section holds list-tables of registers (Offset, Name, Access,
Reset, Description) and one "<NAME> fields" list-table per register with fields
(Bits, Field, Access, Reset, Description). Every documented offset and field
must appear in the header with the same value, and every offset, shift and mask
macro of the header must be documented. Exit status 0 means they agree.
"""

import argparse
import ast
import re
import sys
from pathlib import Path

REGISTER_HEADER = ["Offset", "Name", "Access", "Reset", "Description"]
FIELD_HEADER = ["Bits", "Field", "Access", "Reset", "Description"]
SECTION_TITLE = "register map"
MAX_PORTS = 8
SKIPPED_FIELDS = {"", "-", "RESERVED"}
ADORNMENT = re.compile(r"^([=\-~^\"'`#*+:.])\1{2,}\s*$")


class CheckError(Exception):
    pass


# ============================================================================
# reStructuredText
# ============================================================================
def section_lines(lines):
    """Return the lines of the register map section."""
    styles = []
    titles = []
    for index in range(1, len(lines)):
        match = ADORNMENT.match(lines[index])
        text = lines[index - 1].strip()
        if not match or not text or ADORNMENT.match(lines[index - 1]):
            continue
        if len(lines[index].rstrip()) < len(text):
            continue
        overline = index >= 2 and lines[index - 2].rstrip() == lines[index].rstrip()
        style = (match.group(1), overline)
        if style not in styles:
            styles.append(style)
        titles.append((index - 2 if overline else index - 1, styles.index(style), text))

    for number, (start, level, text) in enumerate(titles):
        name = re.sub(r"^[\d.]+\s+", "", text).strip().lower()
        if name != SECTION_TITLE:
            continue
        end = len(lines)
        for later_start, later_level, _ in titles[number + 1:]:
            if later_level <= level:
                end = later_start
                break
        return lines[start:end], start
    raise CheckError('no section titled "Register map"')


def clean_cell(text):
    text = text.replace("``", "").replace("`", "").replace("**", "")
    return re.sub(r"\s+", " ", text).strip()


def parse_list_tables(lines, first_line, path):
    """Yield (title, header, rows, line number) for every list-table."""
    index = 0
    while index < len(lines):
        match = re.match(r"^(\s*)\.\. list-table::\s*(.*)$", lines[index])
        if not match:
            index += 1
            continue
        indent = len(match.group(1))
        title = clean_cell(match.group(2))
        line_number = first_line + index + 1
        where = f"{path}:{line_number}"
        body = []
        index += 1
        while index < len(lines):
            line = lines[index]
            if line.strip() and len(line) - len(line.lstrip()) <= indent:
                break
            body.append(line)
            index += 1

        header_rows = 0
        rows = []
        cell_indent = None
        for line in body:
            stripped = line.strip()
            if not stripped:
                continue
            option = re.match(r"^:([\w-]+):\s*(.*)$", stripped)
            if option and not rows:
                if option.group(1) == "header-rows":
                    header_rows = int(option.group(2))
                continue
            row_match = re.match(r"^(\s*)\* - ?(.*)$", line)
            cell_match = re.match(r"^(\s*)- ?(.*)$", line)
            if row_match:
                rows.append([row_match.group(2)])
                cell_indent = len(row_match.group(1)) + 2
            elif cell_match and rows and len(cell_match.group(1)) == cell_indent:
                rows[-1].append(cell_match.group(2))
            elif rows and rows[-1]:
                rows[-1][-1] += " " + stripped
            else:
                raise CheckError(f"{where}: cannot parse list-table body: {stripped}")
        rows = [[clean_cell(cell) for cell in row] for row in rows]
        if header_rows != 1 or not rows:
            raise CheckError(f"{where}: list-table {title!r} needs one header row")
        width = len(rows[0])
        for row in rows:
            if len(row) != width:
                raise CheckError(f"{where}: list-table {title!r} has a ragged row {row}")
        yield title, rows[0], rows[1:], line_number


def parse_offset(text, where):
    match = re.fullmatch(r"0x([0-9A-Fa-f]{3})", text)
    if match:
        return int(match.group(1), 16), 0
    match = re.fullmatch(r"0x([0-9A-Fa-f]{3})\s*\+\s*(\d+)\s*\*\s*p", text)
    if match:
        return int(match.group(1), 16), int(match.group(2))
    raise CheckError(f"{where}: bad offset {text!r}")


def parse_bits(text, where):
    match = re.fullmatch(r"(\d+):(\d+)", text)
    if match:
        high, low = int(match.group(1)), int(match.group(2))
    elif re.fullmatch(r"\d+", text):
        high = low = int(text)
    else:
        raise CheckError(f"{where}: bad bit range {text!r}")
    if high < low or high > 31:
        raise CheckError(f"{where}: bad bit range {text!r}")
    return low, ((1 << (high - low + 1)) - 1) << low


def read_document(path):
    """Return ({name: (base, stride)}, {(register, field): (shift, mask)})."""
    if not path.is_file():
        raise CheckError(f"{path}: document not found")
    lines = path.read_text(encoding="utf-8").splitlines()
    section, start = section_lines(lines)
    registers = {}
    field_tables = []
    for title, header, rows, line_number in parse_list_tables(section, start, path):
        where = f"{path}:{line_number}"
        if header == REGISTER_HEADER:
            for row in rows:
                name = re.sub(r"\(p\)$", "", row[1]).strip()
                if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
                    raise CheckError(f"{where}: bad register name {row[1]!r}")
                if name in registers:
                    raise CheckError(f"{where}: register {name} documented twice")
                registers[name] = parse_offset(row[0], where)
        elif header == FIELD_HEADER:
            match = re.fullmatch(r"([A-Z][A-Z0-9_]*) fields", title)
            if not match:
                raise CheckError(f"{where}: field table title {title!r} is not '<NAME> fields'")
            field_tables.append((match.group(1), rows, where))
        else:
            raise CheckError(f"{where}: table {title!r} has an unknown header {header}")
    if not registers:
        raise CheckError(f"{path}: no register table in the register map")

    fields = {}
    for register, rows, where in field_tables:
        if register not in registers:
            raise CheckError(f"{where}: fields of undocumented register {register}")
        for row in rows:
            name = row[1].upper()
            if name in SKIPPED_FIELDS:
                continue
            if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
                raise CheckError(f"{where}: bad field name {row[1]!r}")
            if (register, name) in fields:
                raise CheckError(f"{where}: field {register}.{name} documented twice")
            fields[(register, name)] = parse_bits(row[0], where)
    return registers, fields


# ============================================================================
# C header
# ============================================================================
def evaluate(expression, port, where):
    text = re.sub(r"\(\s*uint32_t\s*\)", "", expression)
    text = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uUlL]*\b", r"\1", text)
    try:
        tree = ast.parse(text, mode="eval")
    except SyntaxError as error:
        raise CheckError(f"{where}: cannot evaluate {expression!r}") from error

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id == "p" and port is not None:
            return port
        if isinstance(node, ast.BinOp):
            left, right = walk(node.left), walk(node.right)
            operators = {
                ast.Add: lambda a, b: a + b,
                ast.Sub: lambda a, b: a - b,
                ast.Mult: lambda a, b: a * b,
                ast.LShift: lambda a, b: a << b,
                ast.BitOr: lambda a, b: a | b,
            }
            if type(node.op) in operators:
                return operators[type(node.op)](left, right)
        raise CheckError(f"{where}: cannot evaluate {expression!r}")

    return walk(tree)


def read_header(path):
    """Return ({name: (base, stride)}, {(prefix, kind): value})."""
    if not path.is_file():
        raise CheckError(f"{path}: header not found")
    offsets = {}
    fields = {}
    pattern = re.compile(r"^\s*#\s*define\s+AGR_(\w+?)(\(\s*(\w+)\s*\))?\s+(.+?)\s*$")
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        match = pattern.match(line)
        if not match:
            continue
        name, parameter, body = match.group(1), match.group(3), match.group(4)
        body = re.sub(r"\s*//.*$", "", body)
        where = f"{path}:{number}"
        if name.endswith("_OFFSET"):
            register = name[: -len("_OFFSET")]
            if parameter is None:
                offsets[register] = (evaluate(body, None, where), 0)
            elif parameter == "p":
                base = evaluate(body, 0, where)
                stride = evaluate(body, 1, where) - base
                for port in range(MAX_PORTS):
                    if evaluate(body, port, where) != base + stride * port:
                        raise CheckError(f"{where}: AGR_{name} is not linear in the port")
                offsets[register] = (base, stride)
            else:
                raise CheckError(f"{where}: AGR_{name} must take the port as p")
        elif name.endswith("_SHIFT") or name.endswith("_MASK"):
            prefix, kind = name.rsplit("_", 1)
            if parameter is not None:
                raise CheckError(f"{where}: AGR_{name} must not take a parameter")
            fields[(prefix, kind)] = evaluate(body, None, where)
    return offsets, fields


# ============================================================================
# Comparison
# ============================================================================
def describe(offset):
    base, stride = offset
    return f"0x{base:03X} + {stride}*p" if stride else f"0x{base:03X}"


def compare(registers, doc_fields, offsets, header_fields):
    errors = []
    for name, value in sorted(registers.items()):
        if name not in offsets:
            errors.append(f"AGR_{name}_OFFSET missing")
        elif offsets[name] != value:
            errors.append(f"AGR_{name}_OFFSET is {describe(offsets[name])}, documented {describe(value)}")
    for name in sorted(set(offsets) - set(registers)):
        errors.append(f"AGR_{name}_OFFSET is not documented")

    expected = {}
    for (register, field), (shift, mask) in doc_fields.items():
        expected[(f"{register}_{field}", "SHIFT")] = shift
        expected[(f"{register}_{field}", "MASK")] = mask
    for key, value in sorted(expected.items()):
        macro = f"AGR_{key[0]}_{key[1]}"
        if key not in header_fields:
            errors.append(f"{macro} missing")
        elif header_fields[key] != value:
            errors.append(f"{macro} is 0x{header_fields[key]:X}, documented 0x{value:X}")
    for key in sorted(set(header_fields) - set(expected)):
        errors.append(f"AGR_{key[0]}_{key[1]} is not documented")
    return errors


def main():
    root = Path(__file__).resolve().parents[2]
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--doc", type=Path, default=root / "doc" / "interface.rst")
    parser.add_argument("--header", type=Path, default=root / "sw" / "agr_regs.h")
    arguments = parser.parse_args()
    try:
        registers, doc_fields = read_document(arguments.doc)
        offsets, header_fields = read_header(arguments.header)
    except CheckError as error:
        print(f"check_header: {error}", file=sys.stderr)
        return 1
    errors = compare(registers, doc_fields, offsets, header_fields)
    for error in errors:
        print(f"check_header: {error}", file=sys.stderr)
    if errors:
        return 1
    print(f"check_header: {len(registers)} registers and {len(doc_fields)} fields agree")
    print("TEST PASSED check_header")
    return 0


if __name__ == "__main__":
    sys.exit(main())
