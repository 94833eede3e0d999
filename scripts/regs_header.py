#!/usr/bin/env python3
# Check of sw/include/lpc_regs.h against the register map of the RTL

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HEADER = "sw/include/lpc_regs.h"
LISTER = "dv/unit/config/lpc_regs_list.c"
COMPILERS = [
    ("C", ["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic"]),
    ("C++", ["g++", "-x", "c++", "-std=c++11", "-Wall", "-Wextra", "-Werror", "-pedantic"]),
]
# Parameters of the default build, from the specification's parameter table
DEFAULT_BUILD = {
    "NUM_HOSTS": 4, "NUM_MEDIA": 8, "NUM_DECODERS": 8, "MEDIA_EXTENTS": 256, "EXTENT_SHIFT": 28,
    "TRACKER_ENTRIES": 512, "SF_ENTRIES": 65536, "MEDIA_ID_WIDTH": 4, "READ_BUF_SLOTS": 64,
    "FEATURE_SF": 1, "FEATURE_DC": 1, "FEATURE_SCRUB": 1, "FEATURE_QOS_REG": 1,
}
PARAM_LINE = re.compile(r"^param ([A-Z_]+) (\d+)$")
READ_LINE = re.compile(r"^read 0x([0-9a-fA-F]{4}) 0x([0-9a-fA-F]{8})$")
ONES_LINE = re.compile(r"^ones 0x([0-9a-fA-F]{4}) 0x([0-9a-fA-F]{8})( slverr)?$")
REG_LINE = re.compile(r"^reg (LPC_[A-Z0-9_]+)(\([0-9,]+\))? 0x([0-9A-F]{4}) 0x([0-9A-F]{8}) "
                      r"0x([0-9A-F]{8}) (-|0x[0-9A-F]{8})$")
ABSENT_LINE = re.compile(r"^absent (LPC_[A-Z0-9_]+)$")
RESET_MACRO = re.compile(r"^\s*#\s*define\s+(LPC_[A-Z0-9_]+)_RESET\b", re.M)


def parse(lines, patterns, where, problems):
    """Split lines into matches of each pattern, with a problem for any other line."""
    found = {key: [] for key in patterns}
    ended = False
    for number, text in enumerate(lines, 1):
        if ended:
            problems.append(f"{where}:{number}: line after the end: {text}")
            continue
        if text == "end":
            ended = True
            continue
        for key, pattern in patterns.items():
            match = pattern.match(text)
            if match:
                found[key].append(match)
                break
        else:
            problems.append(f"{where}:{number}: cannot parse: {text}")
    if not ended:
        problems.append(f"{where}: no end line, the list is cut short")
    return found


