#!/usr/bin/env python3
# ============================================================================
# lec_fault.py: plant one fault in a copy of a netlist
# ============================================================================
import argparse
import gzip
import re
import sys
from pathlib import Path

FAULT_NET = "lec_fault_net"
FAULT_CELL = "lec_fault_cell"
CELL_PATTERN = re.compile(r"([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*$", re.S)
PIN_PATTERN = re.compile(r"\.([A-Za-z_][\w$]*)\s*\(\s*(\\\S+\s|[^()]*?)\s*\)")
PORT_PATTERN = re.compile(r"^(input|output|inout)\s*(\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.*)$", re.S)
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "assign", "reg", "supply0",
            "supply1", "tri", "parameter", "localparam", "defparam"}


# ----------------------------------------------------------------------------
# Liberty
# ----------------------------------------------------------------------------
class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = {}
        self.sequential = False
        self.data = None
        self.area = 0.0


GROUP_PATTERN = re.compile(r"(\w+)\s*\(([^()]*)\)\s*\{")
ATTRIBUTE_PATTERN = re.compile(r"(\w+)\s*:\s*(\"[^\"]*\"|[^;]*)")


def read_liberty(path):
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    cells = {}
    stack = []
    cell = None
    pin = None

    # One group, closing brace or attribute a line, as the library writes them.
    # Table rows hold none of these and are passed over.
    for line in text.splitlines():
        line = line.strip()
        if line.endswith("{"):
            group = GROUP_PATTERN.match(line)
            if group is None:
                raise ValueError(f"{path}: group not read: {line[:80]}")
            kind, name = group.group(1), group.group(2).strip().strip('"')
            stack.append(kind)
            if kind == "cell" and len(stack) == 2:
                cell = cells.setdefault(name, Cell(name))
            elif kind == "pin" and cell is not None and len(stack) == 3:
                pin = name
            elif kind in ("ff", "latch", "ff_bank", "latch_bank", "statetable") and cell:
                cell.sequential = True
            continue
        if line.startswith("}"):
            for _ in range(line.count("}")):
                kind = stack.pop() if stack else None
                if kind == "cell":
                    cell = None
                elif kind == "pin":
                    pin = None
            continue
        if cell is None or len(stack) not in (2, 3) or ":" not in line:
            continue
        attribute = ATTRIBUTE_PATTERN.match(line)
        if attribute is None:
            continue
        key, value = attribute.group(1), attribute.group(2).strip().strip('"')
        if len(stack) == 2 and key == "area":
            cell.area = float(value)
        elif stack[-1] in ("ff", "latch"):
            data = re.fullmatch(r"!?\s*\(?\s*(\w+)\s*\)?", value)
            if key in ("next_state", "data_in") and data:
                cell.data = data.group(1)
        elif pin is not None:
            if key == "direction" and value == "input":
                cell.inputs.append(pin)
            elif key == "direction" and value == "output":
                cell.outputs.setdefault(pin, "")
            elif key == "function":
                cell.outputs[pin] = value
    return cells


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
class Instance:
    def __init__(self, cell, name, pins, span):
        self.cell = cell
        self.name = name
        self.pins = pins
        self.span = span


class Netlist:
    def __init__(self, text, top):
        self.text = text
        match = re.search(r"\bmodule\s+" + re.escape(top) + r"\b.*?\bendmodule\b", text, re.S)
        if match is None:
            raise ValueError(f"module {top} is not in the netlist")
        self.start, self.end = match.span()
        self.header = self.start + text[self.start:self.end].find(";") + 1
        self.inputs = []
        self.outputs = []
        self.instances = []
        self.assigns = []
        body = text[self.start:self.end]
        body_clean = re.sub(r"//[^\n]*|/\*.*?\*/", lambda m: " " * len(m.group(0)), body,
                            flags=re.S)
        header = body_clean.find(";")
        position = header + 1
        for statement in body_clean[header + 1:].split(";"):
            span = (self.start + position, self.start + position + len(statement))
            position += len(statement) + 1
            words = statement.strip()
            if not words or words.startswith("endmodule"):
                continue
            first = words.split()[0].split("(")[0]
            port = PORT_PATTERN.match(words)
            if port is not None:
                bits = self.bits(port.group(3), port.group(4), port.group(5))
                (self.outputs if port.group(1) == "output" else self.inputs).extend(bits)
            elif first == "assign":
                left, right = words[len("assign"):].split("=", 1)
                self.assigns.append((left.strip(), right.strip()))
            elif first in KEYWORDS:
                continue
            else:
                cell = CELL_PATTERN.match(words)
                if cell is None:
                    raise ValueError(f"statement not read: {words[:120]}")
                pins = {pin: net.strip() for pin, net in PIN_PATTERN.findall(cell.group(3))}
                self.instances.append(Instance(cell.group(1), cell.group(2), pins, span))

    @staticmethod
    def bits(msb, lsb, names):
        result = []
        for name in (word.strip() for word in names.split(",")):
            if msb is None:
                result.append(name)
            else:
                low, high = sorted((int(msb), int(lsb)))
                result.extend(f"{name}[{index}]" for index in range(low, high + 1))
        return result


