#!/usr/bin/env python3
# Unit and top-level test runner

import argparse
import fnmatch
import json
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VERILATOR = ["--assert", "-Wno-fatal", "-Werror-USERERROR", "-Werror-USERFATAL",
             "--x-initial", "unique", "-j", "2"]
VERILATOR_BUILD = ["verilator", "--cc", "--exe", "--main", "--timing"] + VERILATOR
VERILATOR_LIBRARY = ["verilator", "--cc"] + VERILATOR
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "dv/coverage/scope.vlt"]
COVERAGE_FILE = "coverage.dat"
SIM_ARGS = ["+verilator+rand+reset+2"]
RELEASE_BUILDS = "dv/tests/release_builds"
KNOWN_FAILURES = "dv/tests/known_failures.list"

# A test is stopped at its limit in CPU seconds, or at four times as much wall clock
WALL_LIMIT_FACTOR = 4

# Modules compiled once per top-level build as a library that every instance
# links, with the parameter of tb_top that counts their instances. Verilator
# writes the C++ of a module once per instance, and the homes alone were half
# of a build.
LIBRARY_MODULES = {
    "lpc_home": ("rtl/home/lpc_home.sv", "NUM_MEDIA"),
    "lpc_host_port": ("rtl/host/lpc_host_port.sv", "NUM_HOSTS"),
    "lpc_addr_decode": ("rtl/host/lpc_addr_decode.sv", "NUM_HOSTS"),
}
LIBRARY_ONE_FILE_BYTES = 4_000_000
CHECKER_DIRS = ("dv/checkers/", "dv/coverage/", "+incdir+")
PARAMETER = re.compile(r"^\s*parameter\s+.*?\b([A-Z][A-Z0-9_]*)\s*=\s*(.+?),?\s*$")
BIND = r"^[ \t]*bind\s+{}\s[^;]*;[ \t]*\n?"

# The library wrapper frees its model in its final block, before main writes
# the coverage counters that the model holds, so the exit frees it instead
LIBRARY_FREE = "delete handlep__V;"

# Small class files are joined, and the tb_top procedures, which
# scripts/tb_top_opt.mk compiles at -O0 without the precompiled header, are
# joined into files of a bounded size under a name that makefile selects
SMALL_FILE_BYTES = 64_000
PROCEDURE_GROUP_BYTES = 4_000_000
PROCEDURE_FILE = re.compile(r"_tb_top__[0-9]+$")
VERILATOR_GROUP = re.compile(r"_vm_classes_")
CLASS_LIST = r"^VM_CLASSES_{} \+= \\\n((?:[ \t]+\S+ \\\n)*)"

# Register header checks
HEADER_UNIT, HEADER_TEST = "config", "lpc_regs_h"
HEADER_TOP_TEST = "regs_header"
SV_NUMBER = re.compile(r"^(?:[0-9]*'([bdh]))?([0-9a-fA-F_]+)$")
PASS_LINE = re.compile(r"^\s*(\S+\s+)?TEST PASSED\s*$")
FAIL_LINE = re.compile(r"TEST FAILED|^%(Error|Fatal)")
SEED = re.compile(r"^[1-9][0-9]*$")
CONFIG_ARG = re.compile(r"^(-G[A-Za-z_][A-Za-z0-9_]*=\S+|\+define\+\S+|-D\S+)$")


def read_lines(path):
    """Return (line number, words) for each line that is not blank or a comment."""
    return [(number, shlex.split(text.split("#", 1)[0]))
            for number, text in enumerate(Path(path).read_text().splitlines(), 1)
            if text.split("#", 1)[0].strip()]


def read_configs(path, errors, owner):
    """Return {name: args} of a configs file, one default build if there is none."""
    if not path.exists():
        return {"default": []}
    configs = {}
    for number, (name, *args) in read_lines(path):
        if name in configs or "/" in name or not all(CONFIG_ARG.match(arg) for arg in args):
            errors.append((f"{owner}/{name}", f"{path}:{number}: bad config line"))
        else:
            configs[name] = args
    if not configs:
        errors.append((owner, f"{path}: no config lines"))
    return configs


