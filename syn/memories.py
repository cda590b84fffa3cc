#!/usr/bin/env python3
# =============================================================================
# memories.py
# Memory table and macro area budget by unit
# =============================================================================

import argparse
import json
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LANES_DEFAULT = 16
FLOP_BITS_MAX = 4096

# Macro area budgets in square millimetres. The lane budget holds for each lane.
BUDGETS = {"lane": 1.5, "rate": 8.0, "t2": 5.0, "dwt": 4.0}
TOTAL_BUDGET = 45.0

UNITS = {
    "u_ctrl": "ctrl",
    "u_ingest": "ingest",
    "u_dwt": "dwt",
    "u_quant": "quant",
    "u_cbsched": "cbsched",
    "g_lane": "lane",
    "u_rate": "rate",
    "u_t2": "t2",
    "u_cs": "cs",
    "u_a_rd_arb": "a_rd_arb",
    "u_a_wr_arb": "a_wr_arb",
    "u_b_rd_arb": "b_rd_arb",
    "u_b_wr_arb": "b_wr_arb",
}

MEMORY = re.compile(r"hd_memory (\S+) (1p|2p|fifo) depth (\d+) width (\d+) (flops|macros)$")
TILE = re.compile(r"hd_macro (\S+) (1p|2p) depth (\d+) width (\d+) "
                  r"macro (\d+)x(\d+) cols (\d+) rows (\d+) area (\d+)$")


def fail(message):
    # Exit status 2 means no table; 1 is kept for a budget that is missed.
    print(f"memories: {message}", file=sys.stderr)
    sys.exit(2)


# -----------------------------------------------------------------------------
# Macro areas from the PDK
# -----------------------------------------------------------------------------

def lef_areas():
    pdk = os.environ.get("PDK_ROOT")
    if not pdk:
        fail("PDK_ROOT is not set")
    lef_dir = Path(pdk) / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "lef"
    areas = {}
    for lef in sorted(lef_dir.glob("RM_IHPSG13_*.lef")):
        name = re.match(r"RM_IHPSG13_(1P|2P)_(\d+)x(\d+)_", lef.name)
        size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", lef.read_text(), re.M)
        if not name or not size:
            fail(f"unparsed LEF {lef}")
        masked = "_bm_bist" in lef.name
        key = (name.group(1).lower(), int(name.group(2)), int(name.group(3)), masked)
        areas[key] = (lef.stem, float(size.group(1)) * float(size.group(2)))
    if not areas:
        fail(f"no SRAM LEF in {lef_dir}")
    return areas


# -----------------------------------------------------------------------------
# Wrapper instances from an elaboration with HD_MACROS
# -----------------------------------------------------------------------------

def elaborate(params):
    command = ["slang", "--top", "hd_top", "-D", "HD_MACROS", "-D", "HD_MEMORY_TABLE",
               "-f", "rtl/hd_top.f", "rtl/lib/hd_ram_macro_pkg.sv", "rtl/lib/hd_ram_1p_macro.sv",
               "rtl/lib/hd_ram_2p_macro.sv", "--disable-instance-caching",
               "--ignore-unknown-modules", "--diag-location=false", "--diag-source=false"]
    for param in params:
        command += ["-G", param]
    try:
        run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=600)
    except (OSError, subprocess.TimeoutExpired) as error:
        fail(f"slang did not run: {error}")
    output = run.stdout + run.stderr
    if run.returncode != 0 or "Build succeeded" not in output:
        fail("elaboration failed:\n" + output[-3000:])
    return output


def memories(output, areas):
    found = {}
    tiles = []
    for raw in output.splitlines():
        marker = re.search(r"\bhd_(memory|macro) ", raw)
        if not marker:
            continue
        text = raw[marker.start():].strip()
        match = (MEMORY if marker.group(1) == "memory" else TILE).match(text)
        if not match:
            fail(f"unparsed line: {raw}")
        if marker.group(1) == "memory":
            path, kind, depth, width, mapping = match.group(1, 2, 3, 4, 5)
            found[path] = {"kind": kind, "depth": int(depth), "width": int(width),
                           "flops": mapping == "flops", "tiles": []}
        else:
            tiles.append(match)
    if not found:
        fail("no hd_memory line in the elaboration")

    # A tile belongs to the wrapper instance above its g_macro block.
    for match in sorted(tiles, key=lambda m: ".g_rest." in m.group(1)):
        path, kind = match.group(1, 2)
        wrapper = path.split(".g_macro.")[0]
        if wrapper not in found or found[wrapper]["flops"]:
            fail(f"macro tile {path} of no mapped wrapper")
        cell_depth, cell_width, cols, rows, area = (int(v) for v in match.group(5, 6, 7, 8, 9))
        key = (kind, cell_depth, cell_width, True)
        if key not in areas:
            key = (kind, cell_depth, cell_width, False)
        if key not in areas:
            fail(f"{path}: no LEF for {kind} {cell_depth}x{cell_width}")
        name, lef_area = areas[key]
        if abs(lef_area - area) > 1.0:
            fail(f"{name}: area {area} in hd_ram_macro_pkg, {lef_area:.0f} in its LEF")
        found[wrapper]["tiles"].append((name, cell_depth, cell_width, cols * rows, lef_area))
    for path, entry in found.items():
        if not entry["flops"] and not entry["tiles"]:
            fail(f"{path} is mapped to no macro")
    return found


