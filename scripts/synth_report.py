#!/usr/bin/env python3
# Summary of the synthesis reports

import re
import sys
from pathlib import Path

NUMBER = r"(-?[0-9.]+)"
COUNT_LINES = {
    "cells": re.compile(r"^cells: (\d+)$"),
    "macros": re.compile(r"^macros: (\d+)$"),
    "worst setup slack": re.compile(rf"^worst setup slack \(ps\): {NUMBER}$"),
    "total negative setup slack": re.compile(rf"^total negative setup slack \(ps\): {NUMBER}$"),
}
SECTIONS = ["worst paths:", "worst register paths:"]
PATH_LINE = re.compile(rf"^path: {NUMBER} (\S+) (\S+)$")
FANOUT_HEADER = re.compile(r"^high fanout nets \(above (\d+) pins\): (\d+)$")
FANOUT_LINE = re.compile(r"^fanout: (\d+) (\S+)$")

# Yosys stat lines
STAT_MODULE = re.compile(r"^=== \\?(.+) ===$")
STAT_CELLS = re.compile(r"^\s*(\d+)\s+(\S+)\s+cells$")
STAT_SUBMODULES = re.compile(r"^\s*(\d+)\s+(\S+)\s+submodules$")
STAT_ITEM = re.compile(r"^\s*(\d+)\s+(\S+)\s{3}\\?(\S+)$")
STAT_COUNT = re.compile(r"^\s*(\d+|-)\s+(\S+)\s+[a-z ]+$")
STAT_AREA = re.compile(r"^Chip area for module '\\?(.+)': ([0-9.]+)$")
STAT_TOP_AREA = re.compile(r"^Chip area for top module '\\?(.+)': ([0-9.]+)$")
STAT_SKIP = re.compile(r"^($|[|+]|of which used for sequential elements: )")
MACRO_CELL = re.compile(r"^fake(ram|regfile)")
FLOP_CELL = re.compile(r"DFF")


def fail(message):
    print(f"synth report: FAILED, {message}")
    sys.exit(1)


def read(path):
    if not Path(path).is_file():
        fail(f"{path} is missing")
    text = Path(path).read_text()
    if not text.strip():
        fail(f"{path} is empty")
    return text.splitlines()


def read_timing(path):
    """Return the counts, the path sections and the high-fanout section of the timing report."""
    values, sections, section = {}, {}, None
    for line in map(str.strip, read(path)):
        if line == "end of report":
            break
        header = FANOUT_HEADER.match(line)
        if line in SECTIONS or header:
            section = "fanout" if header else line
            sections[section] = []
            if header:
                values["fanout limit"], values["fanout count"] = map(int, header.groups())
            continue
        if section:
            match = (FANOUT_LINE if section == "fanout" else PATH_LINE).match(line)
            if not match:
                fail(f"cannot parse the line '{line}' of {path}")
            sections[section].append(match.groups())
            continue
        name = next((name for name, pattern in COUNT_LINES.items() if pattern.match(line)), None)
        if name is None:
            fail(f"cannot parse the line '{line}' of {path}")
        values[name] = COUNT_LINES[name].match(line).group(1)
    else:
        fail(f"{path} has no end of report")
    missing = [name for name in COUNT_LINES if name not in values]
    missing += [name for name in SECTIONS if name not in sections]
    missing += [] if "fanout" in sections else ["high fanout nets"]
    if missing:
        fail(f"{path} has no {', '.join(missing)}")
    if not sections[SECTIONS[0]]:
        fail(f"{path} lists no path")
    if len(sections["fanout"]) != values["fanout count"]:
        fail(f"{path} counts {values['fanout count']} high fanout nets and lists "
             f"{len(sections['fanout'])}")
    return values, sections