def make_plan(root, build):
    """Collect every build and test of dv/unit/*/ and dv/tests/tests.list."""
    root, build = Path(root).resolve(), Path(build).resolve()
    builds, tests, errors = {}, {}, []

    def add_build(name, exe, opt, make, args, release=False, libraries=()):
        builds[name] = {"dir": str(build / name), "exe": exe, "opt": opt, "make": make,
                        "args": args, "coverage": COVERAGE_ARGS, "release": release,
                        "libraries": list(libraries)}

    # Unit testbenches
    for unit_dir in sorted((root / "dv/unit").glob("*/")):
        unit = unit_dir.name
        if not (unit_dir / "tb.f").exists():
            errors.append((f"unit/{unit}", f"dv/unit/{unit}/tb.f missing"))
            continue
        for config, args in read_configs(unit_dir / "configs", errors, f"unit/{unit}").items():
            name = f"unit/{unit}/{config}"
            add_build(name, f"Vtb_{unit}", "-O0", ["VM_PARALLEL_BUILDS=0"],
                      ["-f", f"dv/unit/{unit}/tb.f", "--top-module", f"tb_{unit}"] + args)
            tests[name] = {"build": name, "dir": str(build / name / "run"),
                           "args": ["+verilator+seed+1"] + SIM_ARGS}
            if unit == HEADER_UNIT:
                tests[f"{name}/{HEADER_TEST}"] = dict(
                    tests[name], dir=str(build / name / HEADER_TEST),
                    wrapper=[sys.executable, str(ROOT / "scripts/regs_header.py"),
                             "--root", str(root)])

    # Top-level builds
    test_list = root / "dv/tests/tests.list"
    if not test_list.exists():
        errors.append(("top", "dv/tests/tests.list missing"))
    else:
        configs = read_configs(root / "dv/tests/configs", errors, "top")
        release = set()
        if (root / RELEASE_BUILDS).exists():
            for number, words in read_lines(root / RELEASE_BUILDS):
                if len(words) == 1 and words[0] in configs:
                    release.add(words[0])
                else:
                    errors.append((f"top/{words[0]}", f"{RELEASE_BUILDS}:{number}: not a build "
                                   "of dv/tests/configs"))
        headers = {module: read_header(root, source, module, errors)
                   for module, (source, _) in LIBRARY_MODULES.items()}
        defaults = read_header(root, "dv/tb/tb_top.sv", "tb_top", errors)
        for config, args in configs.items():
            add_build(f"top/{config}", "Vtb_top", "-O1",
                      ["-f", str(ROOT / "scripts/tb_top_opt.mk")],
                      ["-f", "rtl/lpc.f", "-f", "dv/tb/tb.f", "--top-module", "tb_top"] + args,
                      config in release, libraries(headers, defaults, args))
        if not (root / "dv/tb/tb.f").exists():
            errors.append(("top", "dv/tb/tb.f missing"))

        # Top-level tests
        for number, words in read_lines(test_list):
            where = f"dv/tests/tests.list:{number}"
            if len(words) < 3:
                errors.append((f"top/{where}", "line needs TEST CONFIG SEED"))
                continue
            test, config, seed, plusargs = words[0], words[1], words[2], words[3:]
            name = f"top/{config}/{test}/{seed}"
            if config not in configs:
                errors.append((name, f"{where}: config {config} is not in dv/tests/configs"))
            elif not SEED.match(seed):
                # Seed 0 would make Verilator pick a seed of its own
                errors.append((name, f"{where}: seed must be a positive integer"))
            elif name in tests:
                errors.append((name, f"{where}: repeats an earlier line"))
            else:
                tests[name] = {"build": f"top/{config}",
                               "dir": str(build / "top" / config / "run" / test / seed),
                               "args": [f"+TEST={test}", f"+SEED={seed}",
                                        f"+verilator+seed+{seed}"] + SIM_ARGS + plusargs}
                if test == HEADER_TOP_TEST and defaults is not None:
                    tests[name]["wrapper"] = [
                        sys.executable, str(ROOT / "scripts/regs_header.py"), "--root",
                        str(root)] + [f"--top={parameter}={value}" for parameter, value in
                                      build_parameters(defaults, configs[config], name, errors)]
    return {"root": str(root), "cache": str(build / "ccache"), "builds": builds,
            "tests": tests, "errors": errors}


def read_header(root, source, module, errors):
    """Return a module's header up to the end of its port list, and its parameters."""
    path = Path(root) / source
    lines = path.read_text().splitlines() if path.exists() else []
    start = next((index for index, text in enumerate(lines)
                  if text.startswith(f"module {module}")), None)
    end = next((index for index, text in enumerate(lines) if text == ");"), None)
    if start is None or end is None or end < start:
        errors.append(("top", f"{source}: cannot find the header of {module}"))
        return None
    parameters = dict(match.groups() for match in map(PARAMETER.match, lines[start:end]) if match)
    return {"module": module, "source": source, "header": "\n".join(lines[start:end + 1]),
            "parameters": parameters}