def drivers(netlist, cells):
    table = {}
    for instance in netlist.instances:
        cell = cells.get(instance.cell)
        if cell is None:
            continue
        for pin in cell.outputs:
            net = instance.pins.get(pin)
            if net:
                table[net] = (instance, pin)
    return table


def fanin(net, netlist, cells, table, aliases):
    # Nets with no known driver are kept apart, so that a cone through a cell
    # missing from the libraries is never taken for a function of the inputs.
    gates = set()
    registers = set()
    inputs = set()
    unknown = set()
    pending = [net]
    seen = set()
    while pending:
        current = pending.pop()
        if current in seen:
            continue
        seen.add(current)
        if current in aliases:
            pending.append(aliases[current])
            continue
        if current in netlist.inputs:
            inputs.add(current)
            continue
        driver = table.get(current)
        if driver is None:
            if not re.fullmatch(r"\d*'[bB][01]+", current):
                unknown.add(current)
            continue
        instance, _ = driver
        cell = cells[instance.cell]
        if cell.sequential:
            registers.add(instance.name)
            continue
        gates.add(instance.name)
        for pin in cell.inputs:
            if pin in instance.pins:
                pending.append(instance.pins[pin])
            else:
                unknown.add(f"{instance.name}/{pin}")
    return gates, registers, inputs, unknown


# ----------------------------------------------------------------------------
# Edits
# ----------------------------------------------------------------------------
def rename_net(statement, old, new):
    return re.sub(r"(\.\w+\s*\(\s*)" + re.escape(old) + r"(?=\s*\))", lambda m: m.group(1) + new,
                  statement)


class Editor:
    def __init__(self, netlist):
        self.netlist = netlist
        self.changes = {}
        self.declared = []
        self.added = []

    def statement(self, instance):
        start, end = instance.span
        return self.changes.get(instance.span, self.netlist.text[start:end])

    def replace(self, instance, text):
        self.changes[instance.span] = text

    def declare(self, line):
        self.declared.append(line)

    def add(self, line):
        self.added.append(line)

    def write(self, path):
        text = self.netlist.text
        end = self.netlist.end - len("endmodule")
        # declarations ahead of every use
        header = self.netlist.header
        pieces = [text[:header], "\n"] + [line + "\n" for line in self.declared]
        cursor = header
        for (start, stop), replacement in sorted(self.changes.items()):
            pieces += [text[cursor:start], replacement]
            cursor = stop
        pieces.append(text[cursor:end])
        pieces += [line + "\n" for line in self.added]
        pieces.append(text[end:])
        path.write_text("".join(pieces))


def library_cell(cells, function, inputs):
    # smallest cell of that function
    names = sorted((cell.area, name) for name, cell in cells.items()
                   if not cell.sequential and len(cell.outputs) == 1
                   and sorted(cell.inputs) == sorted(inputs)
                   and list(cell.outputs.values())[0].replace(" ", "") in function)
    if not names:
        raise ValueError(f"no library cell of function {function[0]}")
    name = names[0][1]
    return name, list(cells[name].outputs)[0]


def reference(net):
    # an escaped name ends at white space
    return net + " " if net.startswith("\\") else net


def add_inverter(editor, cells, source, target):
    name, output = library_cell(cells, ("!A", "(!A)", "A'"), ["A"])
    editor.add(f"  {name} {FAULT_CELL} (.A({reference(source)}), .{output}({reference(target)}));")


# ----------------------------------------------------------------------------
# Fault kinds
# ----------------------------------------------------------------------------
def output_cones(netlist, cells, table, aliases):
    return [(bit, *fanin(bit, netlist, cells, table, aliases)) for bit in netlist.outputs]


def plant_port(netlist, cells, table, aliases, editor):
    # An output bit whose fan-in reaches only primary inputs is a function of
    # the inputs of the same cycle in both designs. Inverting it differs from
    # the RTL for every input, whatever the registers hold, so the checker
    # needs one frame and no register matching to refute it.
    cones = [(len(gates), bit, inputs) for bit, gates, registers, inputs, unknown
             in output_cones(netlist, cells, table, aliases)
             if inputs and not registers and not unknown]
    if not cones:
        raise ValueError("no output bit is a function of the inputs alone")
    _, bit, inputs = min(cones)
    for instance in netlist.instances:
        text = editor.statement(instance)
        renamed = rename_net(text, bit, FAULT_NET)
        if renamed != text:
            editor.replace(instance, renamed)
    for left, right in netlist.assigns:
        if bit in (left, right):
            raise ValueError(f"output bit {bit} is on an assign, which is not edited")
    editor.declare(f"  wire {FAULT_NET};")
    add_inverter(editor, cells, FAULT_NET, bit)
    return f"output {bit} inverted (fan-in {', '.join(sorted(inputs))})", [bit]


