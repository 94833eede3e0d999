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

# Yosys stat of the hierarchical netlist
STAT_MODULE = re.compile(r"^=== (.+) ===$")
STAT_CELLS = re.compile(r"^\s*(\d+)\s+(\S+)\s+cells$")
STAT_SUBMODULES = re.compile(r"^\s*(\d+)\s+(\S+)\s+submodules$")
STAT_ITEM = re.compile(r"^\s*(\d+)\s+(\S+)\s{3}(\S+)$")
STAT_COUNT = re.compile(r"^\s*(\d+|-)\s+(\S+)\s+[a-z ]+$")
STAT_AREA = re.compile(r"^Chip area for module '\\?(.+)': ([0-9.]+)$")
STAT_TOP_AREA = re.compile(r"^Chip area for top module '\\?(.+)': ([0-9.]+)$")
STAT_SEQUENTIAL = re.compile(r"^of which used for sequential elements: ")
# The RAM macros of syn/config.mk and the ASAP7 flops, one bit each
MACRO_CELL = re.compile(r"^fake(ram|regfile)")
FLOP_CELL = re.compile(r"DFF")


def fail(message):
    print(f"synth report: FAILED, {message}")
    sys.exit(1)


def read(path):
    path = Path(path)
    if not path.is_file():
        fail(f"{path} is missing")
    text = path.read_text()
    if not text.strip():
        fail(f"{path} is empty")
    return text.splitlines()


def read_timing(timing):
    values = {}
    paths = {}
    fanout = None
    section = None
    ended = False
    for line in read(timing):
        line = line.strip()
        if line == "end of report":
            ended = True
            break
        if line in SECTIONS:
            section = line
            paths[section] = []
            continue
        match = FANOUT_HEADER.match(line)
        if match:
            section = "fanout"
            fanout = {"limit": int(match.group(1)), "count": int(match.group(2)), "nets": []}
            continue
        if section == "fanout":
            match = FANOUT_LINE.match(line)
            if not match:
                fail(f"cannot parse the line '{line}' of {timing}")
            fanout["nets"].append((int(match.group(1)), match.group(2)))
            continue
        if section is not None:
            match = PATH_LINE.match(line)
            if not match:
                fail(f"cannot parse the line '{line}' of {timing}")
            paths[section].append(match.groups())
            continue
        for name, pattern in COUNT_LINES.items():
            match = pattern.match(line)
            if match:
                values[name] = match.group(1)
                break
        else:
            fail(f"cannot parse the line '{line}' of {timing}")
    missing = [name for name in COUNT_LINES if name not in values]
    missing += [name for name in SECTIONS if name not in paths]
    if fanout is None:
        missing.append("high fanout nets")
    if not ended:
        missing.append("end of report")
    if missing:
        fail(f"{timing} has no {', '.join(missing)}")
    if not paths[SECTIONS[0]]:
        fail(f"{timing} lists no path")
    if len(fanout["nets"]) != fanout["count"]:
        fail(f"{timing} counts {fanout['count']} high fanout nets and lists {len(fanout['nets'])}")
    return values, paths, fanout