def run_testbench(command, rundir, problems):
    """Run the testbench in its dump mode and return the lines of its dump."""
    dump = rundir / "rtl_regs.txt"
    dump.unlink(missing_ok=True)
    print(f"regs_h: reading the register map of {Path(command[0]).name} over APB", flush=True)
    result = subprocess.run(command + [f"+REG_DUMP={dump}"], cwd=rundir, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace")
    (rundir / "tb.log").write_text(result.stdout)
    passed = any(line.strip() == "TEST PASSED" for line in result.stdout.splitlines())
    if result.returncode != 0 or not passed:
        problems.append(f"testbench failed (exit {result.returncode}), see {rundir}/tb.log")
        for line in result.stdout.splitlines()[-10:]:
            print(f"    {line}")
    if not dump.exists():
        problems.append("testbench wrote no register map")
        return []
    return dump.read_text().splitlines()


def list_header(root, rundir, params, problems, compilers=COMPILERS):
    """Compile the register lister as C and as C++ and return the lines it prints."""
    defines = [f"-DLPC_PARAM_{name}={value}u" for name, value in sorted(params.items())]
    outputs = []
    for language, compiler in compilers:
        if shutil.which(compiler[0]) is None:
            problems.append(f"{compiler[0]} is not installed, the header cannot be compiled")
            continue
        program = rundir / f"lpc_regs_list_{compiler[0]}{'' if params else '_default'}"
        command = compiler + [f"-I{root / 'sw/include'}"] + defines + [
            "-o", str(program), str(root / LISTER)]
        print(f"regs_h: compiling {HEADER} as {language}: {' '.join(compiler)}"
              f"{'' if params else ', with the parameters that it assumes'}", flush=True)
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        if result.returncode != 0:
            problems.append(f"{HEADER} does not compile as {language}:\n{result.stdout}")
            continue
        result = subprocess.run([str(program)], stdout=subprocess.PIPE, text=True)
        if result.returncode != 0:
            problems.append(f"the {language} register lister exited with {result.returncode}")
            continue
        outputs.append(result.stdout)
    if len(outputs) == 2 and outputs[0] != outputs[1]:
        problems.append("the register lists of the C and the C++ build differ")
    if not outputs:
        return []
    name = "header_regs.txt" if params else "header_default_regs.txt"
    (rundir / name).write_text(outputs[0])
    return outputs[0].splitlines()


def main():
    parser = argparse.ArgumentParser(description="Compare the C register header with the RTL")
    parser.add_argument("--root", default=str(Path(__file__).resolve().parent.parent))
    parser.add_argument("testbench", nargs=argparse.REMAINDER,
                        help="the configuration testbench and its arguments")
    args = parser.parse_args()
    root = Path(args.root).resolve()
    rundir = Path.cwd()
    problems = []
    if not args.testbench:
        print("regs_h: no testbench given")
        print("TEST FAILED")
        return 1

    # Register map of the RTL
    rtl = parse(run_testbench(args.testbench, rundir, problems),
                {"param": PARAM_LINE, "read": READ_LINE, "ones": ONES_LINE}, "RTL map", problems)
    params = {match.group(1): int(match.group(2)) for match in rtl["param"]}
    reads = {int(match.group(1), 16): int(match.group(2), 16) for match in rtl["read"]}
    ones = {int(match.group(1), 16): int(match.group(2), 16) for match in rtl["ones"]}
    print(f"regs_h: the RTL maps {len(reads)} addresses with "
          + ", ".join(f"{name}={value}" for name, value in params.items()), flush=True)
    if not params:
        problems.append("the testbench gave no build parameters")

    # Register list of the header at the same parameters
    header = parse(list_header(root, rundir, params, problems) if params else [],
                   {"param": PARAM_LINE, "reg": REG_LINE, "absent": ABSENT_LINE}, "header list",
                   problems)
    compiled = {match.group(1): int(match.group(2)) for match in header["param"]}
    if params and compiled != params:
        problems.append(f"the header was compiled for {compiled}, the RTL was built with {params}")
    registers = {}
    for match in header["reg"]:
        name = match.group(1) + (match.group(2) or "")
        offset = int(match.group(3), 16)
        expected_ones = None if match.group(6) == "-" else int(match.group(6), 16)
        if offset in registers:
            problems.append(f"{name} and {registers[offset]['name']} share offset 0x{offset:04X}")
            continue
        registers[offset] = {"name": name, "base": match.group(1),
                             "reset": int(match.group(4), 16), "first": int(match.group(5), 16),
                             "ones": expected_ones}
    print(f"regs_h: the header lists {len(registers)} registers", flush=True)

    # The parameters that the header assumes must be those of the default build
    default = parse(list_header(root, rundir, {}, problems, COMPILERS[:1]), {
        "param": PARAM_LINE, "reg": REG_LINE, "absent": ABSENT_LINE}, "default list", problems)
    assumed = {match.group(1): int(match.group(2)) for match in default["param"]}
    if assumed != DEFAULT_BUILD:
        problems.append(f"the header assumes {assumed}, the default build is {DEFAULT_BUILD}")

    # Every register of the header, known by its reset value, must be listed
    # or left out by a feature of the build
    text = (root / HEADER).read_text()
    defined = set(RESET_MACRO.findall(text))
    listed = {register["base"] for register in registers.values()}
    left_out = {match.group(1) for match in header["absent"]}
    for base in sorted(defined - listed - left_out):
        problems.append(f"{base} has a reset value in the header but is not in the list")
    for base in sorted((listed | left_out) - defined):
        problems.append(f"{base} is listed without a {base}_RESET macro in the header")
    for base in sorted(listed & left_out):
        problems.append(f"{base} is listed and also left out of this build")
    if left_out:
        print(f"regs_h: left out of this build by its features: {', '.join(sorted(left_out))}",
              flush=True)

    # Compare offsets, first reads and the read back of all ones
    compared_ones = 0
    for offset in sorted(set(registers) | set(reads)):
        register = registers.get(offset)
        if register is None:
            problems.append(f"0x{offset:04X} is mapped in the RTL (reads 0x{reads[offset]:08X}) "
                            "but no register of the header has it")
            continue
        name = register["name"]
        if offset not in reads:
            problems.append(f"{name} at 0x{offset:04X} is not mapped in the RTL")
            continue
        if reads[offset] != register["first"]:
            problems.append(f"{name} at 0x{offset:04X}: the header expects 0x{register['first']:08X} "
                            f"after reset (reset value 0x{register['reset']:08X}), "
                            f"the RTL reads 0x{reads[offset]:08X}")
        if register["ones"] is not None:
            compared_ones += 1
            if offset not in ones:
                problems.append(f"{name} at 0x{offset:04X} was not written by the testbench")
            elif ones[offset] != register["ones"]:
                problems.append(f"{name} at 0x{offset:04X}: the header's writable bits give "
                                f"0x{register['ones']:08X} after a write of all ones, "
                                f"the RTL reads 0x{ones[offset]:08X}")
    print(f"regs_h: compared {len(registers)} offsets and reset values and the writable bits "
          f"of {compared_ones} registers", flush=True)

    # Report
    for problem in problems:
        print(f"ERROR: {problem}")
    if problems:
        print(f"TEST FAILED with {len(problems)} errors")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