def read_stat(path):
    """Return the cells, flops, macros, area and submodules of each module, and the top."""
    modules, module, block, top = {}, None, None, None
    for line in read(path):
        stripped = line.strip()
        match = STAT_MODULE.match(stripped)
        if match:
            module = None if match.group(1) == "design hierarchy" else match.group(1)
            if module in modules:
                fail(f"{path} lists module {module} twice")
            if module:
                modules[module] = {"cells": 0, "area": None, "flops": 0, "macros": 0,
                                   "children": {}}
            block = None
            continue
        if module is None:
            top = STAT_TOP_AREA.match(stripped) or top
            continue
        entry = modules[module]
        area = STAT_AREA.match(stripped)
        cells, item = STAT_CELLS.match(line), STAT_ITEM.match(line)
        if area:
            if area.group(1) != module:
                fail(f"{path} gives the area of {area.group(1)} inside module {module}")
            entry["area"], block = float(area.group(2)), None
        elif STAT_SKIP.match(stripped):
            continue
        elif cells or STAT_SUBMODULES.match(line):
            block = "cells" if cells else "submodules"
            entry["cells"] = int(cells.group(1)) if cells else entry["cells"]
        elif item and block == "submodules":
            entry["children"][item.group(3)] = int(item.group(1))
        elif item and block and MACRO_CELL.match(item.group(3)):
            if item.group(2) == "-":
                fail(f"{path} has no area for macro {item.group(3)} in module {module}")
            entry["macros"] += int(item.group(1))
        elif item and block:
            entry["flops"] += int(item.group(1)) if FLOP_CELL.search(item.group(3)) else 0
        elif STAT_COUNT.match(line):
            block = None
        else:
            fail(f"cannot parse the line '{line}' of {path}")

    # Yosys names no top module when the netlist has a single one
    if top is None and len(modules) == 1:
        top, top_area = next(iter(modules)), next(iter(modules.values()))["area"]
    elif top is not None:
        top, top_area = top.group(1), float(top.group(2))
    if top is None or top not in modules:
        fail(f"{path} has no top module with its area")
    for name, entry in modules.items():
        if entry["area"] is None:
            fail(f"{path} has no area for module {name}")
        for child in entry["children"]:
            if child not in modules:
                fail(f"{path} lists submodule {child} of {name} without its statistics")
    return modules, top, top_area


def print_units(modules, top, top_area):
    """Print each kept module once, in order of first appearance, with its instance count."""
    instances, order = {}, {}

    # Walk every path from the top, so a module under several parents counts each
    def visit(name, count, depth):
        instances[name] = instances.get(name, 0) + count
        order.setdefault(name, depth)
        for child, number in modules[name]["children"].items():
            visit(child, count * number, depth + 1)

    visit(top, 1, 0)
    total = {key: sum(modules[name][key] * instances[name] for name in order)
             for key in ("cells", "flops", "macros", "area")}
    if abs(total["area"] - top_area) > 0.001 * top_area + 1.0:
        fail(f"the module areas add up to {total['area']:.0f} um2, Yosys gives {top_area:.0f} um2")
    print("synth report: cells, flops, macros and area of each kept module, one instance,")
    print("  without the kept modules below it (area in um2, share of the whole block)")
    print(f"  {'module':<28} {'inst':>4} {'cells':>9} {'flops':>8} {'macros':>6} {'area':>10} "
          f"{'share':>6}")
    for name, depth in order.items():
        entry = modules[name]
        share = 100.0 * entry["area"] * instances[name] / total["area"] if total["area"] else 0.0
        print(f"  {'  ' * depth + name:<28} {instances[name]:>4} {entry['cells']:>9,} "
              f"{entry['flops']:>8,} {entry['macros']:>6} {entry['area']:>10,.0f} {share:>5.1f}%")
    print(f"  {'total, every instance':<28} {'':>4} {total['cells']:>9,} {total['flops']:>8,} "
          f"{total['macros']:>6} {total['area']:>10,.0f} {100.0:>5.1f}%")
    return total


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py TIMING_REPORT YOSYS_STAT")
    values, sections = read_timing(sys.argv[1])
    modules, top, top_area = read_stat(sys.argv[2])
    print(f"synth report: cells {values['cells']}, macros {values['macros']}")
    total = print_units(modules, top, top_area)
    if int(values["cells"]) != total["cells"] or int(values["macros"]) != total["macros"]:
        fail(f"the netlist has {values['cells']} cells and {values['macros']} macros, "
             f"the Yosys statistics {total['cells']} and {total['macros']}")
    print(f"synth report: worst setup slack {values['worst setup slack']} ps at the slow corner")
    print(f"synth report: total negative setup slack {values['total negative setup slack']} ps")
    for section in SECTIONS:
        print(f"synth report: {section}")
        print(f"  {'slack (ps)':>10}  {'startpoint':<56} endpoint")
        for slack, start, end in sections[section]:
            print(f"  {slack:>10}  {start:<56} {end}")
    print(f"synth report: {values['fanout count']} nets drive more than "
          f"{values['fanout limit']} pins")
    for count, pin in sorted(sections["fanout"], key=lambda net: (int(net[0]), net[1]),
                             reverse=True):
        print(f"  {count:>6}  {pin}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
