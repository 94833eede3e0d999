#!/usr/bin/env python3
# Register header check

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HEADER = "sw/include/lpc_regs.h"
LISTER = "dv/unit/config/lpc_regs_list.c"
COMPILERS = {
    "C": ["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic"],
    "C++": ["g++", "-x", "c++", "-std=c++11", "-Wall", "-Wextra", "-Werror", "-pedantic"],
}

# Default build parameters
DEFAULT_BUILD = {
    "NUM_HOSTS": 4, "NUM_MEDIA": 8, "NUM_DECODERS": 8, "MEDIA_EXTENTS": 256, "EXTENT_SHIFT": 28,
    "TRACKER_ENTRIES": 512, "SF_ENTRIES": 65536, "MEDIA_ID_WIDTH": 4, "READ_BUF_SLOTS": 64,
    "FEATURE_SF": 1, "FEATURE_DC": 1, "FEATURE_SCRUB": 1, "FEATURE_QOS_REG": 1,
}
LINES = {
    "param": re.compile(r"^param ([A-Z_]+) (\d+)$"),
    "read": re.compile(r"^read 0x([0-9a-fA-F]{4}) 0x([0-9a-fA-F]{8})$"),
    "ones": re.compile(r"^ones 0x([0-9a-fA-F]{4}) 0x([0-9a-fA-F]{8})( slverr)?$"),
    "reg": re.compile(r"^reg (LPC_[A-Z0-9_]+)(\([0-9,]+\))? 0x([0-9A-F]{4}) 0x([0-9A-F]{8}) "
                      r"0x([0-9A-F]{8}) 0x[0-9A-F]{8} (-|0x[0-9A-F]{8})$"),
    "absent": re.compile(r"^absent (LPC_[A-Z0-9_]+)$"),
    "code": re.compile(r"^code ([A-Z][A-Z0-9_]*) 0x([0-9a-fA-F]{8})$"),
}
RESET_MACRO = re.compile(r"^\s*#\s*define\s+(LPC_[A-Z0-9_]+)_RESET\b", re.M)


def parse(lines, kinds, where, problems):
    """Return the matches of each kind of line up to the end line, with a problem for any other."""
    found = {kind: [] for kind in kinds}
    ended = False
    for number, text in enumerate(lines, 1):
        kind = next((kind for kind in kinds if LINES[kind].match(text)), None)
        if ended:
            problems.append(f"{where}:{number}: line after the end: {text}")
        elif text == "end":
            ended = True
        elif kind is None:
            problems.append(f"{where}:{number}: cannot parse: {text}")
        else:
            found[kind].append(LINES[kind].match(text).groups())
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
    if result.returncode != 0 or "TEST PASSED" not in map(str.strip, result.stdout.splitlines()):
        problems.append(f"testbench failed (exit {result.returncode}), see {rundir}/tb.log")
        print("".join(f"    {line}\n" for line in result.stdout.splitlines()[-10:]), end="")
    if not dump.exists():
        problems.append("testbench wrote no register map")
        return []
    return dump.read_text().splitlines()