def build_parameters(defaults, args, name, errors):
    """Return (name, value) of every tb_top parameter of a build, with its overrides."""
    values = dict(defaults["parameters"], **dict(
        arg[2:].split("=", 1) for arg in args if arg.startswith("-G")))
    numbers = []
    for parameter, text in values.items():
        match = SV_NUMBER.match(text.strip())
        if match is None:
            errors.append((name, f"parameter {parameter} = {text} is not a number"))
            continue
        base = {"b": 2, "h": 16}.get(match.group(1), 10)
        numbers.append((parameter, int(match.group(2).replace("_", ""), base)))
    return numbers


def libraries(headers, defaults, args):
    """Return the libraries of a top-level build, one per module with several instances."""
    overrides = dict(arg[2:].split("=", 1) for arg in args if arg.startswith("-G"))
    defines = [arg for arg in args if not arg.startswith("-G")]
    chosen = []
    for module, (_, count) in LIBRARY_MODULES.items():
        header = headers[module]
        if header is None or defaults is None:
            continue
        if overrides.get(count, defaults["parameters"].get(count, "1")).strip() != "1":
            values = {name: overrides.get(name, value)
                      for name, value in header["parameters"].items()}
            chosen.append(dict(header, values=values, defines=defines))
    return chosen


def cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def compile_build(plan, name, quiet=False):
    """Verilate and compile one build, return True on success."""
    spec = plan["builds"][name]
    out = Path(spec["dir"])
    out.mkdir(parents=True, exist_ok=True)
    (out / ".built").unlink(missing_ok=True)
    environment = dict(os.environ)
    cache = []
    if shutil.which("ccache"):
        cache = ["OBJCACHE=ccache"]
        environment.setdefault("CCACHE_DIR", plan["cache"])
    if not quiet:
        print(f"build {name}", flush=True)
    start, cpu_start = time.time(), cpu_seconds()

    # Libraries, then the model
    args, status = spec["args"], 0
    (out / "build.log").write_text("")
    if spec["libraries"]:
        args, status = build_libraries(plan, spec, out, cache, environment)
        (out / spec["exe"]).unlink(missing_ok=True)

    # Verilate and compile
    command = VERILATOR_BUILD + ["--Mdir", str(out), "-o", spec["exe"]] + spec["coverage"] + args
    make = ["make", "-C", str(out), "-f", f"{spec['exe']}.mk", "-j", "2",
            f"OPT_FAST={spec['opt']}"] + spec["make"] + cache
    (out / "build.cmd").write_text(shlex.join(command) + "\n")
    if status == 0:
        status = run_logged(command, plan["root"], out / "build.log", environment)
    if status == 0:
        if "VM_PARALLEL_BUILDS=0" not in make:
            make += join_small_files(out, spec["exe"])
        with open(out / "build.cmd", "a") as record:
            record.write(shlex.join(make) + "\n")
        status = run_logged(make, plan["root"], out / "build.log", environment)
    if status != 0 or not (out / spec["exe"]).exists():
        if not quiet:
            print(f"BUILD FAILED {name} (exit {status}), last lines of {out}/build.log:")
            print_tail(out / "build.log")
        return False
    seconds, cpu = time.time() - start, cpu_seconds() - cpu_start
    (out / ".built").write_text(json.dumps({"seconds": seconds, "cpu": cpu}))
    if not quiet:
        print(f"built {name} in {seconds:.0f} s, {cpu:.0f} s of CPU", flush=True)
    return True


def run_logged(command, cwd, log, environment):
    with open(log, "a") as output:
        return subprocess.run(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT,
                              env=environment).returncode