def plant_register(netlist, cells, table, aliases, editor, resets):
    # An output bit that shows one flip-flop through buffers and inverters
    # alone, where a reset input reaches the flip-flop's data input. That
    # synchronous reset makes the copy load the complement of the reset value,
    # so the port differs one cycle after any reset, whatever the other
    # registers hold.
    by_name = {instance.name: instance for instance in netlist.instances}
    cones = []
    for bit, gates, registers, inputs, unknown in output_cones(netlist, cells, table, aliases):
        if len(registers) != 1 or inputs or unknown:
            continue
        name = next(iter(registers))
        pin = cells[by_name[name].cell].data
        if not pin or not all(len(cells[by_name[gate].cell].inputs) == 1 for gate in gates):
            continue
        data_inputs = fanin(by_name[name].pins.get(pin), netlist, cells, table, aliases)[2]
        if data_inputs & set(resets):
            cones.append((len(gates), bit, name))
    if not cones:
        raise ValueError("no output bit shows a flip-flop with synchronous reset through buffers")
    _, bit, name = min(cones)
    instance = by_name[name]
    pin = cells[instance.cell].data
    net = instance.pins[pin]
    editor.replace(instance, rename_net(editor.statement(instance), net, FAULT_NET))
    editor.declare(f"  wire {FAULT_NET};")
    add_inverter(editor, cells, net, FAULT_NET)
    return f"data input {pin} of {instance.cell} {name} inverted (output {bit})", [bit]


SWAPS = {"xor": ("XOR2", "XNOR2"), "and": ("AND2", "OR2")}


def register_drivers(netlist, cells, table):
    # gates that drive a flip-flop's data input directly
    result = {}
    for instance in netlist.instances:
        cell = cells.get(instance.cell)
        if cell is None or not cell.sequential or not cell.data:
            continue
        driver = table.get(instance.pins.get(cell.data))
        if driver is not None:
            result.setdefault(driver[0].name, driver[0])
    return [result[name] for name in sorted(result)]


def plant_swap(netlist, cells, table, editor, family, instance_name):
    old, new = SWAPS[family]
    candidates = [item for item in register_drivers(netlist, cells, table)
                  if item.cell.startswith(old + "x")]
    if instance_name:
        candidates = [item for item in netlist.instances if item.name == instance_name]
    if not candidates:
        raise ValueError(f"no {old} gate drives a flip-flop")
    instance = candidates[0]
    swapped = new + instance.cell[len(old):]
    if swapped not in cells or sorted(cells[swapped].inputs) != sorted(cells[instance.cell].inputs):
        raise ValueError(f"{instance.cell} has no {new} counterpart")
    text = editor.statement(instance)
    editor.replace(instance, text.replace(instance.cell, swapped, 1))
    return f"{instance.cell} {instance.name} swapped for {swapped}", []


def plant_stuck(netlist, cells, table, editor, instance_name):
    candidates = [item for item in register_drivers(netlist, cells, table)
                  if item.cell.startswith("AND2x")]
    if instance_name:
        candidates = [item for item in netlist.instances if item.name == instance_name]
    if not candidates:
        raise ValueError("no AND2 gate drives a flip-flop")
    instance = candidates[0]
    pin = sorted(cells[instance.cell].inputs)[0]
    net = instance.pins[pin]
    tie, output = library_cell(cells, ("0",), [])
    editor.replace(instance, rename_net(editor.statement(instance), net, FAULT_NET))
    editor.declare(f"  wire {FAULT_NET};")
    editor.add(f"  {tie} {FAULT_CELL} (.{output}({FAULT_NET}));")
    return f"input {pin} of {instance.cell} {instance.name} stuck at 0", []


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--kind", choices=["port", "register", "xor", "and", "stuck"],
                        default="port")
    parser.add_argument("--instance", default="")
    parser.add_argument("--reset", action="append", default=[],
                        help="reset input, for the kind register")
    parser.add_argument("-o", "--out", type=Path, required=True)
    parser.add_argument("--points", type=Path, required=True,
                        help="written with the compare points that must differ")
    args = parser.parse_args()

    if not args.netlist.is_file():
        print(f"lec_fault: netlist {args.netlist} is missing")
        return 1
    if args.out.resolve() == args.netlist.resolve():
        print("lec_fault: the fault goes into a copy, not the netlist itself")
        return 1
    cells = {}
    try:
        for lib in args.lib:
            cells.update(read_liberty(lib))
        netlist = Netlist(args.netlist.read_text(), args.top)
        table = drivers(netlist, cells)
        aliases = {left: right for left, right in netlist.assigns}
        editor = Editor(netlist)
        if args.kind == "port":
            fault, points = plant_port(netlist, cells, table, aliases, editor)
        elif args.kind == "register":
            fault, points = plant_register(netlist, cells, table, aliases, editor, args.reset)
        elif args.kind == "stuck":
            fault, points = plant_stuck(netlist, cells, table, editor, args.instance)
        else:
            fault, points = plant_swap(netlist, cells, table, editor, args.kind, args.instance)
    except (OSError, ValueError) as error:
        print(f"lec_fault: {error}")
        return 1
    args.out.parent.mkdir(parents=True, exist_ok=True)
    editor.write(args.out)
    args.points.write_text("".join(point + "\n" for point in points))
    print(f"lec_fault: {fault}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
