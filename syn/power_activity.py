#!/usr/bin/env python3
# ============================================================================
# power_activity.py  RTL activity of one window mapped onto the netlist
# ============================================================================

import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

# ----------------------------------------------------------------------------
# Liberty
# ----------------------------------------------------------------------------

CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)")
PIN = re.compile(r"^\s*pin\s*\(\s*\"?([\w\[\]]+)\"?\s*\)")
BUS = re.compile(r"^\s*bus\s*\(\s*\"?(\w+)\"?\s*\)")
DIRECTION = re.compile(r"^\s*direction\s*:\s*\"?(\w+)\"?")
FUNCTION = re.compile(r"^\s*function\s*:\s*\"?\(?\s*([\w!]+)\s*\)?\"?")
STATE = re.compile(r"^\s*(ff|latch|ff_bank|latch_bank|statetable)\s*\(")
CLOCK_GATE = re.compile(r"^\s*clock_gating_integrated_cell\s*:")
MEMORY = re.compile(r"^\s*(memory|is_macro_cell)\s*[:(]")


class Cell:
    def __init__(self, name):
        self.name = name
        self.outputs = {}
        self.state = False
        self.clock_gate = False
        self.macro = False


def read_liberty(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        pin = None
        with opener(path, "rt") as stream:
            for line in stream:
                match = CELL.match(line)
                if match:
                    cell = cells.setdefault(match[1], Cell(match[1]))
                    pin = None
                    continue
                if cell is None:
                    continue
                match = PIN.match(line) or BUS.match(line)
                if match:
                    pin = match[1]
                    continue
                if STATE.match(line):
                    cell.state = True
                elif CLOCK_GATE.match(line):
                    cell.clock_gate = True
                elif MEMORY.match(line):
                    cell.macro = True
                elif pin is not None:
                    match = DIRECTION.match(line)
                    if match and match[1] == "output":
                        cell.outputs[pin] = None
                    match = FUNCTION.match(line)
                    if match and pin in cell.outputs:
                        cell.outputs[pin] = match[1]
    return cells


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

TOKEN = re.compile(r"\\(\S+)\s|(\w+)(?:\[(\d+)(?::(\d+))?\])?|(\d+)'[hbd]([0-9a-fA-FxXzZ]+)|([{},])")
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?=,\s*\.|$)", re.S)
DECLARATION = re.compile(r"^(wire|reg|input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)")
FLOP_NAME = re.compile(r"^(.*)\$_\w+_$")
FSM = re.compile(r"^Extracting FSM `\\(\S+)' from module `\\(\S+)'\.$")


def unescape(name):
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def bit_name(name, index):
    return name if index is None else f"{name}[{index}]"


class Module:
    def __init__(self, name):
        self.name = name
        self.widths = {}
        self.ports = []
        self.cells = []
        self.children = []
        self.assigns = []


def expand(text, widths):
    bits = []
    for match in TOKEN.finditer(text + " "):
        escaped, name, high, low, size, value, punct = match.groups()
        if punct:
            continue
        if escaped is not None:
            bits.append(escaped)
        elif size is not None:
            bits.extend([None] * int(size))
        elif name is not None:
            if high is not None:
                high = int(high)
                low = high if low is None else int(low)
                step = -1 if high >= low else 1
                bits.extend(bit_name(name, index) for index in range(high, low + step, step))
            elif name in widths and widths[name] is not None:
                high, low = widths[name]
                step = -1 if high >= low else 1
                bits.extend(bit_name(name, index) for index in range(high, low + step, step))
            else:
                bits.append(name)
    return bits