def join_small_files(out, prefix):
    """Join small C++ files and the tb_top procedures, return the make arguments listing them."""
    path = out / f"{prefix}_classes.mk"
    classes = path.read_text() if path.exists() else ""
    arguments = []
    for kind, suffix in (("FAST", ""), ("SLOW", "__Slow")):
        match = re.search(CLASS_LIST.format(kind), classes, re.M)
        names = match.group(1).replace("\\", " ").split() if match else []
        sizes = {name: (out / f"{name}.cpp").stat().st_size for name in names}

        # Group small files
        groups = [(f"{prefix}__joined{suffix}", [
            name for name in names if sizes[name] < SMALL_FILE_BYTES
            and not PROCEDURE_FILE.search(name) and not VERILATOR_GROUP.search(name)])]
        procedures = []
        for name in filter(PROCEDURE_FILE.search, names):
            if not procedures or sum(map(sizes.get, procedures[-1])) + sizes[name] > \
                    PROCEDURE_GROUP_BYTES:
                procedures.append([])
            procedures[-1].append(name)
        groups += [(f"{prefix}_tb_top__joined{index}", parts)
                   for index, parts in enumerate(procedures)]

        # Write the joined files
        joined = {}
        for group, parts in groups:
            if len(parts) < 2:
                continue
            text = "".join(f'#include "{name}.cpp"\n' for name in parts)
            path = out / f"{group}.cpp"
            if not path.exists() or path.read_text() != text:
                path.write_text(text)
            joined.update(dict.fromkeys(parts, group))
        if joined:
            kept = [name for name in names if name not in joined] + list(dict.fromkeys(
                joined.values()))
            arguments.append(f"VM_CLASSES_{kind}={' '.join(kept)}")
    return arguments


def build_libraries(plan, spec, out, cache, environment):
    """Compile the libraries of a build and return the build's arguments that link them."""
    root = Path(plan["root"])
    work = out / "libraries"
    work.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    checkers = [text.strip() for text in (root / "dv/tb/tb.f").read_text().splitlines()
                if text.strip().startswith(CHECKER_DIRS)]
    (work / "library.f").write_text("\n".join(["-f rtl/lpc.f"] + checkers) + "\n")
    stand_ins, linked = {}, []
    for library in spec["libraries"]:
        module, values = library["module"], library["values"]
        name, folder = f"{module}_library", work / module

        # Compile with bound checkers
        command = VERILATOR_LIBRARY + ["--lib-create", name, "--top-module", module, "--Mdir",
                                       str(folder)] + spec["coverage"] + [
            "-f", str(work / "library.f")] + [
            f"-G{parameter}={value}" for parameter, value in values.items()] + library["defines"]
        status = run_logged(command, root, log, environment)
        if status != 0:
            return spec["args"], status
        make = ["make", "-C", str(folder), "-f", f"V{module}.mk", "-j", "2",
                f"OPT_FAST={spec['opt']}"] + cache
        joined = ("__ALL.cpp", "__joined.cpp", "__joined__Slow.cpp")
        size = sum(path.stat().st_size for path in folder.glob("*.cpp")
                   if not path.name.endswith(joined))
        make += ["VM_PARALLEL_BUILDS=0"] if size < LIBRARY_ONE_FILE_BYTES else \
            join_small_files(folder, f"V{module}")
        (work / f"{module}.cmd").write_text(shlex.join(command) + "\n" + shlex.join(make) + "\n")
        wrapper = folder / f"{name}.cpp"
        text = wrapper.read_text() if wrapper.exists() else ""
        if text.count(LIBRARY_FREE) != 1:
            with open(log, "a") as output:
                output.write(f"{wrapper} does not free its model once with {LIBRARY_FREE}\n")
            return spec["args"], 1
        if f"// {LIBRARY_FREE}" not in text:
            wrapper.write_text(text.replace(LIBRARY_FREE, f"// {LIBRARY_FREE}"))
        status = run_logged(make, root, log, environment)
        archive = folder / f"lib{name}.a"
        if status != 0 or not archive.exists():
            return spec["args"], status or 1
        linked += [str(folder / f"{name}.sv"), str(archive.resolve())]

        # Stand-in module
        mismatch = " ||\n      ".join(f"{parameter} != ({value})"
                                       for parameter, value in values.items())
        stand_ins[library["source"]] = work / f"{module}.sv"
        (work / f"{module}.sv").write_text(
            f"// {module} linked from {name}, written by scripts/tests.py\n\n"
            f"{library['header']}\n\n"
            f"  if ({mismatch}) begin : g_library_parameters\n"
            f"    $error(\"{name} was built for other parameters\");\n"
            f"  end\n\n"
            f"  {name} u_library (.*);\n\n"
            f"endmodule\n")

    # Point lists at stand-ins
    binds = re.compile("|".join(BIND.format(library["module"]) for library in spec["libraries"]),
                       re.M)
    lists = {}
    for file_list, kind in (("rtl/lpc.f", "rtl"), ("dv/tb/tb.f", "tb")):
        lines, replaced = [], 0
        for text in (root / file_list).read_text().splitlines():
            word = text.strip()
            if word in stand_ins:
                text, replaced = str(stand_ins[word]), replaced + 1
            elif word.endswith(".sv") and (root / word).exists():
                kept, count = binds.subn("", (root / word).read_text())
                if count:
                    text = str(work / Path(word).name)
                    (work / Path(word).name).write_text(kept)
            lines.append(text)
        if kind == "rtl" and replaced != len(stand_ins):
            with open(log, "a") as output:
                output.write(f"{file_list} does not list each of {', '.join(stand_ins)} once\n")
            return spec["args"], 1
        lists[file_list] = work / f"{kind}.f"
        lists[file_list].write_text("\n".join(lines) + "\n")
    return [str(lists.get(arg, arg)) for arg in spec["args"]] + linked, 0