def unit_of(path):
    parts = path.split(".")
    if parts[0] != "hd_top" or len(parts) < 2:
        fail(f"memory outside hd_top: {path}")
    base = re.sub(r"\[\d+\]$", "", parts[1])
    if base not in UNITS:
        fail(f"memory in no known unit: {path}")
    local = ".".join(parts[2:])
    lane = re.match(r"g_lane\[(\d+)\]", parts[1])
    return UNITS[base], (int(lane.group(1)) if base == "g_lane" and lane else None), local


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def natural(text):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", text)]


def describe(entry):
    if entry["flops"]:
        return "flops", 0, 0.0
    parts = []
    count = 0
    area = 0.0
    for name, depth, width, number, each in entry["tiles"]:
        parts.append(f"{number} x {entry['kind'].upper()} {depth}x{width}")
        count += number
        area += number * each
    return " + ".join(parts), count, area


def report(found, lanes):
    units = {}
    lane_tables = {}
    for path, entry in found.items():
        unit, lane, local = unit_of(path)
        if unit == "lane":
            lane_tables.setdefault(lane, {})[local] = entry
        else:
            units.setdefault(unit, {})[local] = entry
    if lane_tables:
        shapes = {lane: sorted((local, e["depth"], e["width"], describe(e)[0])
                               for local, e in table.items())
                  for lane, table in lane_tables.items()}
        first = min(shapes)
        if any(shape != shapes[first] for shape in shapes.values()):
            fail("the lanes differ in their memories")
        if len(lane_tables) != lanes:
            fail(f"{len(lane_tables)} lanes hold memories, expected {lanes}")
        units["lane"] = lane_tables[first]

    order = list(UNITS.values())
    problems = []
    notes = []
    totals = []
    table = {}
    print("Memories by unit (macro areas from the PDK's LEF sizes, one lane shown)")
    for unit in order:
        print(f"\n{unit}")
        print(f"  {'instance':48} {'port':>4} {'depth':>6} {'width':>6} {'bits':>8}  "
              f"{'macros chosen':30} {'macros':>6} {'area um2':>10}")
        unit_macros = 0
        unit_area = 0.0
        table.setdefault(unit, {"memories": []})
        for local in sorted(units.get(unit, {}), key=natural):
            entry = units[unit][local]
            text, count, area = describe(entry)
            bits = entry["depth"] * entry["width"]
            # The flow refuses a larger array that Yosys infers as a memory,
            # which a wrapper's array is and a FIFO's register vector is not.
            if entry["flops"] and bits > FLOP_BITS_MAX:
                message = f"{unit}.{local} keeps {bits} bits in flops"
                if entry["kind"] == "fifo":
                    notes.append(message)
                else:
                    problems.append(message)
            print(f"  {local:48} {entry['kind']:>4} {entry['depth']:6} {entry['width']:6} "
                  f"{bits:8}  {text:30} {count:6} {area:10.0f}")
            table[unit]["memories"].append(
                {"instance": local, "port": entry["kind"], "depth": entry["depth"],
                 "width": entry["width"], "bits": bits, "mapping": text, "macros": count,
                 "area": area})
            unit_macros += count
            unit_area += area
        print(f"  {'total':48} {'':4} {'':6} {'':6} {'':8}  {'':30} {unit_macros:6} "
              f"{unit_area:10.0f}")
        instances = lanes if unit == "lane" else 1
        totals.append((unit, instances, unit_macros, unit_area / 1e6))
        table[unit].update({"instances": instances, "macros": unit_macros,
                            "area_mm2": unit_area / 1e6, "budget_mm2": BUDGETS.get(unit)})

    print("\nMacro area by unit against the budget")
    print(f"{'unit':10} {'count':>5} {'macros':>7} {'mm2 each':>9} {'mm2':>8} {'budget':>8}  result")
    grand_macros = 0
    grand_area = 0.0
    for unit, instances, macros, area in totals:
        budget = BUDGETS.get(unit)
        verdict = ""
        if budget is not None:
            verdict = "pass" if area <= budget else "FAIL"
            if area > budget:
                problems.append(f"{unit} holds {area:.2f} mm2 of macros against {budget} mm2")
        budget_text = f"{budget:8.2f}" if budget is not None else f"{'':8}"
        print(f"{unit:10} {instances:5} {instances * macros:7} {area:9.2f} {instances * area:8.2f} "
              f"{budget_text}  {verdict}")
        grand_macros += instances * macros
        grand_area += instances * area
    verdict = "pass" if grand_area <= TOTAL_BUDGET else "FAIL"
    if grand_area > TOTAL_BUDGET:
        problems.append(f"the build holds {grand_area:.2f} mm2 of macros against {TOTAL_BUDGET} mm2")
    print(f"{'total':10} {'':5} {grand_macros:7} {'':9} {grand_area:8.2f} {TOTAL_BUDGET:8.2f}  {verdict}")
    for note in notes:
        print(f"note: {note}")
    return problems, {"units": table, "macros": grand_macros, "area_mm2": grand_area,
                      "budget_mm2": TOTAL_BUDGET}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-G", dest="params", action="append", default=[],
                        help="top-level parameter, for example NUM_CODERS=8")
    parser.add_argument("--json", type=Path, help="also write the table to this file")
    args = parser.parse_args()
    lanes = LANES_DEFAULT
    for param in args.params:
        name, _, value = param.partition("=")
        if name == "NUM_CODERS":
            lanes = int(value)
    problems, table = report(memories(elaborate(args.params), lef_areas()), lanes)
    if args.json:
        args.json.write_text(json.dumps(table, indent=1) + "\n")
    for problem in problems:
        print(f"memories: {problem}", file=sys.stderr)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