def read_netlist(path):
    modules = {}
    module = None
    text = Path(path).read_text()
    for statement in text.split(";"):
        statement = statement.strip()
        if not statement:
            continue
        if statement.startswith("/*"):
            statement = re.sub(r"/\*.*?\*/", "", statement, flags=re.S).strip()
        if statement.startswith("endmodule"):
            statement = statement[len("endmodule"):].strip()
            module = None
            if not statement:
                continue
        if statement.startswith("module "):
            name = unescape(re.match(r"module\s+(\\\S+\s|[^\s(]+)", statement)[1])
            module = modules.setdefault(name, Module(name))
            continue
        if module is None:
            continue
        match = DECLARATION.match(statement)
        if match:
            kind, high, low, name = match.groups()
            name = unescape(name)
            module.widths[name] = None if high is None else (int(high), int(low))
            if kind in ("input", "output", "inout"):
                module.ports.append((kind, name))
            continue
        if statement.startswith("assign "):
            left, right = statement[len("assign "):].split("=", 1)
            module.assigns.append((left, right))
            continue
        match = re.match(r"(\\\S+\s|\S+)\s+(\\\S+\s|\S+)\s*\((.*)\)\s*$", statement, re.S)
        if not match:
            sys.exit(f"{path}: unparsed statement in {module.name}: {statement[:120]}")
        kind = unescape(match[1])
        name = unescape(match[2])
        pins = {pin: expr for pin, expr in CONNECTION.findall(match[3].strip())}
        module.cells.append((kind, name, pins))
    return modules


# ----------------------------------------------------------------------------
# Activity dump
# ----------------------------------------------------------------------------

VAR = re.compile(r"\$var\s+\w+\s+(\d+)\s+(\S+)\s+(\S+)(?:\s+\[(\d+)(?::(\d+))?\])?\s+\$end")


def read_header(stream, scope):
    names = {}
    path = []
    for line in stream:
        line = line.strip()
        if line.startswith("$scope"):
            path.append(line.split()[2])
        elif line.startswith("$upscope"):
            path.pop()
        elif line.startswith("$var"):
            match = VAR.match(line)
            if not match:
                sys.exit(f"unparsed VCD line: {line}")
            width, code, name, high, low = match.groups()
            if path[:len(scope)] != scope:
                continue
            key = ".".join(path[len(scope):] + [name])
            if high is None:
                high = low = 0 if int(width) > 1 else None
            else:
                high = int(high)
                low = high if low is None else int(low)
            names[key] = (code, int(width), high, low)
        elif line.startswith("$enddefinitions"):
            return names
    sys.exit("VCD header has no end")


class Signal:
    __slots__ = ("width", "value", "since", "toggles", "high")

    def __init__(self, width):
        self.width = width
        self.value = None
        self.since = [0] * width
        self.toggles = [0.0] * width
        self.high = [0] * width


def changed_bits(old, new):
    if "x" in old or "z" in old or "x" in new or "z" in new:
        return [index for index, (a, b) in enumerate(zip(old, new)) if a != b]
    diff = int(old, 2) ^ int(new, 2)
    width = len(new)
    bits = []
    while diff:
        low = diff & -diff
        bits.append(width - low.bit_length())
        diff ^= low
    return bits


def count_changes(stream, wanted):
    # Only the changed bits of a value are visited, so the cost follows the
    # number of transitions and not the width of the signals
    signals = {code: Signal(width) for code, width in wanted.items()}
    time = 0
    start = None
    for line in stream:
        head = line[0]
        if head == "#":
            time = int(line[1:])
            if start is None:
                start = time
            continue
        if head in "bB":
            value, code = line[1:].split()
        elif head in "01xXzZ":
            value, code = head, line[1:].strip()
        elif head in "$\nrR":
            continue
        else:
            sys.exit(f"unparsed VCD line: {line.strip()}")
        signal = signals.get(code)
        if signal is None:
            continue
        value = value.lower()
        width = signal.width
        if len(value) < width:
            fill = value[0] if value[0] in "xz" else "0"
            value = fill * (width - len(value)) + value
        old = signal.value
        signal.value = value
        if old is None:
            for position in range(width):
                signal.since[position] = time
            continue
        for position in changed_bits(old, value):
            last = old[position]
            level = value[position]
            if last == "1":
                signal.high[position] += time - signal.since[position]
            signal.toggles[position] += 0.5 if (last in "xz" or level in "xz") else 1.0
            signal.since[position] = time
    if start is None:
        sys.exit("VCD has no value changes")
    for signal in signals.values():
        if signal.value is None:
            continue
        for position, level in enumerate(signal.value):
            if level == "1":
                signal.high[position] += time - signal.since[position]
    return signals, start, time