def run_test(plan, name, timeout):
    """Run one test and return (verdict, reason, seconds), verdict PASS, FAIL or TIMEOUT."""
    spec = plan["tests"][name]
    build = plan["builds"][spec["build"]]
    rundir = Path(spec["dir"])
    rundir.mkdir(parents=True, exist_ok=True)
    command = spec.get("wrapper", []) + [str(Path(build["dir"]) / build["exe"])] + spec["args"]
    (rundir / "run.cmd").write_text(shlex.join(command) + "\n")
    (rundir / COVERAGE_FILE).unlink(missing_ok=True)
    start = time.time()

    # Stop the test with SIGXCPU at its CPU limit, without a core file
    def limit():
        resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout + 30))
        resource.setrlimit(resource.RLIMIT_CORE, (0, 0))

    with open(rundir / "run.log", "w") as log:
        process = subprocess.Popen(command, cwd=rundir, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True,
                                   preexec_fn=limit)
        try:
            status = process.wait(timeout=timeout * WALL_LIMIT_FACTOR)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return ("TIMEOUT", f"wall-clock limit of {timeout * WALL_LIMIT_FACTOR} s",
                    time.time() - start)
    seconds = time.time() - start
    lines = (rundir / "run.log").read_text(errors="replace").splitlines()
    failed = [line for line in lines if FAIL_LINE.search(line)]
    if status == -signal.SIGXCPU:
        return "TIMEOUT", f"CPU limit of {timeout} s", seconds
    if status != 0:
        return "FAIL", f"exit status {status}", seconds
    if failed:
        return "FAIL", f"log reports failure: {failed[0].strip()}", seconds
    if not any(PASS_LINE.match(line) for line in lines):
        return "FAIL", "no TEST PASSED line", seconds
    return "PASS", "", seconds


def print_tail(path, count=15):
    if Path(path).exists():
        for line in Path(path).read_text(errors="replace").splitlines()[-count:]:
            print(f"    {line}")


def read_known(root, errors):
    """Return {pattern: reason} of the known failures."""
    path = Path(root) / KNOWN_FAILURES
    known = {}
    for number, text in enumerate(path.read_text().splitlines() if path.exists() else [], 1):
        words = text.strip().split(None, 1)
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 2:
            errors.append(("known_failures", f"{path.name}:{number}: entry has no reason"))
        else:
            known[words[0]] = words[1]
    return known


def known_reason(known, name):
    """Match a full test name, a glob over it, or a bare top-level test name."""
    parts = name.split("/")
    for pattern, reason in known.items():
        if fnmatch.fnmatchcase(name, pattern) or (
                "/" not in pattern and parts[0] == "top" and len(parts) == 4
                and parts[2] == pattern):
            return reason
    return None


def load_mutants():
    sys.path.insert(0, str(ROOT / "dv/mutants"))
    import run as mutants  # noqa: E402
    return mutants


