#!/usr/bin/env python3
# =============================================================================
# summary.py
# Size, budget and worst-path tables of a synthesis run
# =============================================================================

import json
import re
import sys
from pathlib import Path

CLOCK_PERIOD = 15.625
LANES = 16
LANE_BUDGET = 60_000
DESIGN_BUDGET = 1_300_000
# Cells and flops of each of the rate and packet stages
STAGE_BUDGETS = {"rate": (90_000, 15_000), "t2": (90_000, 15_000)}


def fail(message):
    print(f"summary: {message}", file=sys.stderr)
    sys.exit(1)


def section(text, name):
    match = re.search(rf"==== {name}\n(.*?)(?=\n==== )", text, re.S)
    if not match:
        fail(f"no {name} section")
    return match.group(1)


# -----------------------------------------------------------------------------
# Cell counts from the hierarchical statistics
# -----------------------------------------------------------------------------

def is_flop(cell_type):
    return re.match(r"sg13g2_(s?df|dlh|dll)", cell_type) is not None


def is_macro(cell_type):
    return cell_type.startswith("RM_IHPSG13_")


class Hierarchy:
    """Standard cells, flops, macros and area of every module, with its children."""

    def __init__(self, path):
        try:
            stat = json.loads(path.read_text())
            self.modules = {name.lstrip("\\"): body for name, body in stat["modules"].items()}
        except (OSError, ValueError, KeyError) as error:
            fail(f"unreadable statistics {path}: {error}")
        self.memo = {}

    def children(self, module):
        counts = self.modules[module].get("num_cells_by_type", {})
        return {name.lstrip("\\"): n for name, n in counts.items() if name.lstrip("\\") in self.modules}

    def totals(self, module):
        if module in self.memo:
            return self.memo[module]
        body = self.modules[module]
        cells = flops = macros = 0
        area = float(body.get("area", 0.0))
        for cell_type, count in body.get("num_cells_by_type", {}).items():
            cell_type = cell_type.lstrip("\\")
            if cell_type in self.modules:
                continue
            # Units left as black boxes in the top glue are counted apart.
            if is_macro(cell_type):
                macros += count
            elif cell_type.startswith("sg13g2_"):
                cells += count
                flops += count if is_flop(cell_type) else 0
        # The area in the statistics already includes the sub-modules.
        for child, count in self.children(module).items():
            child_cells, child_flops, child_macros, _ = self.totals(child)
            cells += count * child_cells
            flops += count * child_flops
            macros += count * child_macros
        self.memo[module] = (cells, flops, macros, area)
        return self.memo[module]


# -----------------------------------------------------------------------------
# Timing reports
# -----------------------------------------------------------------------------

