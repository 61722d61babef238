#!/usr/bin/env python3
# ============================================================================
# flop_table.py  Per-unit flop, clock gate and timing summary
# ============================================================================

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

TOP = "opk_tmr_top"
UNITS = [
    "u_vote_path.u_input_dist", "u_vote_path.u_retire_align", "u_vote_path.u_wb_voter",
    "u_vote_path.u_bus_voter", "u_vote_path.u_rollback", "u_control.u_shadow_state",
    "u_control.u_resync", "u_control.u_mode_pwr", "u_control.u_fault_class",
    "u_control.u_cfg_regs", "u_control.u_err_sig",
]
FLOP_BITS_LIMIT = 4096
# Slot rings read at the decision slot and at the close slot in the same
# cycle. The RAM macro has one read port, so they stay in flops.
TWO_READ_RING = "read at the decision and the close slot in one cycle, macro has one read port"
# Merge overlays of the large build, a word per slot and beat. The overlay of
# a beat is read in the cycle the beat arrives, addressed by its ID.
BEAT_READ = "read in the cycle its beat arrives, macro read data comes a cycle after the address"
FLOP_ARRAY_EXCEPTIONS = {
    ("u_vote_path.u_retire_align", "g_core[].g_slot[].g_lane[].entry_q"): TWO_READ_RING,
    ("u_vote_path.u_bus_voter", "u_aw_lane.slot_q"):                      TWO_READ_RING,
    ("u_vote_path.u_bus_voter", "u_ar_lane.slot_q"):                      TWO_READ_RING,
    ("u_vote_path.u_bus_voter", "u_w_lane.slot_q"):                       TWO_READ_RING,
    ("u_vote_path.u_rollback.u_read_merge", "slot_overlay_q"):            BEAT_READ,
}
MACRO = "fakeregfile_128x64"
MACRO_BITS = 128 * 64
CHECKS = ("setup", "hold")


def param_int(value):
    if isinstance(value, int):
        return value
    return int(value, 2)


def is_design(modules, kind):
    return kind in modules and "blackbox" not in modules[kind].get("attributes", {})


def instances(modules, module, path=""):
    """Yield (path, module name) for the module and every kept submodule."""
    yield path, module
    for name, cell in modules[module]["cells"].items():
        if is_design(modules, cell["type"]):
            child = f"{path}.{name}" if path else name
            yield from instances(modules, cell["type"], child)


def unit_of(path):
    for unit in UNITS:
        if path == unit or path.startswith(unit + "."):
            return unit
    return "(top level)"


def bit_names(module):
    # A register that drives an output port through an assign shares its bits
    # with the port, so a name that is no port wins, to keep struct fields in
    # their register.
    ports = module.get("ports", {})
    names = {}
    for name, net in module["netnames"].items():
        rank = (name.startswith("$"), name in ports)
        for bit in net["bits"]:
            if isinstance(bit, int) and (bit not in names or rank < names[bit][1]):
                names[bit] = (name, rank)
    return names


# ----------------------------------------------------------------------------
# Mapped netlist
# ----------------------------------------------------------------------------

def mapped_counts(netlist):
    modules = netlist["modules"]
    rows = {}
    for path, module in instances(modules, TOP):
        row = defaultdict(int)
        cells = modules[module]["cells"].values()
        gated_clocks = set()
        for cell in cells:
            if cell["type"].startswith("ICG"):
                gated_clocks.update(cell["connections"]["GCLK"])
        for cell in cells:
            kind = cell["type"]
            if is_design(modules, kind):
                continue
            row["cells"] += 1
            if kind.startswith("DFF"):
                row["flops"] += 1
                if cell["connections"]["CLK"][0] in gated_clocks:
                    row["gated"] += 1
            elif kind.startswith("ICG"):
                row["icgs"] += 1
            elif kind == MACRO:
                row["macros"] += 1
        rows[path] = row
    return rows


# ----------------------------------------------------------------------------
# Word-level arrays
# ----------------------------------------------------------------------------

def coarse_arrays(coarse):
    modules = coarse["modules"]
    arrays = defaultdict(int)
    for path, module in instances(modules, TOP):
        names = bit_names(modules[module])
        for cell_name, cell in modules[module]["cells"].items():
            kind = cell["type"]
            if kind == "$mem_v2":
                memid = cell["parameters"]["MEMID"].lstrip("\\")
                bits = param_int(cell["parameters"]["WIDTH"]) * param_int(cell["parameters"]["SIZE"])
                arrays[(path, memid)] += bits
            elif kind.startswith("$") and ("dff" in kind or kind == "$ff"):
                for bit in cell["connections"]["Q"]:
                    name = names.get(bit, (cell_name, None))[0]
                    # Generate copies of one register count as one array
                    base = re.sub(r"\[\d+\]", "[]", name.lstrip("\\"))
                    base = re.sub(r"(\[\])+$", "", base)
                    arrays[(path, base)] += 1
    return arrays


# ----------------------------------------------------------------------------
# Liberty area
# ----------------------------------------------------------------------------

def read_area(stat_file):
    """Return the area of each kept module by instance path, and the total."""
    areas = {}
    total = None
    pattern = re.compile(r"Chip area for (top )?module '\\([^']+)': ([0-9.]+)")
    for line in stat_file.read_text().splitlines():
        match = pattern.search(line)
        if not match:
            continue
        name = match.group(2)
        path = name.split(f"${TOP}.", 1)[1] if f"${TOP}." in name else ""
        if match.group(1):
            total = float(match.group(3))
        else:
            areas[path] = float(match.group(3))
    if total is None or not areas:
        sys.exit("flop_table: no chip area in stat.txt")
    return areas, total


# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

def read_timing(sta_file):
    timing = {}
    paths = []
    for line in sta_file.read_text().splitlines():
        fields = line.split()
        if fields[0] == "path" and len(fields) == 6:
            paths.append((float(fields[1]), int(fields[2]), fields[3], fields[4], fields[5]))
        elif len(fields) == 2 and fields[0].endswith(("_wns", "_tns")):
            timing[fields[0]] = float(fields[1])
        elif len(fields) == 2 and fields[0].endswith(("_violations", "_checked")):
            timing[fields[0]] = int(fields[1])
        else:
            sys.exit(f"flop_table: unparsed STA line: {line}")
    missing = {f"{check}_{item}" for check in CHECKS for item in ("wns", "tns", "violations")}
    missing.add("recovery_checked")
    missing -= timing.keys()
    if missing or not paths:
        sys.exit(f"flop_table: STA summary incomplete, missing {sorted(missing) or 'paths'}")
    return timing, paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--dir", required=True, type=Path)
    args = parser.parse_args()

    with open(args.dir / "netlist.json") as handle:
        rows = mapped_counts(json.load(handle))
    with open(args.dir / "coarse.json") as handle:
        arrays = coarse_arrays(json.load(handle))
    timing, paths = read_timing(args.dir / "sta.txt")
    areas, total_area = read_area(args.dir / "stat.txt")
    missing = sorted(set(rows) - set(areas))
    if missing:
        sys.exit(f"flop_table: no area for {missing}")
    for path, row in rows.items():
        row["area"] = areas[path]

    # Per unit
    units = defaultdict(lambda: defaultdict(int))
    for path, row in rows.items():
        for key, value in row.items():
            units[unit_of(path)][key] += value
    total = defaultdict(int)
    for row in units.values():
        for key, value in row.items():
            total[key] += value

    build = args.build
    print(f"== {build}")
    print(f"{'unit':<44} {'cells':>8} {'flops':>8} {'icgs':>6} {'gated':>8} {'share':>6} {'macros':>6} "
          f"{'area um2':>10}")
    order = UNITS + ["(top level)"]
    for unit in order:
        row = units[unit]
        share = row["gated"] / row["flops"] if row["flops"] else 0.0
        print(f"{unit:<44} {row['cells']:>8} {row['flops']:>8} {row['icgs']:>6} "
              f"{row['gated']:>8} {share:>6.1%} {row['macros']:>6} {row['area']:>10.1f}")
        for path in sorted(p for p in rows if p and unit_of(p) == unit and p != unit):
            sub = rows[path]
            print(f"  {path:<42} {sub['cells']:>8} {sub['flops']:>8} {sub['icgs']:>6} "
                  f"{sub['gated']:>8} {'':>6} {sub['macros']:>6} {sub['area']:>10.1f}")
    share = total["gated"] / total["flops"] if total["flops"] else 0.0
    print(f"{'total':<44} {total['cells']:>8} {total['flops']:>8} {total['icgs']:>6} "
          f"{total['gated']:>8} {share:>6.1%} {total['macros']:>6} {total['area']:>10.1f}")
    if abs(total["area"] - total_area) > 0.01 * total_area:
        sys.exit(f"flop_table: unit areas add up to {total['area']:.1f}, stat gives {total_area:.1f}")

    # Arrays above the flop limit
    print(f"arrays above {FLOP_BITS_LIMIT} bits")
    large_flops = 0
    for (path, name), bits in sorted(arrays.items(), key=lambda item: -item[1]):
        if bits <= FLOP_BITS_LIMIT:
            continue
        reason = FLOP_ARRAY_EXCEPTIONS.get((path, name))
        if reason:
            print(f"  flops  {bits:>7}  {path}.{name} (accepted: {reason})")
        else:
            large_flops += 1
            print(f"  flops  {bits:>7}  {path}.{name}")
    for path, row in sorted(rows.items()):
        if row["macros"]:
            print(f"  macro  {row['macros'] * MACRO_BITS:>7}  {path} ({row['macros']} x {MACRO})")

    # Timing
    for check in CHECKS:
        print(f"{check:<9} WNS {timing[check + '_wns']:>9.1f} ps  TNS {timing[check + '_tns']:>12.1f} ps  "
              f"failing endpoints {timing[check + '_violations']}")
    if timing["recovery_checked"]:
        print("recovery and removal checked, but not summarized here")
    else:
        print("recovery and removal not checked before placement: rst_ni is an unbuffered net")
    print(f"{'slack':>9} {'depth':>5}  units crossed; startpoint -> endpoint")
    for slack, depth, units_crossed, start, end in paths:
        print(f"{slack:>9.1f} {depth:>5}  {units_crossed}; {start} -> {end}")

    print(f"MEASURE synth_{build} cells={total['cells']} flops={total['flops']} "
          f"icgs={total['icgs']} gated={total['gated']} macros={total['macros']} "
          f"area_um2={total_area:.1f}")
    for check in CHECKS:
        print(f"RESULT synth_{build}_{check} {'PASS' if timing[check + '_wns'] >= 0 else 'FAIL'}")
    print(f"RESULT synth_{build}_flop_arrays {'FAIL' if large_flops else 'PASS'}")


if __name__ == "__main__":
    main()