def write_makefile(plan, build, args, mutant_rows):
    """Write the make rules that build and run everything in one job pool."""
    script = Path(__file__).resolve()
    lines = [".PHONY: all FORCE", "FORCE:"]
    results = []
    for name, spec in plan["builds"].items():
        lines += [f"{spec['dir']}/.built:{'' if args.reuse else ' FORCE'}",
                  f"\t@python3 {script} compile --build {build} {name}"]

    # Top-level builds first
    for name, spec in sorted(plan["tests"].items(), key=lambda item: not item[0].startswith("top/")):
        results.append(f"{spec['dir']}/result.json")
        lines += [f"{results[-1]}: {plan['builds'][spec['build']]['dir']}/.built",
                  f"\t@python3 {script} exec --build {build} --timeout {args.timeout} {name}"]

    # Mutants after their tests
    for row in mutant_rows:
        results.append(str(load_mutants().outcome_path(build, row["id"])))
        lines += [f"{results[-1]}: {plan['tests'][row['test']]['dir']}/result.json",
                  f"\t@python3 {ROOT / 'dv/mutants/run.py'} --build {build} "
                  f"--timeout {args.mutant_timeout} --row {row['id']} "
                  f"{plan['tests'][row['test']]['dir']}/result.json"]
    path = build / "test/plan.mk"
    path.write_text("\n".join(["all: " + " ".join(results)] + lines) + "\n")
    return path


def command_run(args):
    build = Path(args.build).resolve()
    (build / "test").mkdir(parents=True, exist_ok=True)
    plan = make_plan(ROOT, build)

    # Keep the tests named by --only, or else those of the CI or the release builds
    if args.only:
        def chosen(name):
            return any(fnmatch.fnmatchcase(name, pattern) for pattern in args.only.split(","))
        plan["errors"] = [error for error in plan["errors"] if chosen(error[0])]
    else:
        def chosen(name):
            return plan["builds"][plan["tests"][name]["build"]]["release"] == args.release
    plan["tests"] = {name: spec for name, spec in plan["tests"].items() if chosen(name)}
    needed = {spec["build"] for spec in plan["tests"].values()}
    plan["builds"] = {name: spec for name, spec in plan["builds"].items() if name in needed}
    (build / "test/plan.json").write_text(json.dumps(plan, indent=1))
    (build / "test/cpu.json").unlink(missing_ok=True)
    for spec in plan["tests"].values():
        Path(spec["dir"], "result.json").unlink(missing_ok=True)
    kind = "named" if args.only else "release" if args.release else "CI"
    print(f"tests: {len(plan['builds'])} builds, {len(plan['tests'])} {kind} tests, "
          f"{args.jobs} jobs, a limit of {args.timeout} CPU s per test", flush=True)

    # Pick the mutants
    mutant_rows, mutant_problems = [], []
    if args.mutants:
        mutants = load_mutants()
        selected = mutants.select_rows(mutants.ROOT / "dv/mutants/mutants.tsv",
                                       mutants.ROOT / "dv/mutants/ci_units")
        if selected is None:
            mutant_problems.append("the mutant table could not be read")
        else:
            rows, units, mutant_problems = selected
            for row in rows:
                if row["test"] in plan["tests"]:
                    mutant_rows.append(row)
                    mutants.outcome_path(build, row["id"]).unlink(missing_ok=True)
                else:
                    mutant_problems.append(f"{row['id']} names test {row['test']}, which is not run")
            print(f"mutants: {len(mutant_rows)} rows of units {', '.join(units) or '-'}, "
                  f"a limit of {args.mutant_timeout} CPU s per run, after their tests pass",
                  flush=True)

    # Build and run in parallel
    start = time.time()
    makefile = write_makefile(plan, build, args, mutant_rows)
    subprocess.run(["make", "--no-print-directory", "-k", f"-j{args.jobs}", "-f", str(makefile),
                    "all"], cwd=ROOT)

    # Collect the results
    errors = list(plan["errors"])
    known = read_known(ROOT, errors)
    passed, known_failed, failures, surprises, test_cpu = 0, 0, [], [], {}
    for name, spec in plan["tests"].items():
        result = Path(spec["dir"]) / "result.json"
        verdict, reason = "FAIL", "build failed"
        if result.exists():
            verdict, reason, _, test_cpu[name] = json.loads(result.read_text())
        listed = known_reason(known, name)
        if verdict == "PASS":
            passed += 1
            if listed is not None:
                surprises.append(name)
        elif listed is not None:
            known_failed += 1
            print(f"KNOWN FAILURE {name}: {reason} (listed: {listed})")
        else:
            failures.append(f"{name}: {reason}")
    for name, reason in errors:
        failures.append(f"{name}: {reason}")
        print(f"FAIL {name}: {reason}")
    if not plan["tests"] and not errors:
        failures.append("no tests found under dv/unit/ or in dv/tests/tests.list")

    # Report
    for name in surprises:
        print(f"!!! UNEXPECTED PASS {name}: listed in {KNOWN_FAILURES}, "
              "remove it from the list and from the known issues")
    if failures:
        print("Failures:\n" + "".join(f"  {line}\n" for line in failures), end="")
    print_cpu(plan, test_cpu, build)
    summary = f"Known failures: {known_failed}\n{passed} passed, {len(failures)} failed\n"
    print(f"tests: finished in {time.time() - start:.0f} s\n{summary}", end="")
    (build / "test/summary.txt").write_text(summary)
    status = 1 if failures else 0

    # Mutant summary
    if args.mutants:
        outcomes, mutant_cpu = [], 0.0
        for row in mutant_rows:
            path = mutants.outcome_path(build, row["id"])
            outcome, cpu = json.loads(path.read_text()) if path.exists() else ("no outcome", 0.0)
            outcomes.append(outcome)
            mutant_cpu += cpu
        print(f"mutants: {mutant_cpu:.0f} s of CPU in all")
        record_cpu(build, "mutants", mutant_cpu)
        status |= mutants.summarize(mutant_rows, outcomes, mutant_problems, start)
    return status


