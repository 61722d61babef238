#!/usr/bin/env python3
# ============================================================================
# power_table.py  Clocked flops per unit from the power windows
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

WINDOWS = ("traffic", "idle")
UNITS = [
    "u_input_dist", "u_deliver_line", "u_align_line", "u_retire_align", "u_wb_voter",
    "u_bus_voter", "u_rollback", "u_store_hold", "u_read_merge", "u_shadow_state",
    "u_csr", "u_resync", "u_mode_pwr", "u_fault_class", "u_cfg_regs", "u_err_sig", "top",
]
LABEL = {
    "u_deliver_line": "``u_input_dist`` delay line ``u_deliver_line``",
    "u_align_line": "``u_input_dist`` delay line ``u_align_line``",
    "u_store_hold": "``u_rollback`` store-hold buffer ``u_store_hold``",
    "u_read_merge": "``u_rollback`` read merge ``u_read_merge``",
    "u_csr": "``u_shadow_state`` shadow CSR words ``u_csr``",
    "top": "Top level",
}
LINE = re.compile(
    r"^flops (\S+)\s+(\S+)\s+(\d+) flops\s+(\d+) clocked\s+([0-9.]+) flops per cycle")


def read_window(path, window):
    rows = {}
    for line in path.read_text().splitlines():
        match = LINE.match(line)
        if not match:
            if line.startswith("flops "):
                sys.exit(f"{path}: unparsed line: {line}")
            continue
        if match[1] != window:
            sys.exit(f"{path}: line of window {match[1]}, {window} expected")
        rows[match[2]] = (int(match[3]), int(match[4]), float(match[5]))
    if not rows:
        sys.exit(f"{path}: no flops lines")
    return rows


def number(value):
    return f"{value:,}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="power output folder of one build")
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    folder = Path(args.dir)
    data = {window: read_window(folder / f"{window}.txt", window) for window in WINDOWS}
    groups = [unit for unit in UNITS if unit in data["traffic"] or unit in data["idle"]]
    extra = sorted((set(data["traffic"]) | set(data["idle"])) - set(UNITS))
    if extra:
        sys.exit(f"unknown groups: {' '.join(extra)}")
    for unit in groups:
        counts = {data[window].get(unit, (None,))[0] for window in WINDOWS}
        if len(counts) != 1 or None in counts:
            sys.exit(f"{unit}: flop count differs between the windows")

    print(f"Flops clocked per unit, {args.build} build (written by syn/power_table.py)")
    print()
    print(".. list-table::")
    print("   :header-rows: 1")
    print("   :widths: 34 10 10 12 10 12")
    print()
    print("   * - Unit")
    print("     - Flops")
    print("     - Clocked, traffic")
    print("     - Flop cycles per cycle, traffic")
    print("     - Clocked, idle")
    print("     - Flop cycles per cycle, idle")
    totals = [0, 0, 0.0, 0, 0.0]
    for unit in groups:
        flops, clocked_traffic, cycles_traffic = data["traffic"][unit]
        _, clocked_idle, cycles_idle = data["idle"][unit]
        for index, value in enumerate(
                (flops, clocked_traffic, cycles_traffic, clocked_idle, cycles_idle)):
            totals[index] += value
        print(f"   * - {LABEL.get(unit, f'``{unit}``')}")
        print(f"     - {number(flops)}")
        print(f"     - {number(clocked_traffic)}")
        print(f"     - {cycles_traffic:,.1f}")
        print(f"     - {number(clocked_idle)}")
        print(f"     - {cycles_idle:,.1f}")
    print("   * - Total")
    print(f"     - {number(totals[0])}")
    print(f"     - {number(totals[1])}")
    print(f"     - {totals[2]:,.1f}")
    print(f"     - {number(totals[3])}")
    print(f"     - {totals[4]:,.1f}")


if __name__ == "__main__":
    main()
