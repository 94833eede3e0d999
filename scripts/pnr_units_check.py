#!/usr/bin/env python3
"""Check syn/pnr_units against the elaborated reduced build.

Elaborates lpc_top at the sizes of the build line with Verilator
(--json-only) and reads the parameter values of every module instance.
Each unit line must give exactly the parameters of one elaborated version
of its module that differ from their defaults, each module's defaults read
from an elaboration of it alone. A module of a unit line that
elaborates to more than one version needs a unit line or a variant line for
each. Prints each mismatch and exits 1 if there is one.
"""

import json
import re
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNITS_FILE = ROOT / "syn" / "pnr_units"
FILE_LIST = ROOT / "rtl" / "lpc.f"

CONST_RE = re.compile(r"^(\d+)'(s?)([hdbo])([0-9a-fA-F_]+)$")
RADIX = {"h": 16, "d": 10, "b": 2, "o": 8}


def read_units():
    """Return the build, unit, variant and glue lines of the units file."""
    build, units, variants, glue = None, [], [], set()
    for number, raw in enumerate(UNITS_FILE.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].split()
        if not line:
            continue
        kind = line[0]
        if kind in ("build", "unit", "variant"):
            words = line[2:]
            if len(words) % 2:
                sys.exit(f"pnr_units: line {number} has an odd name and value list")
            params = {words[i]: words[i + 1] for i in range(0, len(words), 2)}
            entry = (line[1], params, number)
            if kind == "build":
                build = entry
            elif kind == "unit":
                units.append(entry)
            else:
                variants.append(entry)
        elif kind == "glue":
            glue.add(line[1])
        elif kind != "blocks":
            sys.exit(f"pnr_units: line {number} starts with an unknown word {kind}")
    if build is None:
        sys.exit("pnr_units: no build line")
    return build, units, variants, glue


def const_value(node):
    """Return the integer of a Verilator constant node, or None."""
    if not node or node.get("type") != "CONST":
        return None
    match = CONST_RE.match(node["name"])
    if not match:
        return None
    return int(match.group(4).replace("_", ""), RADIX[match.group(3)])


def elaborate(build):
    """Return {module: [params of each elaborated version]} and the cells."""
    top, params, _ = build
    with tempfile.TemporaryDirectory() as work:
        command = ["verilator", "--json-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-f", str(FILE_LIST), "--top-module", top, "--Mdir", work]
        command += [f"-G{name}={value}" for name, value in params.items()]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, check=False)
        tree_file = Path(work) / f"V{top}.tree.json"
        if result.returncode != 0 or not tree_file.exists():
            sys.stderr.write(result.stdout + result.stderr)
            sys.exit(f"pnr_units: Verilator could not elaborate {top}")
        tree = json.loads(tree_file.read_text())
    versions = {}
    for module in tree["modulesp"]:
        name = module["origName"]
        values = {}
        for stmt in module.get("stmtsp", []):
            if stmt.get("type") == "VAR" and stmt.get("isGParam"):
                value = const_value(stmt["valuep"][0] if stmt.get("valuep") else None)
                if value is None:
                    sys.exit(f"pnr_units: parameter {stmt['name']} of {name} is not a number")
                values[stmt["name"]] = value
        versions.setdefault(name, []).append(values)
    return versions


def default_values(modules):
    """Return {module: {parameter: default}}, each module elaborated alone."""
    with ThreadPoolExecutor(max_workers=4) as pool:
        found = pool.map(lambda name: elaborate((name, {}, 0))[name][0], modules)
        return dict(zip(modules, found))


def main():
    build, units, variants, glue = read_units()
    versions = elaborate(build)
    defaults = default_values(sorted({module for module, _, _ in units + variants
                                      if module in versions}))
    errors = []
    listed = {}
    for module, params, number in units + variants:
        if module not in versions:
            errors.append(f"line {number}: {module} is not in the reduced build")
            continue
        given = {name: int(value) for name, value in params.items()}
        base = defaults[module]
        matches = [v for v in versions[module]
                   if {k: x for k, x in v.items() if base.get(k) != x or k in given} == given]
        if not matches:
            found = "; ".join(" ".join(f"{k} {v[k]}" for k in sorted(v)) for v in versions[module])
            errors.append(f"line {number}: {module} {' '.join(f'{k} {v}' for k, v in params.items())}"
                          f" matches no version of the reduced build, which has: {found}")
            continue
        listed.setdefault(module, []).extend(id(v) for v in matches)
    for module, found in versions.items():
        if module not in listed:
            continue
        for version in found:
            if id(version) not in listed[module]:
                text = " ".join(f"{k} {version[k]}" for k in sorted(version))
                errors.append(f"{module} {text} has no unit or variant line")
    for message in errors:
        print(f"pnr_units: {message}")
    unit_names = sorted({module for module, _, _ in units})
    print(f"pnr_units: {len(units)} unit lines, {len(variants)} variant lines and "
          f"{len(glue)} glue modules checked against lpc_top "
          f"{' '.join(f'{k} {v}' for k, v in build[1].items())}, {len(errors)} mismatches")
    return 1 if errors or not unit_names else 0


if __name__ == "__main__":
    sys.exit(main())