def record_cpu(build, target, cpu):
    """Keep a target's CPU seconds in test/cpu.json for the CI summary."""
    path = build / "test/cpu.json"
    table = json.loads(path.read_text()) if path.exists() else {}
    table[target] = cpu
    path.write_text(json.dumps(table, indent=1))


def print_cpu(plan, test_cpu, build):
    """Print the CPU seconds of every build and of its tests."""
    total_build, total_test = 0.0, 0.0
    print("CPU seconds per build: compile, its tests, tests run")
    for name, spec in plan["builds"].items():
        try:
            compiled = json.loads((Path(spec["dir"]) / ".built").read_text())["cpu"]
        except (OSError, ValueError, KeyError):
            compiled = None
        runs = [cpu for test, cpu in test_cpu.items() if plan["tests"][test]["build"] == name]
        total_build += compiled or 0.0
        total_test += sum(runs)
        shown = "not built" if compiled is None else f"{compiled:.0f}"
        print(f"  {name:28} {shown:>9} {sum(runs):9.0f} {len(runs):5}")
    print(f"  {'all':28} {total_build:9.0f} {total_test:9.0f} {len(test_cpu):5}")
    record_cpu(build, "test", total_build + total_test)


def command_exec(args, plan):
    cpu_start = cpu_seconds()
    verdict, reason, seconds = run_test(plan, args.name, args.timeout)
    cpu = cpu_seconds() - cpu_start
    rundir = Path(plan["tests"][args.name]["dir"])
    listed = known_reason(read_known(plan["root"], []), args.name)
    if verdict == "PASS":
        print(f"PASS {args.name} ({seconds:.0f} s, {cpu:.0f} s of CPU)", flush=True)
    elif listed is not None:
        print(f"FAIL {args.name}: {reason} (known failure: {listed})", flush=True)
    else:
        print(f"FAIL {args.name}: {reason}, last lines of {rundir}/run.log:")
        print_tail(rundir / "run.log")
        sys.stdout.flush()
    (rundir / "result.json").write_text(json.dumps(["PASS" if verdict == "PASS" else "FAIL",
                                                    reason, seconds, cpu]))
    return 0


def main():
    parser = argparse.ArgumentParser(description="Build and run the unit and top-level tests")
    parser.add_argument("command", choices=["run", "compile", "exec"],
                        help="compile and exec are the steps of one build or test that run writes")
    parser.add_argument("name", nargs="?")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="CPU seconds per test")
    parser.add_argument("--only", help="comma-separated globs of test names, such as top/stock/*")
    parser.add_argument("--reuse", action="store_true",
                        help="run against the builds already compiled, and compile only those missing")
    parser.add_argument("--release", action="store_true",
                        help=f"run the tests of the builds in {RELEASE_BUILDS} instead of the CI set")
    parser.add_argument("--mutants", action="store_true",
                        help="also run the mutants of dv/mutants/ci_units, each after its test")
    parser.add_argument("--mutant-timeout", type=int, default=300)
    args = parser.parse_intermixed_args()
    if args.command == "run":
        return command_run(args)
    plan = json.loads((Path(args.build).resolve() / "test/plan.json").read_text())
    if args.command == "compile":
        return 0 if compile_build(plan, args.name) else 1
    return command_exec(args, plan)


if __name__ == "__main__":
    sys.exit(main())