def list_header(root, rundir, params, languages, problems):
    """Compile the register lister in each language and return the lines it prints."""
    defines = [f"-DLPC_PARAM_{name}={value}u" for name, value in sorted(params.items())]
    outputs = []
    for language in languages:
        compiler = COMPILERS[language]
        if shutil.which(compiler[0]) is None:
            problems.append(f"{compiler[0]} is not installed, the header cannot be compiled")
            continue
        program = rundir / f"lpc_regs_list_{compiler[0]}{'' if params else '_default'}"
        print(f"regs_h: compiling {HEADER} as {language}: {' '.join(compiler)}"
              f"{'' if params else ', with the parameters that it assumes'}", flush=True)
        result = subprocess.run(compiler + [f"-I{root / 'sw/include'}", *defines, "-o",
                                            str(program), str(root / LISTER)],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            problems.append(f"{HEADER} does not compile as {language}:\n{result.stdout}")
            continue
        result = subprocess.run([str(program)], stdout=subprocess.PIPE, text=True)
        if result.returncode != 0:
            problems.append(f"the {language} register lister exited with {result.returncode}")
            continue
        outputs.append(result.stdout)
    if len(set(outputs)) > 1:
        problems.append("the register lists of the C and the C++ build differ")
    if not outputs:
        return []
    (rundir / ("header_regs.txt" if params else "header_default_regs.txt")).write_text(outputs[0])
    return outputs[0].splitlines()


def check_listed(root, listed, left_out, problems):
    """Check that every register with a reset value is listed or left out by a feature."""
    defined = set(RESET_MACRO.findall((root / HEADER).read_text()))
    problems += [f"{base} has a reset value in the header but is not in the list"
                 for base in sorted(defined - listed - left_out)]
    problems += [f"{base} is listed without a {base}_RESET macro in the header"
                 for base in sorted((listed | left_out) - defined)]
    problems += [f"{base} is listed and also left out of this build"
                 for base in sorted(listed & left_out)]
    if left_out:
        print(f"regs_h: left out of this build by its features: {', '.join(sorted(left_out))}",
              flush=True)


def codes(lines, where, problems):
    """Return {name: value} of the code lines, with a problem for a repeated name."""
    found = {}
    for name, value in lines:
        if name in found:
            problems.append(f"{where}: code {name} is given twice")
        found[name] = int(value, 16)
    return found


def report(problems):
    for problem in problems:
        print(f"ERROR: {problem}")
    print(f"TEST FAILED with {len(problems)} errors" if problems else "TEST PASSED")
    return 1 if problems else 0


def run_top(root, rundir, settings, testbench):
    """List the header at the parameters of a top-level build and run the test that reads it."""
    problems, params = [], {}
    for setting in settings:
        name, _, value = setting.partition("=")
        if not value.isdigit():
            problems.append(f"bad build parameter {setting}")
        elif name in DEFAULT_BUILD:
            params[name] = int(value)
    problems += [f"no value given for build parameter {name}"
                 for name in DEFAULT_BUILD if name not in params]
    if problems:
        return report(problems)

    # List the header registers
    header = parse(list_header(root, rundir, params, ("C", "C++"), problems),
                   ("param", "reg", "absent", "code"), "header list", problems)
    check_listed(root, {base for base, *_ in header["reg"]},
                 {base for (base,) in header["absent"]}, problems)
    if problems:
        return report(problems)
    listing = rundir / "header_regs.txt"
    print(f"regs_h: the header lists {len(header['reg'])} registers and "
          f"{len(header['code'])} codes, running "
          f"{Path(testbench[0]).name} on {listing.name}", flush=True)

    # Run the comparing test
    return subprocess.run(testbench + [f"+REG_LIST={listing}"], cwd=rundir).returncode


def main():
    parser = argparse.ArgumentParser(description="Compare the C register header with the RTL")
    parser.add_argument("--root", default=str(Path(__file__).resolve().parent.parent))
    parser.add_argument("--top", action="append", default=[], metavar="NAME=VALUE",
                        help="list the header at these parameters of a top-level build and run "
                             "its test with +REG_LIST, in place of the configuration testbench")
    parser.add_argument("testbench", nargs=argparse.REMAINDER,
                        help="the configuration testbench, or tb_top, and its arguments")
    args = parser.parse_args()
    root, rundir, problems = Path(args.root).resolve(), Path.cwd(), []
    if not args.testbench:
        print("regs_h: no testbench given\nTEST FAILED")
        return 1
    if args.top:
        return run_top(root, rundir, args.top, args.testbench)

    # Read the RTL register map
    rtl = parse(run_testbench(args.testbench, rundir, problems), ("param", "read", "ones", "code"),
                "RTL map", problems)
    params = {name: int(value) for name, value in rtl["param"]}
    reads = {int(offset, 16): int(value, 16) for offset, value in rtl["read"]}
    ones = {int(offset, 16): int(value, 16) for offset, value, _ in rtl["ones"]}
    print(f"regs_h: the RTL maps {len(reads)} addresses with "
          + ", ".join(f"{name}={value}" for name, value in params.items()), flush=True)
    if not params:
        problems.append("the testbench gave no build parameters")

    # List the header registers
    header = parse(list_header(root, rundir, params, ("C", "C++"), problems) if params else [],
                   ("param", "reg", "absent", "code"), "header list", problems)
    compiled = {name: int(value) for name, value in header["param"]}
    if params and compiled != params:
        problems.append(f"the header was compiled for {compiled}, the RTL was built with {params}")
    registers = {}
    for base, index, offset, reset, first, written in header["reg"]:
        name, offset = base + (index or ""), int(offset, 16)
        if offset in registers:
            problems.append(f"{name} and {registers[offset]['name']} share offset 0x{offset:04X}")
            continue
        registers[offset] = {"name": name, "base": base, "reset": int(reset, 16),
                             "first": int(first, 16),
                             "ones": None if written == "-" else int(written, 16)}
    print(f"regs_h: the header lists {len(registers)} registers", flush=True)

    # Check the assumed parameters
    default = parse(list_header(root, rundir, {}, ("C",), problems),
                    ("param", "reg", "absent", "code"), "default list", problems)
    assumed = {name: int(value) for name, value in default["param"]}
    if assumed != DEFAULT_BUILD:
        problems.append(f"the header assumes {assumed}, the default build is {DEFAULT_BUILD}")

    # Check the listed registers
    check_listed(root, {register["base"] for register in registers.values()},
                 {base for (base,) in header["absent"]}, problems)

    # Compare offsets and values
    compared = 0
    for offset in sorted(set(registers) | set(reads)):
        register = registers.get(offset)
        name = register and register["name"]
        if register is None:
            problems.append(f"0x{offset:04X} is mapped in the RTL (reads 0x{reads[offset]:08X}) "
                            "but no register of the header has it")
        elif offset not in reads:
            problems.append(f"{name} at 0x{offset:04X} is not mapped in the RTL")
        elif reads[offset] != register["first"]:
            problems.append(f"{name} at 0x{offset:04X}: the header expects 0x{register['first']:08X} "
                            f"after reset (reset value 0x{register['reset']:08X}), "
                            f"the RTL reads 0x{reads[offset]:08X}")
        if register is None or offset not in reads or register["ones"] is None:
            continue
        compared += 1
        if offset not in ones:
            problems.append(f"{name} at 0x{offset:04X} was not written by the testbench")
        elif ones[offset] != register["ones"]:
            problems.append(f"{name} at 0x{offset:04X}: the header's writable bits give "
                            f"0x{register['ones']:08X} after a write of all ones, "
                            f"the RTL reads 0x{ones[offset]:08X}")
    print(f"regs_h: compared {len(registers)} offsets and reset values and the writable bits "
          f"of {compared} registers", flush=True)

    # Compare the field codes
    rtl_codes = codes(rtl["code"], "RTL map", problems)
    header_codes = codes(header["code"], "header list", problems)
    for name in sorted(set(rtl_codes) | set(header_codes)):
        if name not in header_codes:
            problems.append(f"code {name} of the RTL package is not in the header")
        elif name not in rtl_codes:
            problems.append(f"LPC_{name} of the header is not a code of the RTL package")
        elif rtl_codes[name] != header_codes[name]:
            problems.append(f"LPC_{name} is 0x{header_codes[name]:X} in the header and "
                            f"0x{rtl_codes[name]:X} in the RTL package")
    if not rtl_codes or not header_codes:
        problems.append(f"no codes to compare, {len(rtl_codes)} from the RTL package and "
                        f"{len(header_codes)} from the header")
    print(f"regs_h: compared {len(header_codes)} field codes with the RTL package", flush=True)

    return report(problems)


if __name__ == "__main__":
    sys.exit(main())
