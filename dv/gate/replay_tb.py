#!/usr/bin/env python3
# ============================================================================
# replay_tb.py  Writes the port replay testbench of a netlist
# ============================================================================

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from xcheck_tb import ports  # noqa: E402

RESET_CODES = {"0": 0, "1": 1, "p": 2}
MISMATCH_LINES = 10


class DumpError(Exception):
    pass


# ----------------------------------------------------------------------------
# Dump
# ----------------------------------------------------------------------------

def read_dump(path):
    try:
        with open(path) as dump:
            lines = dump.read().split("\n")
    except OSError as error:
        raise DumpError(f"cannot read {path}: {error.strerror}")
    if lines and lines[-1] == "":
        lines.pop()
    if not lines or lines[0] != "opk_port_dump 1":
        raise DumpError(f"{path}:1: not a port dump")

    fields = []
    number = 1
    for number, line in enumerate(lines[1:], 2):
        if line == "cycles":
            break
        match = re.fullmatch(r"(input|output) (\w+) ([1-9]\d*)", line)
        if not match:
            raise DumpError(f"{path}:{number}: bad port line '{line[:60]}'")
        fields.append((match[1], match[2], int(match[3])))
    else:
        raise DumpError(f"{path}: no cycles line")
    if not fields:
        raise DumpError(f"{path}: no ports")

    rows = []
    end = None
    for number, line in enumerate(lines[number:], number + 1):
        if end is not None:
            raise DumpError(f"{path}:{number}: line after the end line")
        if line.startswith("end "):
            match = re.fullmatch(r"end (\d+)", line)
            if not match or int(match[1]) != len(rows):
                raise DumpError(f"{path}:{number}: end line '{line}' after {len(rows)} cycles")
            end = int(match[1])
            continue
        tokens = line.split(" ")
        if len(tokens) != len(fields) + 2:
            raise DumpError(f"{path}:{number}: {len(tokens)} fields, {len(fields) + 2} expected")
        if tokens[0] != str(len(rows)):
            raise DumpError(f"{path}:{number}: cycle '{tokens[0][:20]}', {len(rows)} expected")
        if tokens[1] not in RESET_CODES:
            raise DumpError(f"{path}:{number}: reset field '{tokens[1][:20]}'")
        values = []
        for (kind, name, width), token in zip(fields, tokens[2:]):
            if len(token) != (width + 3) // 4 or not re.fullmatch(r"[0-9a-f]+", token):
                raise DumpError(f"{path}:{number}: {name} '{token[:40]}' is not {width}-bit hex")
            value = int(token, 16)
            if value >> width:
                raise DumpError(f"{path}:{number}: {name} '{token[:40]}' wider than {width} bits")
            values.append(value)
        rows.append((RESET_CODES[tokens[1]], values))
    if end is None:
        raise DumpError(f"{path}: no end line after {len(rows)} cycles")
    if not rows:
        raise DumpError(f"{path}: no cycles")
    return fields, rows


def match_ports(netlist_ports, fields):
    netlist = {(kind, name, width) for kind, name, width in netlist_ports
               if name not in ("clk_i", "rst_ni")}
    dump = set(fields)
    problems = [f"netlist only: {kind} {name} {width}" for kind, name, width in sorted(netlist - dump)]
    problems += [f"dump only: {kind} {name} {width}" for kind, name, width in sorted(dump - netlist)]
    if len(dump) != len(fields):
        problems.append("dump lists a port twice")
    if problems:
        raise DumpError("ports differ: " + "; ".join(problems[:8]))


# ----------------------------------------------------------------------------
# Vectors
# ----------------------------------------------------------------------------

# One line per cycle: cycle, reset code, inputs, expected outputs, each bus in
# the order of the header with the first port in the top bits
def write_vectors(path, fields, rows):
    inputs = [index for index, field in enumerate(fields) if field[0] == "input"]
    outputs = [index for index, field in enumerate(fields) if field[0] == "output"]
    input_bits = sum(fields[index][2] for index in inputs)
    output_bits = sum(fields[index][2] for index in outputs)

    def pack(values, indices):
        word = 0
        for index in indices:
            word = (word << fields[index][2]) | values[index]
        return word

    with open(path, "w") as vectors:
        for cycle, (reset, values) in enumerate(rows):
            vectors.write(f"{cycle} {reset} {pack(values, inputs):0{(input_bits + 3) // 4}x} "
                          f"{pack(values, outputs):0{(output_bits + 3) // 4}x}\n")
    return inputs, outputs, input_bits, output_bits


# ----------------------------------------------------------------------------
# Payload qualifiers
# ----------------------------------------------------------------------------

