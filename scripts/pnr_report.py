#!/usr/bin/env python3
# Summary of the unit layouts

import re
import sys
from pathlib import Path

UNITS_FILE = Path(__file__).resolve().parent.parent / "syn" / "pnr_units"
NUMBER = r"(-?[0-9.]+)"
VALUE_LINES = {
    "cells": re.compile(r"^cells: (\d+)$"),
    "macros": re.compile(r"^macros: (\d+)$"),
    "core area": re.compile(rf"^core area \(um2\): {NUMBER}$"),
    "setup slack": re.compile(rf"^worst setup slack WC \(ps\): {NUMBER}$"),
    "hold slack": re.compile(rf"^worst hold slack BC \(ps\): {NUMBER}$"),
    "routed nets": re.compile(r"^routed nets: (\d+)$"),
    "unrouted nets": re.compile(r"^unrouted nets: (\d+)$"),
}
SECTIONS = ["worst setup paths WC:", "worst hold paths BC:"]
PATH_LINE = re.compile(rf"^path: {NUMBER} (\S+) (\S+)$")
UNROUTED_LINE = re.compile(r"^unrouted: (\S+)$")
DRC_LINE = re.compile(r"^\s*violation type:")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text().splitlines()


def read_units():
    units = []
    for line in read(UNITS_FILE):
        fields = line.split()
        if fields and fields[0] == "unit":
            units.append(fields[1])
    if not units:
        raise ReportError(f"{UNITS_FILE} lists no unit")
    return units


def read_layout(path):
    values = {}
    paths = {}
    section = None
    ended = False
    for line in read(path):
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
            if match:
                paths[section].append(match.groups())
                continue
            section = None
        if UNROUTED_LINE.match(line):
            continue
        for name, pattern in VALUE_LINES.items():
            match = pattern.match(line)
            if match:
                values[name] = float(match.group(1))
                break
        else:
            raise ReportError(f"cannot parse the line '{line}' of {path}")
    missing = [name for name in VALUE_LINES if name not in values]
    missing += [name for name in SECTIONS if name not in paths]
    if not ended:
        missing.append("end of report")
    if missing:
        raise ReportError(f"{path} has no {', '.join(missing)}")
    return values, paths


def count_drc(path):
    # The router writes its report even when no violation is left
    return sum(1 for line in read(path) if DRC_LINE.match(line))


def check_unit(work, unit):
    reports = work / "reports" / "asap7" / "lpc" / unit
    values, paths = read_layout(reports / "lpc_pnr.rpt")
    values["drc"] = count_drc(reports / "5_route_drc.rpt")
    problems = []
    if values["unrouted nets"] > 0:
        problems.append(f"{int(values['unrouted nets'])} unrouted nets")
    if values["drc"] > 0:
        problems.append(f"{values['drc']} DRC violations")
    if values["setup slack"] < 0:
        problems.append(f"setup slack {values['setup slack']} ps at WC")
    if values["hold slack"] < 0:
        problems.append(f"hold slack {values['hold slack']} ps at BC")
    return values, paths, problems


def main():
    if len(sys.argv) < 3:
        print("pnr report: FAILED, usage: pnr_report.py WORK_DIR (--all | UNIT...)")
        return 1
    work = Path(sys.argv[1])
    try:
        units = read_units() if sys.argv[2:] == ["--all"] else sys.argv[2:]
    except ReportError as error:
        print(f"pnr report: FAILED, {error}")
        return 1

    print(f"pnr report: reading the layouts of {len(units)} units in {work}")
    header = (f"  {'unit':<22} {'cells':>8} {'macros':>6} {'core um2':>10} {'WC setup ps':>12} "
              f"{'BC hold ps':>11} {'routed nets':>11} {'DRC':>5}  result")
    print(header)
    failures = []
    details = []
    for unit in units:
        try:
            values, paths, problems = check_unit(work, unit)
        except ReportError as error:
            print(f"  {unit:<22} {'not run or incomplete':>67}  FAILED")
            failures.append(f"{unit}: {error}")
            continue
        result = "FAILED" if problems else "ok"
        print(f"  {unit:<22} {int(values['cells']):>8,} {int(values['macros']):>6} "
              f"{values['core area']:>10,.0f} {values['setup slack']:>12.1f} "
              f"{values['hold slack']:>11.1f} {int(values['routed nets']):>11,} "
              f"{values['drc']:>5}  {result}")
        if problems:
            failures.append(f"{unit}: {', '.join(problems)}")
            details.append((unit, paths))

    for unit, paths in details:
        for section in SECTIONS:
            print(f"pnr report: {unit}, {section}")
            for slack, start, end in paths[section]:
                print(f"  {slack:>10}  {start:<56} {end}")
    for failure in failures:
        print(f"pnr report: FAILED, {failure}")
    if failures:
        return 1
    print(f"pnr report: {len(units)} units routed clean with no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
