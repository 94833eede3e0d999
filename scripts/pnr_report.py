#!/usr/bin/env python3
# Summary of the unit layouts

import re
import sys
from pathlib import Path

UNITS_FILE = Path(__file__).resolve().parent.parent / "syn/pnr_units"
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


def check_unit(work, unit):
    """Return the figures, worst paths and problems of one unit's layout reports."""
    reports = work / "reports/asap7/lpc" / unit
    values, paths, section = {}, {}, None
    for line in map(str.strip, read(reports / "lpc_pnr.rpt")):
        if line == "end of report":
            break
        if line in SECTIONS:
            section = line
            paths[section] = []
            continue
        match = PATH_LINE.match(line)
        if section and match:
            paths[section].append(match.groups())
            continue
        section = None
        name = next((name for name, pattern in VALUE_LINES.items() if pattern.match(line)), None)
        if name:
            values[name] = float(VALUE_LINES[name].match(line).group(1))
        elif not UNROUTED_LINE.match(line):
            raise ReportError(f"cannot parse the line '{line}' of {reports / 'lpc_pnr.rpt'}")
    else:
        raise ReportError(f"{reports / 'lpc_pnr.rpt'} has no end of report")
    missing = [name for name in VALUE_LINES if name not in values]
    missing += [name for name in SECTIONS if name not in paths]
    if missing:
        raise ReportError(f"{reports / 'lpc_pnr.rpt'} has no {', '.join(missing)}")

    # The router writes its DRC report even when no violation is left
    values["drc"] = sum(map(bool, map(DRC_LINE.match, read(reports / "5_route_drc.rpt"))))
    problems = [text for failed, text in (
        (values["unrouted nets"] > 0, f"{int(values['unrouted nets'])} unrouted nets"),
        (values["drc"] > 0, f"{values['drc']} DRC violations"),
        (values["setup slack"] < 0, f"setup slack {values['setup slack']} ps at WC"),
        (values["hold slack"] < 0, f"hold slack {values['hold slack']} ps at BC")) if failed]
    return values, paths, problems


def main():
    if len(sys.argv) < 3:
        print("pnr report: FAILED, usage: pnr_report.py WORK_DIR (--all | UNIT...)")
        return 1
    work, units = Path(sys.argv[1]), sys.argv[2:]
    if units == ["--all"]:
        units = [line.split()[1] for line in UNITS_FILE.read_text().splitlines()
                 if line.split()[:1] == ["unit"]]

    # Print one row per unit
    print(f"pnr report: reading the layouts of {len(units)} units in {work}")
    print(f"  {'unit':<22} {'cells':>8} {'macros':>6} {'core um2':>10} {'WC setup ps':>12} "
          f"{'BC hold ps':>11} {'routed nets':>11} {'DRC':>5}  result")
    failures, details = [], []
    for unit in units:
        try:
            values, paths, problems = check_unit(work, unit)
        except ReportError as error:
            print(f"  {unit:<22} {'not run or incomplete':>67}  FAILED")
            failures.append(f"{unit}: {error}")
            continue
        print(f"  {unit:<22} {int(values['cells']):>8,} {int(values['macros']):>6} "
              f"{values['core area']:>10,.0f} {values['setup slack']:>12.1f} "
              f"{values['hold slack']:>11.1f} {int(values['routed nets']):>11,} "
              f"{values['drc']:>5}  {'FAILED' if problems else 'ok'}")
        if problems:
            failures.append(f"{unit}: {', '.join(problems)}")
            details.append((unit, paths))

    # Worst paths of failing units
    for unit, paths in details:
        for section in SECTIONS:
            print(f"pnr report: {unit}, {section}")
            for slack, start, end in paths[section]:
                print(f"  {slack:>10}  {start:<56} {end}")
    for failure in failures:
        print(f"pnr report: FAILED, {failure}")
    if not units:
        print(f"pnr report: FAILED, {UNITS_FILE} lists no unit")
    if failures or not units:
        return 1
    print(f"pnr report: {len(units)} units routed clean with no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