# ----------------------------------------------------------------------------
# Mapping
# ----------------------------------------------------------------------------

def split_bit(name):
    match = re.match(r"^(.*)\[(\d+)\]$", name)
    if match:
        return match[1], int(match[2])
    return name, None


def array_index(names):
    # Unpacked array elements by every prefix of their indices, so that
    # ring_data[0][5][0] is found from ring_data and from ring_data[0]
    arrays = defaultdict(list)
    for key, entry in names.items():
        indices = []
        base = key
        while True:
            match = re.match(r"^(.*)\[(\d+)\]$", base)
            if not match:
                break
            base = match[1]
            indices.insert(0, int(match[2]))
            arrays[base].append((tuple(indices), entry))
    for elements in arrays.values():
        elements.sort()
    return arrays


def lookup(names, arrays, key):
    base, index = split_bit(key)
    entry = names.get(base)
    if entry is not None and index is not None:
        code, width, high, low = entry
        if high is not None and min(high, low) <= index <= max(high, low):
            return code, width, index - low if high >= low else low - index
    entry = names.get(key)
    if entry is not None and entry[1] == 1:
        return entry[0], 1, 0

    # Yosys flattens the unpacked dimensions it does not keep as memory words
    # into one vector, with the first element in the top bits
    elements = arrays.get(base)
    if elements and index is not None:
        width = elements[0][1][1]
        if all(entry[1] == width and entry[3] == 0 for _, entry in elements):
            position = len(elements) - 1 - index // width
            if 0 <= position < len(elements):
                code, width, _, _ = elements[position][1]
                return code, width, index % width
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--vcd", required=True)
    parser.add_argument("--scope", required=True, help="dot path of the design in the VCD")
    parser.add_argument("--cycle", type=int, required=True, help="clock period in VCD time units")
    parser.add_argument("--clock", required=True, help="clock port, annotated from the SDC")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--synth-log", required=True, help="Yosys log of the netlist")
    parser.add_argument("--out", required=True)
    parser.add_argument("--unmatched", required=True)
    args = parser.parse_args()

    cells = read_liberty(args.liberty)
    modules = read_netlist(args.netlist)

    # Yosys recodes the state registers of the FSMs it extracts, so their
    # flops keep the register name but no longer its bits
    recoded = defaultdict(set)
    for line in Path(args.synth_log).read_text().splitlines():
        match = FSM.match(line)
        if match:
            recoded[match[2]].add(match[1])
    if args.top not in modules:
        sys.exit(f"{args.top} not in {args.netlist}")

    # Driver pins of each module and the names that carry their value. A flop
    # takes the name of its register bit and a macro output the read data bit
    # of its RAM wrapper. QN outputs carry the inverted register value.
    drivers = {}
    for module in modules.values():
        driven = {}
        names = {}
        for kind, name, pins in module.cells:
            cell = cells.get(kind)
            if cell is None:
                if kind not in modules:
                    sys.exit(f"{module.name}: cell {kind} in no Liberty file")
                continue
            state = (cell.state or cell.macro) and not cell.clock_gate
            for pin in cell.outputs:
                if pin not in pins:
                    continue
                bits = expand(pins[pin], module.widths)
                for position, bit in enumerate(bits):
                    if bit is None:
                        continue
                    index = len(bits) - 1 - position
                    port = pin if len(bits) == 1 else f"{pin}[{index}]"
                    driver = (name, port)
                    driven[bit] = driver
                    entry = names.setdefault(driver, (state, []))
                    match = FLOP_NAME.match(name)
                    slice_match = re.search(r"g_slice\[(\d+)\]", name)
                    if cell.macro and slice_match:
                        register = f"rdata_o[{int(slice_match[1]) * len(bits) + index}]"
                        entry[1].append(("flop", register, False))
                    elif state and match:
                        entry[1].append(("flop", match[1], pin.endswith("QN")))
                    entry[1].append(("net", bit, False))
        # Clock gates of opk_clock_gate keep the instance name, and their
        # enable is the en_i port of the RTL instance
        for kind, name, pins in module.cells:
            cell = cells.get(kind)
            if cell is not None and cell.clock_gate and name.endswith(".u_icg"):
                names[(name, "ENA")] = (False, [("gate", name[:-len(".u_icg")] + ".en_i", False)])

        for left, right in module.assigns:
            left_bits = expand(left, module.widths)
            right_bits = expand(right, module.widths)
            if len(left_bits) != len(right_bits):
                sys.exit(f"{module.name}: assign widths differ: {left} = {right}")
            for target, source in zip(left_bits, right_bits):
                if target is not None and source in driven:
                    names[driven[source]][1].append(("net", target, False))
        drivers[module.name] = names

    # Instance paths below the top
    paths = []
    pending = [("", args.top)]
    while pending:
        path, name = pending.pop()
        paths.append((path, name))
        for kind, child, _ in modules[name].cells:
            if kind in modules:
                pending.append((f"{path}/{child}" if path else child, kind))

    scope = args.scope.split(".")
    opener = gzip.open if args.vcd.endswith(".gz") else open
    with opener(args.vcd, "rt") as stream:
        rtl = read_header(stream, scope)
        arrays = array_index(rtl)

        # Every driver pin takes the first of its names that the VCD holds
        plan = []
        flops = 0
        flops_found = 0
        unmatched = []
        for path, name in paths:
            prefix = path.replace("/", ".")
            module = modules[name]
            for (instance, pin), (is_flop, candidates) in drivers[name].items():
                found = None
                for source, signal, inverted in candidates:
                    if re.match(r"^_\d+_$", signal) or split_bit(signal)[0] in recoded[name]:
                        continue
                    key = f"{prefix}.{signal}" if prefix else signal
                    hit = lookup(rtl, arrays, key)
                    if hit:
                        found = (source, hit, inverted)
                        break
                full = f"{path}/{instance}" if path else instance
                if is_flop:
                    flops += 1
                    if found:
                        flops_found += 1
                    else:
                        fsm = any(split_bit(signal)[0] in recoded[name] for _, signal, _ in candidates)
                        unmatched.append(f"{full}/{pin}{' recoded FSM state' if fsm else ''}")
                if found:
                    plan.append((full, pin, found))

        # Top-level input ports, except the clock
        for kind, port in modules[args.top].ports:
            if kind != "input" or port == args.clock:
                continue
            width = modules[args.top].widths[port]
            indices = [None] if width is None else \
                range(min(width), max(width) + 1)
            for index in indices:
                hit = lookup(rtl, arrays, bit_name(port, index))
                if hit:
                    plan.append(("", bit_name(port, index), ("port", hit, False)))

        wanted = {}
        for _, _, (_, (code, width, _), _) in plan:
            wanted[code] = width
        state, start, end = count_changes(stream, wanted)

    span = end - start
    if span <= 0:
        sys.exit("VCD window has no length")
    cycles = span / args.cycle
    counts = defaultdict(int)
    with open(args.out, "w") as out:
        out.write(f"# window {cycles:.0f} cycles\n")
        out.write(f"# flops {flops} matched {flops_found}\n")
        state_cells = sorted(name for name, cell in cells.items()
                             if (cell.state or cell.macro) and not cell.clock_gate)
        out.write(f"# state {' '.join(state_cells)}\n")
        for full, pin, (source, (code, _, position), inverted) in plan:
            signal = state[code]
            if signal.value is None:
                continue
            index = signal.width - 1 - position
            toggles = signal.toggles[index]
            high = signal.high[index]
            duty = high / span
            if inverted:
                duty = 1.0 - duty
            counts[source] += 1
            out.write(f"{source}\t{full}\t{pin}\t{toggles / cycles:.6g}\t{duty:.6g}\n")
    Path(args.unmatched).write_text("\n".join(unmatched) + ("\n" if unmatched else ""))
    print(f"activity {Path(args.vcd).stem} {cycles:.0f} cycles, {flops_found} of {flops} flop outputs "
          f"annotated, {counts['flop']} flop, {counts['net']} net, {counts['gate']} gate enable "
          f"and {counts['port']} port pins")


if __name__ == "__main__":
    main()