def worst_path(setup, names):
    start = re.search(r"^start (\S+)", names, re.M)
    end = re.search(r"^end (\S+)", names, re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", setup, re.M)
    if not start or not end or not slack:
        fail("setup report without a complete path")
    # Count gate levels, leaving out the launch and capture registers and the
    # buffers that the timing step inserted.
    body = setup[:setup.find("data arrival time")]
    depth = 0
    for instance, pin in re.findall(r"[v^] (\S+)/(\S+) \((?:sg13g2_|RM_IHPSG13_)", body):
        if pin in ("CLK", "Q", "D") or re.match(r"[AB]_", pin):
            continue
        if re.match(r"(gain|fanout|split|wire|max_cap|max_length)\d", instance.split("/")[-1]):
            continue
        depth += 1
    return start.group(1), end.group(1), float(slack.group(1)), depth


def timing(unit_dir):
    path = unit_dir / "timing.log"
    if not path.is_file():
        fail(f"no timing report {path}")
    text = path.read_text()
    start, end, slack, depth = worst_path(section(text, "setup"), section(text, "names"))
    hold = re.search(r"^worst slack min (-?[\d.]+)", section(text, "summary"), re.M)
    if not hold:
        fail(f"{unit_dir.name}: no hold summary")
    return text, start, end, slack, float(hold.group(1)), depth


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

# -----------------------------------------------------------------------------
# Memory table of syn/memories.py
# -----------------------------------------------------------------------------

def memory_table(build):
    path = build / "memories.json"
    try:
        table = json.loads(path.read_text())
        table["units"]
    except (OSError, ValueError, KeyError) as error:
        fail(f"unreadable memory table {path}: {error}")
    return table


def unit_memories(table, unit):
    return table["units"].get(unit, {"memories": [], "macros": 0, "area_mm2": 0.0})


def memory_report(unit, cells, flops, entry):
    lines = [f"\n{unit}: {cells} cells, {flops} flops, {entry['macros']} macros, "
             f"{entry['area_mm2']:.3f} mm2 of macros"]
    if not entry["memories"]:
        return "\n".join(lines)
    lines.append(f"  {'memory':48} {'port':>4} {'depth':>6} {'width':>6}  {'macros chosen':30} "
                 f"{'macros':>6} {'area um2':>10}")
    for memory in entry["memories"]:
        lines.append(f"  {memory['instance']:48} {memory['port']:>4} {memory['depth']:6} "
                     f"{memory['width']:6}  {memory['mapping']:30} {memory['macros']:6} "
                     f"{memory['area']:10.0f}")
    return "\n".join(lines)


build = Path(sys.argv[1])
units = sys.argv[2:]
problems = []
rows = []
sizes = {}
memories = memory_table(build)

for unit in units:
    if unit == "top":
        continue
    unit_dir = build / unit
    hierarchy = Hierarchy(unit_dir / "stat.json")
    tops = [m for m in hierarchy.modules if "$" not in m]
    if len(tops) != 1:
        fail(f"{unit}: expected one unit module in the statistics, found {tops}")
    cells, flops, macros, area = hierarchy.totals(tops[0])
    sizes[unit] = (cells, flops, macros, area)
    _, start, end, slack, hold, depth = timing(unit_dir)
    if slack < 0:
        problems.append(f"{unit} has negative setup slack ({slack:.3f} ns)")
    # The netlist must hold exactly the macros of the memory table.
    expected = unit_memories(memories, unit)["macros"]
    if macros != expected:
        problems.append(f"{unit} holds {macros} macros, the memory table {expected}")
    rows.append((unit, cells, flops, macros, area, slack, hold, depth, start, end))

print("Units, each synthesized once (cells are standard cells, macros excluded)")
print(f"{'unit':10} {'cells':>8} {'flops':>7} {'macros':>6} {'area um2':>12} "
      f"{'setup ns':>9} {'hold ns':>8} {'depth':>5}  worst path")
for unit, cells, flops, macros, area, slack, hold, depth, start, end in rows:
    print(f"{unit:10} {cells:8} {flops:7} {macros:6} {area:12.0f} "
          f"{slack:9.3f} {hold:8.3f} {depth:5}  {start} -> {end}")

if "lane" in sizes and sizes["lane"][0] > LANE_BUDGET:
    problems.append(f"a lane holds {sizes['lane'][0]} cells against a budget of {LANE_BUDGET}")
for unit, (cell_budget, flop_budget) in STAGE_BUDGETS.items():
    if unit not in sizes:
        continue
    if sizes[unit][0] > cell_budget:
        problems.append(f"{unit} holds {sizes[unit][0]} cells against a budget of {cell_budget}")
    if sizes[unit][1] > flop_budget:
        problems.append(f"{unit} holds {sizes[unit][1]} flops against a budget of {flop_budget}")

print("\nMemories by unit, macro areas from the PDK's LEF sizes")
for unit, cells, flops, *_ in rows:
    print(memory_report(unit, cells, flops, unit_memories(memories, unit)))

print("\nMacro area against the budget (mm2, the lane row for one lane)")
print(f"{'unit':10} {'macros':>6} {'area':>8} {'budget':>8}  result")
for unit, *_ in rows:
    entry = unit_memories(memories, unit)
    budget = entry.get("budget_mm2")
    verdict = "" if budget is None else ("pass" if entry["area_mm2"] <= budget else "FAIL")
    budget_text = "" if budget is None else f"{budget:.2f}"
    print(f"{unit:10} {entry['macros']:6} {entry['area_mm2']:8.3f} {budget_text:>8}  {verdict}")
    if budget is not None and entry["area_mm2"] > budget:
        problems.append(f"{unit} holds {entry['area_mm2']:.2f} mm2 of macros against a budget "
                        f"of {budget} mm2")

if "top" in units:
    top_dir = build / "top"
    glue = Hierarchy(top_dir / "stat.json").totals("hd_top")
    missing = [u for u in ("ctrl", "ingest", "dwt", "quant", "cbsched", "lane", "rate", "t2", "cs",
                           "a_rd_arb", "a_wr_arb", "b_rd_arb", "b_wr_arb") if u not in sizes]
    for unit in missing:
        hierarchy = Hierarchy(build / unit / "stat.json")
        tops = [m for m in hierarchy.modules if "$" not in m]
        sizes[unit] = hierarchy.totals(tops[0])
    print("\nDefault build hd_top by unit, timed from the unit models")
    print(f"{'unit':10} {'count':>5} {'cells':>9} {'flops':>8} {'macros':>6} {'area mm2':>9}")
    total = [glue[0], glue[1], glue[2], glue[3]]
    for unit, (cells, flops, macros, area) in sizes.items():
        count = LANES if unit == "lane" else 1
        print(f"{unit:10} {count:5} {count * cells:9} {count * flops:8} {count * macros:6} "
              f"{count * area / 1e6:9.2f}")
        for index, value in enumerate((cells, flops, macros, area)):
            total[index] += count * value
    print(f"{'top glue':10} {1:5} {glue[0]:9} {glue[1]:8} {glue[2]:6} {glue[3] / 1e6:9.2f}")
    print(f"{'total':10} {'':5} {total[0]:9} {total[1]:8} {total[2]:6} {total[3] / 1e6:9.2f}")
    if total[0] > DESIGN_BUDGET:
        problems.append(f"the default build holds {total[0]} cells against a budget of {DESIGN_BUDGET}")
    if total[2] != memories["macros"]:
        problems.append(f"the default build holds {total[2]} macros, the memory table "
                        f"{memories['macros']}")
    print(f"\nDefault build macros: {memories['macros']}, {memories['area_mm2']:.2f} mm2 "
          f"against a budget of {memories['budget_mm2']} mm2")
    if memories["area_mm2"] > memories["budget_mm2"]:
        problems.append(f"the default build holds {memories['area_mm2']:.2f} mm2 of macros "
                        f"against a budget of {memories['budget_mm2']} mm2")

    text, start, end, slack, hold, depth = timing(top_dir)
    paths = re.findall(r"^path (-?[\d.eE+-]+) (\S+) (\S+)$", section(text, "paths"), re.M)
    if not paths:
        fail("top: no path list")
    print(f"\nhd_top worst setup slack {slack:.3f} ns, hold {hold:.3f} ns, depth {depth}")
    print(f"{'slack ns':>9}  start -> end (worst path to each of the worst endpoints)")
    for path_slack, path_start, path_end in sorted(paths, key=lambda p: float(p[0]))[:40]:
        print(f"{float(path_slack):9.3f}  {path_start} -> {path_end}")
    if slack < 0:
        problems.append(f"hd_top has negative setup slack ({slack:.3f} ns)")

if problems:
    for problem in problems:
        print(f"summary: {problem}", file=sys.stderr)
    fail(f"{len(problems)} check(s) failed at {CLOCK_PERIOD} ns and the cell and macro budgets")