# A payload output of a channel (m_aw_addr_o of m_aw_valid_o) is split into
# one element per valid bit, and a field of a monitor record (mon_rd_idx_o)
# takes both mon_valid_o and mon_rd_valid_o. An element is compared only in
# the cycles where its recorded valid bits are high. Payload flops have no
# reset, so the RTL run starts them at random values where the netlist is
# unknown, and synthesis replaces such a flop by a constant where every value
# it loads has the same bit (core_sw_index_o). Differences in the other cycles
# are counted.
def qualify(fields, outputs):
    names = {fields[index][1]: fields[index][2] for index in outputs}
    qualifiers = {}
    for name, width in names.items():
        prefixes = [name[:position] for position in range(len(name)) if name[position] == "_"]
        valids = [f"{prefix}_valid_o" for prefix in prefixes]
        valids = [valid for valid in valids if valid != name and valid in names]
        if valids and len({names[valid] for valid in valids}) == 1 and width % names[valids[0]] == 0:
            qualifiers[name] = valids
    return qualifiers


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

def testbench(args, fields, cycles, inputs, outputs, input_bits, output_bits):
    half = args.period // 2
    out = []
    out.append("// Written by dv/gate/replay_tb.py from the synthesized netlist and a port dump\n")
    out.append("`timescale 1ps / 1ps\n")
    out.append("module opk_gate_replay_tb;\n")
    out.append(f"  localparam integer Cycles     = {cycles};\n")
    out.append(f"  localparam integer InputBits  = {input_bits};\n")
    out.append(f"  localparam integer OutputBits = {output_bits};\n")
    out.append(f"  localparam integer Period     = {2 * half};\n\n")

    out.append("  reg clk_i  = 1'b0;\n  reg rst_ni = 1'bx;\n")
    out.append("  reg  [InputBits-1:0]  stimulus = {InputBits{1'bx}};\n")
    out.append("  reg  [OutputBits-1:0] expected;\n")
    out.append("  reg  [InputBits-1:0]  next_stimulus;\n")
    out.append("  reg  [OutputBits-1:0] next_expected;\n")
    out.append("  wire [OutputBits-1:0] seen;\n")
    for index in inputs + outputs:
        _, name, width = fields[index]
        out.append(f"  wire [{width - 1}:0] {name};\n")
    names = ", ".join(fields[index][1] for index in inputs)
    out.append(f"  assign {{{names}}} = stimulus;\n")
    names = ", ".join(fields[index][1] for index in outputs)
    out.append(f"  assign seen = {{{names}}};\n\n")

    connections = ",\n".join(f"    .{name}({name})" for name in
                             ["clk_i", "rst_ni"] + [fields[index][1] for index in inputs + outputs])
    out.append(f"  {args.top} dut (\n{connections}\n  );\n\n")
    out.append(f"  always #{half} clk_i = ~clk_i;\n\n")

    # Activity window
    if args.vcd:
        out.append(f"""  // The window holds the last {args.window} cycles of the record. It opens and closes
  // 1 ps after a falling edge, where neither the clock nor an input changes.
  localparam integer WindowStart = {cycles - args.window};

  initial begin
    #(WindowStart * Period + 1);
    $dumpfile("{args.vcd}");
    $dumpvars(0, dut);
  end

""")

    # Compare per port
    offsets = {}
    low = output_bits
    for index in outputs:
        _, name, width = fields[index]
        offsets[name] = (low - 1, low - width)
        low -= width
    qualifiers = qualify(fields, outputs)
    widths = {fields[index][1]: fields[index][2] for index in outputs}
    out.append("  integer cycle, compared = 0, mismatches = 0, valid_elements = 0, invalid_differs = 0;\n")
    out.append("  string  first_mismatch = \"\", bad_text = \"\";\n\n")
    out.append(f"""  task automatic report(input string port, input string expected_bits, input string seen_bits);
    begin
      mismatches = mismatches + 1;
      if (mismatches == 1)
        first_mismatch = $sformatf(", first cycle %0d %s expected %s seen %s", cycle, port,
                                   expected_bits, seen_bits);
      if (mismatches <= {MISMATCH_LINES})
        $display("MISMATCH cycle %0d %s expected %s seen %s", cycle, port, expected_bits, seen_bits);
    end
  endtask

""")
    out.append("  initial begin\n")
    for name in sorted(qualifiers):
        out.append(f"    $display(\"QUALIFIED {name} by {' '.join(qualifiers[name])}\");\n")
    out.append("  end\n\n")
    out.append("  task automatic compare_outputs;\n")
    for index in outputs:
        _, name, width = fields[index]
        high, low = offsets[name]
        valids = qualifiers.get(name)
        if valids is None:
            out.append(f"    if (seen[{high}:{low}] !== expected[{high}:{low}])\n"
                       f"      report(\"{name}\", $sformatf(\"%h\", expected[{high}:{low}]), $sformatf(\"%h\", seen[{high}:{low}]));\n")
            continue
        count = widths[valids[0]]
        step = width // count
        for element in range(count):
            top, bottom = low + (element + 1) * step - 1, low + element * step
            label = name if count == 1 else f"{name}[{element}]"
            active = " && ".join(f"expected[{offsets[valid][1] + element}]" for valid in valids)
            out.append(f"    if ({active}) begin\n"
                       f"      valid_elements = valid_elements + 1;\n"
                       f"      if (seen[{top}:{bottom}] !== expected[{top}:{bottom}])\n"
                       f"        report(\"{label}\", $sformatf(\"%h\", expected[{top}:{bottom}]),\n"
                       f"               $sformatf(\"%h\", seen[{top}:{bottom}]));\n"
                       f"    end else if (seen[{top}:{bottom}] !== expected[{top}:{bottom}]) begin\n"
                       f"      invalid_differs = invalid_differs + 1;\n"
                       f"    end\n")
    out.append("  endtask\n\n")

    name = args.name
    window_end = ""
    if args.vcd:
        window_end = f"""    if (!bad_line) begin
      #(Cycles * Period + 1 - $time);
      $display("MEASURE gate_window_{name} cycles {args.window}, from %0t to %0t ps",
               WindowStart * Period + 1, $time);
    end
"""
    out.append(f"""  integer fd, count, line_cycle, reset_code, bad_line = 0, reset_cycles = 0;

  initial begin
    fd = $fopen("{args.vectors}", "r");
    if (fd == 0) begin
      $display("RESULT gate_replay_{name} FAIL cannot open {args.vectors}");
      $finish;
    end

    for (cycle = 0; cycle < Cycles && !bad_line; cycle = cycle + 1) begin
      // Inputs 1 ps after the previous rising edge
      #((cycle == 0 ? 1 : cycle * Period - {half - 1}) - $time);
      count = $fscanf(fd, "%d %d %h %h\\n", line_cycle, reset_code, next_stimulus, next_expected);
      if (count != 4 || line_cycle != cycle || reset_code > 2) begin
        $display("BAD vector line %0d: %0d fields, cycle %0d, reset %0d", cycle + 1, count,
                 line_cycle, reset_code);
        bad_line = 1;
        bad_text = ", bad vector line";
      end else begin
        stimulus = next_stimulus;
        expected = next_expected;
        if (reset_code == 2) begin
          rst_ni = 1'b0;
          #1 rst_ni = 1'b1;
        end else begin
          rst_ni = reset_code[0];
        end

        // Outputs 1 ps before the rising edge
        #((cycle * Period + {half - 1}) - $time);
        if (reset_code == 0) begin
          reset_cycles = reset_cycles + 1;
        end else begin
          compare_outputs();
          compared = compared + 1;
        end
      end
    end
    if (!bad_line && $fscanf(fd, "%d", line_cycle) != -1) begin
      $display("BAD vector file longer than %0d cycles", Cycles);
      bad_line = 1;
      bad_text = ", vector file too long";
    end

    $display("MEASURE gate_replay_{name} cycles %0d, compared %0d, in reset %0d, outputs {len(outputs)} ({output_bits} bits, {len(qualifiers)} compared while valid), inputs {len(inputs) + 1} ({input_bits + 1} bits), valid payload samples %0d",
             cycle, compared, reset_cycles, valid_elements);
    $display("RESULT gate_replay_{name} %s cycles compared %0d of %0d, outputs {len(outputs)}, mismatches %0d, payload differing while not valid %0d%s%s",
             (!bad_line && mismatches == 0 && compared > 0) ? "PASS" : "FAIL",
             compared, Cycles, mismatches, invalid_differs, first_mismatch, bad_text);
{window_end}    $finish;
  end

endmodule
""")
    return "".join(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", default="opk_tmr_top")
    parser.add_argument("--dump", required=True)
    parser.add_argument("--vectors", required=True, help="vector file to write")
    parser.add_argument("--name", required=True)
    parser.add_argument("--out", required=True, help="testbench to write")
    parser.add_argument("--period", type=int, default=10, help="clock period in ps")
    parser.add_argument("--vcd", help="activity dump of the window to write")
    parser.add_argument("--window", type=int, default=0, help="cycles at the end of the record to dump")
    args = parser.parse_args()
    if args.period < 4 or args.period % 2:
        sys.exit("replay_tb.py: the period must be even and at least 4 ps")
    if bool(args.vcd) != (args.window > 0):
        sys.exit("replay_tb.py: --vcd and --window go together")

    with open(args.netlist) as netlist:
        netlist_ports = ports(netlist, args.top)
    try:
        fields, rows = read_dump(args.dump)
        match_ports(netlist_ports, fields)
        if args.window > len(rows):
            raise DumpError(f"window of {args.window} cycles in a record of {len(rows)}")
    except DumpError as error:
        sys.exit(f"replay_tb.py: {error}")

    inputs, outputs, input_bits, output_bits = write_vectors(args.vectors, fields, rows)
    with open(args.out, "w") as out:
        out.write(testbench(args, fields, len(rows), inputs, outputs, input_bits, output_bits))
    print(f"{len(rows)} cycles, {len(inputs)} inputs, {len(outputs)} outputs")


if __name__ == "__main__":
    main()