def read_stat(stat):
    modules = {}
    top = None
    top_area = None
    module = None
    block = None
    for line in read(stat):
        match = STAT_MODULE.match(line.strip())
        if match:
            name = match.group(1).lstrip("\\")
            module = None if name == "design hierarchy" else name
            if module is not None:
                if module in modules:
                    fail(f"{stat} lists module {module} twice")
                modules[module] = {"cells": 0, "area": None, "flops": 0, "macros": 0,
                                   "macro_area": 0.0, "children": {}}
            block = None
            continue
        if module is None:
            match = STAT_TOP_AREA.match(line.strip())
            if match:
                top, top_area = match.group(1), float(match.group(2))
            continue
        entry = modules[module]
        stripped = line.strip()
        if not stripped or stripped.startswith("|") or stripped.startswith("+"):
            continue
        match = STAT_AREA.match(stripped)
        if match:
            if match.group(1) != module:
                fail(f"{stat} gives the area of {match.group(1)} inside module {module}")
            entry["area"] = float(match.group(2))
            block = None
            continue
        if STAT_SEQUENTIAL.match(stripped):
            continue
        match = STAT_CELLS.match(line)
        if match:
            entry["cells"] = int(match.group(1))
            block = "cells"
            continue
        match = STAT_SUBMODULES.match(line)
        if match:
            block = "submodules"
            continue
        match = STAT_ITEM.match(line)
        if match and block is not None:
            count, area, name = int(match.group(1)), match.group(2), match.group(3)
            if block == "submodules":
                entry["children"][name.lstrip("\\")] = count
            elif MACRO_CELL.match(name):
                entry["macros"] += count
                if area == "-":
                    fail(f"{stat} has no area for macro {name} in module {module}")
                entry["macro_area"] += float(area)
            elif FLOP_CELL.search(name):
                entry["flops"] += count
            continue
        match = STAT_COUNT.match(line)
        if match:
            block = None
            continue
        fail(f"cannot parse the line '{line}' of {stat}")

    # Yosys names no top module when the netlist has a single one
    if top is None and len(modules) == 1:
        top = next(iter(modules))
        top_area = modules[top]["area"]
    if top is None or top not in modules:
        fail(f"{stat} has no top module with its area")
    for name, entry in modules.items():
        if entry["area"] is None:
            fail(f"{stat} has no area for module {name}")
        for child in entry["children"]:
            if child not in modules:
                fail(f"{stat} lists submodule {child} of {name} without its statistics")
    return modules, top, top_area


def count_instances(modules, top):
    # Walk the hierarchy from the top, in order of first appearance
    instances = {top: 1}
    order = [(top, 0)]
    seen = {top}

    def visit(name, depth):
        for child, count in modules[name]["children"].items():
            instances[child] = instances.get(child, 0) + instances[name] * count
            if child not in seen:
                seen.add(child)
                order.append((child, depth + 1))
                visit(child, depth + 1)

    visit(top, 0)
    return instances, order


def print_units(modules, top, top_area, instances, order):
    total = {"cells": 0, "flops": 0, "macros": 0, "area": 0.0}
    for name, _ in order:
        for key in total:
            total[key] += modules[name][key] * instances[name]
    if abs(total["area"] - top_area) > 0.001 * top_area + 1.0:
        fail(f"the module areas add up to {total['area']:.0f} um2, Yosys gives {top_area:.0f} um2")

    print("synth report: cells, flops, macros and area of each kept module, one instance,")
    print("  without the kept modules below it (area in um2, share of the whole block)")
    print(f"  {'module':<28} {'inst':>4} {'cells':>9} {'flops':>8} {'macros':>6} {'area':>10} {'share':>6}")
    for name, depth in order:
        entry = modules[name]
        label = "  " * depth + name
        share = 100.0 * entry["area"] * instances[name] / total["area"] if total["area"] else 0.0
        print(f"  {label:<28} {instances[name]:>4} {entry['cells']:>9,} {entry['flops']:>8,} "
              f"{entry['macros']:>6} {entry['area']:>10,.0f} {share:>5.1f}%")
    print(f"  {'total, every instance':<28} {'':>4} {total['cells']:>9,} {total['flops']:>8,} "
          f"{total['macros']:>6} {total['area']:>10,.0f} {100.0:>5.1f}%")
    return total


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py TIMING_REPORT YOSYS_STAT")
    timing, stat = sys.argv[1], sys.argv[2]

    values, paths, fanout = read_timing(timing)
    modules, top, top_area = read_stat(stat)
    instances, order = count_instances(modules, top)

    print(f"synth report: cells {values['cells']}, macros {values['macros']}")
    total = print_units(modules, top, top_area, instances, order)
    if int(values["cells"]) != total["cells"] or int(values["macros"]) != total["macros"]:
        fail(f"the netlist has {values['cells']} cells and {values['macros']} macros, "
             f"the Yosys statistics {total['cells']} and {total['macros']}")
    print(f"synth report: worst setup slack {values['worst setup slack']} ps at the slow corner")
    print(f"synth report: total negative setup slack {values['total negative setup slack']} ps")
    for section in SECTIONS:
        print(f"synth report: {section}")
        print(f"  {'slack (ps)':>10}  {'startpoint':<56} endpoint")
        for slack, start, end in paths[section]:
            print(f"  {slack:>10}  {start:<56} {end}")
    print(f"synth report: {fanout['count']} nets drive more than {fanout['limit']} pins")
    for count, pin in sorted(fanout["nets"], reverse=True):
        print(f"  {count:>6}  {pin}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
