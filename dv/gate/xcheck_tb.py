#!/usr/bin/env python3
# ============================================================================
# xcheck_tb.py  Writes the reset X-check testbench of a netlist
# ============================================================================

import argparse
import re
import sys

# Outputs whose value must be known out of reset: handshakes, core controls,
# Q-Channel requests, interrupts, error and mode status. Payloads, including
# the last flag of a beat and the flags of a monitor record, only matter while
# their valid is asserted, so their unknown bits are listed, not failed.
CONTROL = re.compile(
    r"(_valid_o|_ready_o|_irq_o|_rst_no|_clk_en_o|_halt_o|_resume_o|_inv_o|"
    r"_qreqn_o|_pready_o|_pslverr_o|^err_[pn]_o|^safe_state_o|^mode_o)$")
RECORD_FLAG = re.compile(r"^mon_(rd|csr|trap)_valid_o$")

# Idle inputs: no request from the cores, the memory or APB, every ready
# asserted and every Q-Channel in the running state
IDLE_ONES = re.compile(r"_ready_i$|^core_qacceptn_i$")

RESET_CYCLES = 8
CHECK_CYCLES = 64
HALF_PERIOD = 1250


def ports(netlist, top):
    found = []
    inside = False
    for line in netlist:
        if re.match(rf"\s*module\s+{re.escape(top)}\s*\(", line):
            inside = True
            continue
        if inside and line.strip().startswith("endmodule"):
            break
        match = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;", line) if inside else None
        if match:
            width = abs(int(match[2]) - int(match[3])) + 1 if match[2] else 1
            found.append((match[1], match[4], width))
    if not found:
        sys.exit(f"no ports of {top} found")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", default="opk_tmr_top")
    parser.add_argument("--name", required=True)
    args = parser.parse_args()

    with open(args.netlist) as netlist:
        port_list = ports(netlist, args.top)
    names = {name for _, name, _ in port_list}
    for needed in ("clk_i", "rst_ni"):
        if needed not in names:
            sys.exit(f"{args.top} has no port {needed}")
    outputs = [(name, width) for kind, name, width in port_list if kind == "output"]
    control = [(name, width) for name, width in outputs
               if CONTROL.search(name) and not RECORD_FLAG.match(name)]
    payload = [(name, width) for name, width in outputs if (name, width) not in control]
    if not control:
        sys.exit("no control output found")

    out = []
    out.append("// Written by dv/gate/xcheck_tb.py from the synthesized netlist\n")
    out.append("`timescale 1ps / 1ps\n")
    out.append("module opk_gate_xcheck_tb;\n")
    out.append("  reg clk_i = 1'b0;\n  reg rst_ni = 1'bx;\n")
    for kind, name, width in port_list:
        if kind == "input" and name not in ("clk_i", "rst_ni"):
            value = "{%d{1'b1}}" % width if IDLE_ONES.search(name) else "{%d{1'b0}}" % width
            out.append(f"  reg [{width - 1}:0] {name} = {value};\n")
        elif kind == "output":
            out.append(f"  wire [{width - 1}:0] {name};\n")
    connections = ",\n".join(f"    .{name}({name})" for _, name, _ in port_list)
    out.append(f"  {args.top} dut (\n{connections}\n  );\n")
    out.append(f"  always #{HALF_PERIOD} clk_i = ~clk_i;\n")
    out.append("  integer control_x = 0, payload_x = 0, reset_x = 0, cycle;\n")

    out.append("  task automatic check_outputs(input integer phase);\n")
    for name, _ in control:
        out.append(f"    if (^{name} === 1'bx) begin\n"
                   f"      if (phase == 0) reset_x = reset_x + 1;\n"
                   f"      else control_x = control_x + 1;\n"
                   f"      if (control_x + reset_x <= 20)\n"
                   f"        $display(\"X %s cycle %0d %s = %b\", phase == 0 ? \"reset\" : \"run\", cycle, \"{name}\", {name});\n"
                   f"    end\n")
    for name, _ in payload:
        out.append(f"    if (phase == 1 && ^{name} === 1'bx) payload_x = payload_x + 1;\n")
    out.append("  endtask\n")

    out.append("  task automatic list_payload;\n")
    for name, _ in payload:
        out.append(f"    if (^{name} === 1'bx) $display(\"X payload {name} = %b\", {name});\n")
    out.append("  endtask\n")

    out.append(f"""  initial begin
    cycle = 0;
    repeat (4) @(posedge clk_i);
    #100 rst_ni = 1'b0;
    repeat ({RESET_CYCLES}) @(posedge clk_i);
    @(negedge clk_i);
    check_outputs(0);
    #100 rst_ni = 1'b1;
    for (cycle = 1; cycle <= {CHECK_CYCLES}; cycle = cycle + 1) begin
      @(negedge clk_i);
      check_outputs(1);
    end
    list_payload();
    $display("MEASURE gate_xcheck_{args.name} control outputs {len(control)}, payload outputs {len(payload)}, payload X samples %0d", payload_x);
    $display("RESULT gate_reset_x_{args.name} %s control X samples in reset %0d, after release %0d over {CHECK_CYCLES} cycles",
             (control_x == 0 && reset_x == 0) ? "PASS" : "FAIL", reset_x, control_x);
    $finish;
  end
endmodule
""")
    sys.stdout.write("".join(out))


if __name__ == "__main__":
    main()
