#!/usr/bin/env python3
# Layout unit list check

import json
import re
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNITS_FILE = ROOT / "syn/pnr_units"
CONSTANT = re.compile(r"^(\d+)'(s?)([hdbo])([0-9a-fA-F_]+)$")
RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}


def read_units():
    """Return the build line, the unit and variant lines, and the glue modules."""
    build, lines, glue = None, [], set()
    for number, text in enumerate(UNITS_FILE.read_text().splitlines(), 1):
        words = text.split("#", 1)[0].split()
        if not words or words[0] == "blocks":
            continue
        if words[0] == "glue":
            glue.add(words[1])
        elif words[0] not in ("build", "unit", "variant"):
            sys.exit(f"pnr_units: line {number} starts with an unknown word {words[0]}")
        elif len(words) % 2:
            sys.exit(f"pnr_units: line {number} has an odd name and value list")
        elif words[0] == "build":
            build = (words[1], dict(zip(words[2::2], words[3::2])))
        else:
            lines.append((words[0], words[1], dict(zip(words[2::2], words[3::2])), number))
    if build is None:
        sys.exit("pnr_units: no build line")
    return build, lines, glue


def elaborate(top, params):
    """Return {module: [parameter values of each elaborated version]} of a top."""
    with tempfile.TemporaryDirectory() as work:
        command = ["verilator", "--json-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-f", str(ROOT / "rtl/lpc.f"), "--top-module", top, "--Mdir", work]
        result = subprocess.run(command + [f"-G{name}={value}" for name, value in params.items()],
                                cwd=ROOT, capture_output=True, text=True)
        tree_file = Path(work) / f"V{top}.tree.json"
        if result.returncode != 0 or not tree_file.exists():
            sys.stderr.write(result.stdout + result.stderr)
            sys.exit(f"pnr_units: Verilator could not elaborate {top}")
        tree = json.loads(tree_file.read_text())
    versions = {}
    for module in tree["modulesp"]:
        values = {}
        for statement in module.get("stmtsp", []):
            if statement.get("type") == "VAR" and statement.get("isGParam"):
                value = (statement.get("valuep") or [{}])[0]
                match = CONSTANT.match(value.get("name", "")) if value.get("type") == "CONST" \
                    else None
                if not match:
                    sys.exit(f"pnr_units: parameter {statement['name']} of {module['origName']} "
                             "is not a number")
                values[statement["name"]] = int(match.group(4).replace("_", ""),
                                                RADIX[match.group(3)])
        versions.setdefault(module["origName"], []).append(values)
    return versions


def main():
    (top, params), lines, glue = read_units()
    print(f"pnr_units: elaborating {top} at the reduced sizes", flush=True)
    versions = elaborate(top, params)

    # Defaults of each module
    modules = sorted({module for _, module, _, _ in lines if module in versions})
    with ThreadPoolExecutor(max_workers=4) as pool:
        defaults = dict(zip(modules, pool.map(lambda name: elaborate(name, {})[name][0], modules)))

    # Each line must give exactly the non-default parameters of one version
    errors, listed = [], {}
    for kind, module, given, number in lines:
        if module not in versions:
            errors.append(f"line {number}: {module} is not in the reduced build")
            continue
        given = {name: int(value) for name, value in given.items()}
        matches = [version for version in versions[module]
                   if {name: value for name, value in version.items()
                       if defaults[module].get(name) != value or name in given} == given]
        if not matches:
            found = "; ".join(" ".join(f"{name} {version[name]}" for name in sorted(version))
                              for version in versions[module])
            errors.append(f"line {number}: {module} "
                          f"{' '.join(f'{name} {value}' for name, value in given.items())} "
                          f"matches no version of the reduced build, which has: {found}")
        else:
            listed.setdefault(module, []).extend(map(id, matches))

    # A line for every version
    for module in listed:
        for version in versions[module]:
            if id(version) not in listed[module]:
                text = " ".join(f"{name} {version[name]}" for name in sorted(version))
                errors.append(f"{module} {text} has no unit or variant line")
    for message in errors:
        print(f"pnr_units: {message}")
    units = [line for line in lines if line[0] == "unit"]
    print(f"pnr_units: {len(units)} unit lines, {len(lines) - len(units)} variant lines and "
          f"{len(glue)} glue modules checked against {top} "
          f"{' '.join(f'{name} {value}' for name, value in params.items())}, "
          f"{len(errors)} mismatches")
    return 1 if errors or not units else 0


if __name__ == "__main__":
    sys.exit(main())
