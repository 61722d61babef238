#!/usr/bin/env python3
# ============================================================================
# gate_count.py  Per-unit flops and clock gates on the free-running clock
# ============================================================================

import argparse
import json
import sys
from collections import defaultdict

ICG = "ICGx1_ASAP7_75t_R"
TOP = "opk_tmr_top"
# The units sit below these two instances, whose own glue counts as top
HALVES = ("u_vote_path", "u_control")


def is_flop(kind):
    return kind.startswith("$") and ("dff" in kind.lower() or "DFF" in kind)


def walk(modules, name, free, unit, rows):
    """Counts flops and clock gates below one instance. free holds the bits
    of the module that carry the free-running clock."""
    for cell_name, cell in modules[name]["cells"].items():
        kind = cell["type"]
        pins = cell["connections"]
        if kind == ICG:
            rows[unit][2] += 1
            rows[unit][3] += bool(set(pins["CLK"]) & free)
        elif is_flop(kind):
            width = len(pins.get("Q", []))
            rows[unit][0] += width
            if set(pins.get("CLK", pins.get("C", []))) & free:
                rows[unit][1] += width
        elif kind in modules and not modules[kind].get("attributes", {}).get("blackbox"):
            ports = modules[kind]["ports"]
            child_free = set()
            for port, bits in pins.items():
                for index, bit in enumerate(bits):
                    if bit in free:
                        child_free.add(ports[port]["bits"][index])
            child_unit = unit
            if unit == "top" and cell_name not in HALVES:
                child_unit = cell_name
            walk(modules, kind, child_free, child_unit, rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    modules = json.load(open(args.netlist))["modules"]
    rows = defaultdict(lambda: [0, 0, 0, 0])
    if TOP in modules and "clk_i" in modules[TOP]["ports"]:
        walk(modules, TOP, set(modules[TOP]["ports"]["clk_i"]["bits"]), "top", rows)

    if not rows:
        print(f"RESULT gate_count_{args.build} FAIL no module with a clock")
        return 1

    print(f"{'unit':<18} {'flops':>7} {'ungated':>8} {'gates':>6} {'on clock':>9}")
    total = [0, 0, 0, 0]
    for unit in sorted(rows):
        row = rows[unit]
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:<18} {row[0]:>7} {row[1]:>8} {row[2]:>6} {row[3]:>9}")
    print(f"{'total':<18} {total[0]:>7} {total[1]:>8} {total[2]:>6} {total[3]:>9}")
    print(f"RESULT gate_count_{args.build} PASS flops {total[0]} ungated {total[1]} "
          f"gates {total[2]} on_clock {total[3]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
