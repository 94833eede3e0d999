#!/usr/bin/env python3
# Summary of the synthesis timing report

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
YOSYS_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")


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


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_report.py TIMING_REPORT YOSYS_STAT")
    timing, stat = sys.argv[1], sys.argv[2]

    # Counts, slack and path sections from the timing script
    values = {}
    paths = {}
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
    if not ended:
        missing.append("end of report")
    if missing:
        fail(f"{timing} has no {', '.join(missing)}")
    if not paths[SECTIONS[0]]:
        fail(f"{timing} lists no path")

    # Cell count that Yosys gives for the top module
    yosys_cells = [int(match.group(1)) for match in map(YOSYS_CELLS.match, read(stat)) if match]
    if not yosys_cells:
        fail(f"{stat} has no cell count")

    print(f"synth report: cells {values['cells']} (Yosys count {yosys_cells[0]})")
    print(f"synth report: macros {values['macros']}")
    print(f"synth report: worst setup slack {values['worst setup slack']} ps at the slow corner")
    print(f"synth report: total negative setup slack {values['total negative setup slack']} ps")
    for section in SECTIONS:
        print(f"synth report: {section}")
        print(f"  {'slack (ps)':>10}  {'startpoint':<56} endpoint")
        for slack, start, end in paths[section]:
            print(f"  {slack:>10}  {start:<56} {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
