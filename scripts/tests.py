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

TEST_TIMEOUT = 300
# A test's limit is in CPU seconds, so that a test that shares a small machine
# with other jobs is not stopped for waiting. A wall-clock limit of four times
# as much stops a test that waits without running.
WALL_LIMIT_FACTOR = 4
# Unit testbenches run for seconds, so they are compiled without optimization.
# The top-level builds are compiled at -O1, which takes about twice as long to
# build and runs the long top-level tests about five times faster.
VERILATOR_BUILD = [
    "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
    "-Werror-USERERROR", "-Werror-USERFATAL", "--x-initial", "unique", "-j", "2",
]
# The test procedures of tb_top run a few times per test and make its largest
# C++ file, so they are compiled without optimization, the design at -O1.
TOP_MAKEFILE = Path(__file__).resolve().parent / "tb_top_opt.mk"
# A unit testbench is compiled as one C++ file. At -O0 the two precompiled
# headers and the headers that every file reads cost more than the code.
UNIT_MAKEFLAGS = ["VM_PARALLEL_BUILDS=0"]
# A top-level build compiles each of these modules once, as a Verilator
# library that every instance links, when it has more than one instance,
# because Verilator writes the C++ of a module once per instance. The homes,
# host ports and address decoders make most of a build. Every instance of one
# has the same parameters, since its index is a port. Each module is named
# with its source and the parameter of tb_top that counts its instances.
LIBRARY_MODULES = {
    "lpc_home": ("rtl/home/lpc_home.sv", "NUM_MEDIA"),
    "lpc_host_port": ("rtl/host/lpc_host_port.sv", "NUM_HOSTS"),
    "lpc_addr_decode": ("rtl/host/lpc_addr_decode.sv", "NUM_HOSTS"),
}
TB_TOP_SOURCE = "dv/tb/tb_top.sv"
VERILATOR_LIBRARY = [
    "verilator", "--cc", "--assert", "-Wno-fatal", "-Werror-USERERROR",
    "-Werror-USERFATAL", "--x-initial", "unique", "-j", "2",
]
# A library of less C++ than this is compiled as one file, as a unit testbench
# is. A larger one is compiled file by file, because at -O1 one large file
# takes gcc longer than its parts.
LIBRARY_ONE_FILE_BYTES = 4_000_000
# The bound checkers and cover points, which the library takes from the
# testbench file list
CHECKER_DIRS = ("dv/checkers/", "dv/coverage/")
PARAMETER = re.compile(r"^\s*parameter\s+.*?\b([A-Z][A-Z0-9_]*)\s*=\s*(.+?),?\s*$")
# The library's wrapper frees its model in the final block, before the
# testbench's main writes the coverage counters that the model holds, so the
# model is left for the process exit to free
LIBRARY_FREE = "delete handlep__V;"
BIND = r"^[ \t]*bind\s+{}\s[^;]*;[ \t]*\n?"
# Verilator writes a C++ file for each small class of the testbench, and each
# of them loads the precompiled header of the whole model for a few hundred
# bytes of code, about a CPU second apiece. A build compiled file by file
# therefore compiles its files below this size as one file for the fast code
# and one for the slow code. The groups of files that Verilator writes for a
# library are small files that include large ones, and are left alone.
SMALL_FILE_BYTES = 64_000
CLASS_LIST = r"^VM_CLASSES_{} \+= \\\n((?:[ \t]+\S+ \\\n)*)"
VERILATOR_GROUP = re.compile(r"_vm_classes_")
# The test procedures of tb_top are compiled without optimization and without
# the precompiled header (scripts/tb_top_opt.mk), so each of their files reads
# every header of the model, about 3.5 CPU s. They are joined into files of up
# to this size, whose names keep the pattern that the makefile selects.
PROCEDURE_FILE = re.compile(r"_tb_top__[0-9]+$")
PROCEDURE_GROUP_BYTES = 4_000_000
# Every test build counts lines, branches and cover points, so make coverage
# reads the test runs and needs no build of its own
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "dv/coverage/scope.vlt"]
COVERAGE_FILE = "coverage.dat"
# Builds whose tests run before a release with make test-release, not in CI
RELEASE_BUILDS = "dv/tests/release_builds"
SIM_ARGS = ["+verilator+rand+reset+2"]
# The C register header is checked against the register map that the
# configuration testbench reads over APB, once for every build of it
HEADER_UNIT = "config"
HEADER_TEST = "lpc_regs_h"
HEADER_CHECK = Path(__file__).resolve().parent / "regs_header.py"
PASS_LINE = re.compile(r"^\s*(\S+\s+)?TEST PASSED\s*$")
FAIL_LINE = re.compile(r"TEST FAILED|^%(Error|Fatal)")
SEED_LINE = re.compile(r"^[1-9][0-9]*$")
CONFIG_ARG = re.compile(r"^(-G[A-Za-z_][A-Za-z0-9_]*=\S+|\+define\+\S+|-D\S+)$")


def read_lines(path):
    """Return (line number, words) for each line that is not blank or a comment."""
    rows = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if text:
            rows.append((number, shlex.split(text)))
    return rows


def read_configs(path, errors, owner):
    """Parse a configs file into {name: [args]}, absent means one default build."""
    if not path.exists():
        return {"default": []}
    configs = {}
    for number, words in read_lines(path):
        name, args = words[0], words[1:]
        bad = [arg for arg in args if not CONFIG_ARG.match(arg)]
        if bad or name in configs or "/" in name:
            errors.append((f"{owner}/{name}", f"{path}:{number}: bad config line"))
            continue
        configs[name] = args
    if not configs:
        errors.append((owner, f"{path}: no config lines"))
    return configs


def make_plan(root, build):
    """Collect every build and test from dv/unit/*/ and dv/tests/tests.list."""
    root = Path(root)
    build = Path(build).resolve()
    builds, tests, errors = {}, {}, []

    # Unit testbenches
    for unit_dir in sorted((root / "dv/unit").glob("*/")):
        unit = unit_dir.name
        file_list = unit_dir / "tb.f"
        if not file_list.exists():
            errors.append((f"unit/{unit}", f"{file_list.relative_to(root)} missing"))
            continue
        for config, args in read_configs(unit_dir / "configs", errors, f"unit/{unit}").items():
            name = f"unit/{unit}/{config}"
            builds[name] = {
                "dir": str(build / name),
                "exe": f"Vtb_{unit}",
                "opt": "-O0",
                "make": UNIT_MAKEFLAGS,
                "args": ["-f", f"dv/unit/{unit}/tb.f", "--top-module", f"tb_{unit}"] + args,
                "coverage": COVERAGE_ARGS,
                "release": False,
            }
            tests[name] = {
                "build": name,
                "dir": str(build / name / "run"),
                "args": ["+verilator+seed+1"] + SIM_ARGS,
            }
            if unit == HEADER_UNIT:
                tests[f"{name}/{HEADER_TEST}"] = {
                    "build": name,
                    "dir": str(build / name / HEADER_TEST),
                    "wrapper": [sys.executable, str(HEADER_CHECK), "--root", str(root.resolve())],
                    "args": ["+verilator+seed+1"] + SIM_ARGS,
                }

    # Top-level tests
    test_list = root / "dv/tests/tests.list"
    if test_list.exists():
        configs = read_configs(root / "dv/tests/configs", errors, "top")
        release = read_release(root, configs, errors)
        headers = {module: read_header(root, source, module, errors)
                   for module, (source, _) in LIBRARY_MODULES.items()}
        defaults = read_header(root, TB_TOP_SOURCE, "tb_top", errors)
        for config, args in configs.items():
            builds[f"top/{config}"] = {
                "dir": str(build / "top" / config),
                "exe": "Vtb_top",
                "opt": "-O1",
                "make": ["-f", str(TOP_MAKEFILE)],
                "args": ["-f", "rtl/lpc.f", "-f", "dv/tb/tb.f", "--top-module", "tb_top"] + args,
                "coverage": COVERAGE_ARGS,
                "release": config in release,
                "libraries": libraries(headers, defaults, args),
            }
        if not (root / "dv/tb/tb.f").exists():
            errors.append(("top", "dv/tb/tb.f missing"))
        for number, words in read_lines(test_list):
            where = f"dv/tests/tests.list:{number}"
            if len(words) < 3:
                errors.append((f"top/{where}", "line needs TEST CONFIG SEED"))
                continue
            test, config, seed, plusargs = words[0], words[1], words[2], words[3:]
            name = f"top/{config}/{test}/{seed}"
            if config not in configs:
                errors.append((name, f"{where}: config {config} is not in dv/tests/configs"))
            elif not SEED_LINE.match(seed):
                # Seed 0 would make Verilator pick a seed of its own
                errors.append((name, f"{where}: seed must be a positive integer"))
            elif name in tests:
                errors.append((name, f"{where}: repeats an earlier line"))
            else:
                tests[name] = {
                    "build": f"top/{config}",
                    "dir": str(build / "top" / config / "run" / test / seed),
                    "args": [f"+TEST={test}", f"+SEED={seed}", f"+verilator+seed+{seed}"]
                    + SIM_ARGS + plusargs,
                }
    return {"root": str(root.resolve()), "cache": str(build / "ccache"), "builds": builds,
            "tests": tests, "errors": errors}


def read_header(root, source, module, errors):
    """Return the header of a module up to the end of its port list, and its parameters."""
    path = Path(root) / source
    lines = path.read_text().splitlines() if path.exists() else []
    start = next((index for index, text in enumerate(lines)
                  if text.startswith(f"module {module}")), None)
    end = next((index for index, text in enumerate(lines) if text == ");"), None)
    if start is None or end is None or end < start:
        errors.append(("top", f"{source}: cannot find the header of {module}"))
        return None
    parameters = {}
    for text in lines[start:end]:
        match = PARAMETER.match(text)
        if match:
            parameters[match.group(1)] = match.group(2)
    return {"module": module, "source": source, "header": "\n".join(lines[start:end + 1]),
            "parameters": parameters}


def libraries(headers, defaults, args):
    """Return the libraries of a top-level build, one per module with several instances."""
    overrides, defines = {}, []
    for arg in args:
        if arg.startswith("-G"):
            name, value = arg[2:].split("=", 1)
            overrides[name] = value
        else:
            defines.append(arg)
    chosen = []
    for module, (_, count) in LIBRARY_MODULES.items():
        header = headers[module]
        if header is None or defaults is None:
            continue
        instances = overrides.get(count, defaults["parameters"].get(count, "1"))
        if instances.strip() == "1":
            continue
        values = {name: overrides.get(name, value) for name, value in header["parameters"].items()}
        chosen.append(dict(header, values=values, defines=defines))
    return chosen


def read_release(root, configs, errors):
    """Return the build names listed in dv/tests/release_builds."""
    path = Path(root) / RELEASE_BUILDS
    if not path.exists():
        return set()
    names = set()
    for number, words in read_lines(path):
        if len(words) != 1 or words[0] not in configs:
            errors.append((f"top/{words[0]}", f"{RELEASE_BUILDS}:{number}: not a build of "
                           "dv/tests/configs"))
            continue
        names.add(words[0])
    return names


def cpu_seconds():
    """User and system time of the finished child processes."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def compile_build(plan, name, quiet=False):
    """Verilate and compile one build, return True on success."""
    spec = plan["builds"][name]
    out = Path(spec["dir"])
    out.mkdir(parents=True, exist_ok=True)
    stamp = out / ".built"
    stamp.unlink(missing_ok=True)
    args = spec["args"]
    cache = []
    environment = dict(os.environ)

    # Reuse compiled objects across builds and mutants when ccache is there
    if shutil.which("ccache"):
        cache = ["OBJCACHE=ccache"]
        environment.setdefault("CCACHE_DIR", plan["cache"])
    if not quiet:
        print(f"build {name}", flush=True)
    start = time.time()
    cpu_start = cpu_seconds()

    # Compile the libraries first, then the rest of the build around them.
    # The model is linked again every time, because its makefile does not
    # depend on the libraries.
    status = 0
    if spec.get("libraries"):
        args, status = build_libraries(plan, spec, out, cache, environment)
        (out / spec["exe"]).unlink(missing_ok=True)

    # Verilate, then compile with the small files joined
    command = VERILATOR_BUILD + ["--Mdir", str(out), "-o", spec["exe"]] + spec.get(
        "coverage", []) + args
    make = ["make", "-C", str(out), "-f", f"{spec['exe']}.mk", "-j", "2",
            f"OPT_FAST={spec['opt']}"] + spec.get("make", []) + cache
    (out / "build.cmd").write_text(shlex.join(command) + "\n")
    if status == 0:
        with open(out / "build.log", "a" if spec.get("libraries") else "w") as log:
            status = subprocess.run(command, cwd=plan["root"], stdout=log,
                                    stderr=subprocess.STDOUT, env=environment).returncode
            if status == 0:
                if "VM_PARALLEL_BUILDS=0" not in make:
                    make += join_small_files(out, spec["exe"])
                with open(out / "build.cmd", "a") as record:
                    record.write(shlex.join(make) + "\n")
                log.flush()
                status = subprocess.run(make, cwd=plan["root"], stdout=log,
                                        stderr=subprocess.STDOUT, env=environment).returncode
    if status != 0 or not (out / spec["exe"]).exists():
        if not quiet:
            print(f"BUILD FAILED {name} (exit {status}), last lines of {out}/build.log:")
            print_tail(out / "build.log")
        return False
    cpu = cpu_seconds() - cpu_start
    stamp.write_text(json.dumps({"seconds": time.time() - start, "cpu": cpu}))
    if not quiet:
        print(f"built {name} in {time.time() - start:.0f} s, {cpu:.0f} s of CPU", flush=True)
    return True


def join_small_files(out, prefix):
    """Join the small C++ files of a build, and its test procedures into a few files.

    Return the make arguments that list the joined files in place of their parts."""
    path = out / f"{prefix}_classes.mk"
    classes = path.read_text() if path.exists() else ""
    arguments = []
    for kind, suffix in (("FAST", ""), ("SLOW", "__Slow")):
        match = re.search(CLASS_LIST.format(kind), classes, re.M)
        names = match.group(1).replace("\\", " ").split() if match else []
        sizes = {name: (out / f"{name}.cpp").stat().st_size for name in names}

        # Collect the small files, and the procedures in files of a bounded size
        groups = [(f"{prefix}__joined{suffix}", [
            name for name in names if sizes[name] < SMALL_FILE_BYTES
            and not PROCEDURE_FILE.search(name) and not VERILATOR_GROUP.search(name)])]
        procedures = []
        for name in names:
            if not PROCEDURE_FILE.search(name):
                continue
            if not procedures or sum(sizes[part] for part in procedures[-1]) + sizes[name] > \
                    PROCEDURE_GROUP_BYTES:
                procedures.append([])
            procedures[-1].append(name)
        groups += [(f"{prefix}_tb_top__joined{index}", parts)
                   for index, parts in enumerate(procedures)]

        # Write each group of two or more files as one file
        joined = {}
        for group, parts in groups:
            if len(parts) < 2:
                continue
            text = "".join(f'#include "{name}.cpp"\n' for name in parts)
            path = out / f"{group}.cpp"
            if not path.exists() or path.read_text() != text:
                path.write_text(text)
            joined.update({name: group for name in parts})
        if joined:
            kept = [name for name in names if name not in joined]
            kept += sorted(set(joined.values()), key=list(joined.values()).index)
            arguments.append(f"VM_CLASSES_{kind}={' '.join(kept)}")
    return arguments


def build_libraries(plan, spec, out, cache, environment):
    """Compile the libraries of a build and return the build's arguments that link them."""
    root = Path(plan["root"])
    work = out / "libraries"
    work.mkdir(parents=True, exist_ok=True)
    (out / "build.log").write_text("")
    checkers = [text.strip() for text in (root / "dv/tb/tb.f").read_text().splitlines()
                if text.strip().startswith(CHECKER_DIRS + ("+incdir+",))]
    (work / "library.f").write_text("\n".join(["-f rtl/lpc.f"] + checkers) + "\n")
    stand_ins, linked = {}, []
    for library in spec["libraries"]:
        module, values = library["module"], library["values"]
        name = f"{module}_library"
        folder = work / module

        # Compile the library with every checker and cover point bound into it
        command = VERILATOR_LIBRARY + ["--lib-create", name, "--top-module", module, "--Mdir",
                                       str(folder)] + spec.get("coverage", []) + [
            "-f", str(work / "library.f")] + [
            f"-G{parameter}={value}" for parameter, value in values.items()
        ] + library["defines"]
        with open(out / "build.log", "a") as log:
            status = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                    env=environment).returncode
            if status != 0:
                return spec["args"], status
            make = ["make", "-C", str(folder), "-f", f"V{module}.mk", "-j", "2",
                    f"OPT_FAST={spec['opt']}"] + cache
            joined = ("__ALL.cpp", "__joined.cpp", "__joined__Slow.cpp")
            size = sum(path.stat().st_size for path in folder.glob("*.cpp")
                       if not path.name.endswith(joined))
            if size < LIBRARY_ONE_FILE_BYTES:
                make.append("VM_PARALLEL_BUILDS=0")
            else:
                make += join_small_files(folder, f"V{module}")
            (work / f"{module}.cmd").write_text(shlex.join(command) + "\n" +
                                                shlex.join(make) + "\n")
            wrapper = folder / f"{name}.cpp"
            text = wrapper.read_text() if wrapper.exists() else ""
            if text.count(LIBRARY_FREE) != 1:
                log.write(f"{wrapper} does not free its model once with {LIBRARY_FREE}\n")
                return spec["args"], 1
            if f"// {LIBRARY_FREE}" not in text:
                wrapper.write_text(text.replace(LIBRARY_FREE, f"// {LIBRARY_FREE}"))
            log.flush()
            status = subprocess.run(make, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                    env=environment).returncode
        archive = folder / f"lib{name}.a"
        if status != 0 or not archive.exists():
            return spec["args"], status or 1
        linked += [str(folder / f"{name}.sv"), str(archive.resolve())]

        # Stand in for the module with its own header, and refuse other parameters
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

    # Point the file lists at the stand-ins and leave out the binds into the
    # library modules, which the libraries hold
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
            with open(out / "build.log", "a") as log:
                log.write(f"{file_list} does not list each of {', '.join(stand_ins)} once\n")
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
    if status == -signal.SIGXCPU:
        return "TIMEOUT", f"CPU limit of {timeout} s", seconds
    lines = (rundir / "run.log").read_text(errors="replace").splitlines()
    passed = any(PASS_LINE.match(line) for line in lines)
    failed = [line for line in lines if FAIL_LINE.search(line)]
    if status != 0:
        return "FAIL", f"exit status {status}", seconds
    if failed:
        return "FAIL", f"log reports failure: {failed[0].strip()}", seconds
    if not passed:
        return "FAIL", "no TEST PASSED line", seconds
    return "PASS", "", seconds


def print_tail(path, count=15):
    try:
        lines = Path(path).read_text(errors="replace").splitlines()
    except OSError:
        return
    for line in lines[-count:]:
        print(f"    {line}")


def read_known(root, errors):
    """Return {pattern: reason} from dv/tests/known_failures.list."""
    path = Path(root) / "dv/tests/known_failures.list"
    known = {}
    if not path.exists():
        return known
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            errors.append(("known_failures", f"{path.name}:{number}: entry has no reason"))
            continue
        known[words[0]] = words[1]
    return known


def known_reason(known, name):
    """Match a full test name, a glob over it, or a bare top-level test name."""
    parts = name.split("/")
    for pattern, reason in known.items():
        if fnmatch.fnmatchcase(name, pattern):
            return reason
        if "/" not in pattern and parts[0] == "top" and len(parts) == 4 and parts[2] == pattern:
            return reason
    return None


def load_mutants():
    """Import the mutant runner, which lives beside the mutant table."""
    sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv/mutants"))
    import run as mutants  # noqa: E402
    return mutants


def write_makefile(plan, build, timeout, mutant_rows=(), mutant_timeout=0, reuse=False):
    """Write the make rules that build and run everything in parallel."""
    script = Path(__file__).resolve()
    lines = [".PHONY: all FORCE", "FORCE:"]
    results = []
    for name, spec in plan["builds"].items():
        lines += [f"{spec['dir']}/.built:{'' if reuse else ' FORCE'}",
                  f"\t@python3 {script} compile --build {build} {name}"]

    # Start the top-level builds first, they take longest
    for name, spec in sorted(plan["tests"].items(), key=lambda item: not item[0].startswith("top/")):
        result = f"{spec['dir']}/result.json"
        results.append(result)
        stamp = f"{plan['builds'][spec['build']]['dir']}/.built"
        lines += [f"{result}: {stamp}",
                  f"\t@python3 {script} exec --build {build} --timeout {timeout} {name}"]

    # Each mutant runs once its test has passed, in the same job pool
    runner = script.parent.parent / "dv/mutants/run.py"
    for row in mutant_rows:
        outcome = load_mutants().outcome_path(build, row["id"])
        baseline = f"{plan['tests'][row['test']]['dir']}/result.json"
        results.append(str(outcome))
        lines += [f"{outcome}: {baseline}",
                  f"\t@python3 {runner} --build {build} --timeout {mutant_timeout} "
                  f"--row {row['id']} {baseline}"]
    lines.insert(0, "all: " + " ".join(results))
    path = Path(build) / "test/plan.mk"
    path.write_text("\n".join(lines) + "\n")
    return path


def command_run(args):
    root = Path(args.root).resolve()
    build = Path(args.build).resolve()
    (build / "test").mkdir(parents=True, exist_ok=True)
    plan = make_plan(root, build)

    # Keep the tests named by --only, or else those of the CI or the release
    # builds, and the builds they need
    if args.only:
        patterns = args.only.split(",")
        plan["tests"] = {name: spec for name, spec in plan["tests"].items()
                         if any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns)}
        plan["errors"] = [error for error in plan["errors"]
                          if any(fnmatch.fnmatchcase(error[0], pattern) for pattern in patterns)]
    else:
        plan["tests"] = {name: spec for name, spec in plan["tests"].items()
                         if plan["builds"][spec["build"]]["release"] == args.release}
    needed = {spec["build"] for spec in plan["tests"].values()}
    plan["builds"] = {name: spec for name, spec in plan["builds"].items() if name in needed}
    (build / "test/plan.json").write_text(json.dumps(plan, indent=1))
    (build / "test/cpu.json").unlink(missing_ok=True)
    for spec in plan["tests"].values():
        Path(spec["dir"], "result.json").unlink(missing_ok=True)
    chosen = "named" if args.only else "release" if args.release else "CI"
    print(f"tests: {len(plan['builds'])} builds, {len(plan['tests'])} {chosen} tests, "
          f"{args.jobs} jobs, a limit of {args.timeout} CPU s per test", flush=True)

    # Pick the mutants whose tests are in the plan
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
    makefile = write_makefile(plan, build, args.timeout, mutant_rows, args.mutant_timeout,
                              args.reuse)
    subprocess.run(["make", "--no-print-directory", "-k", f"-j{args.jobs}", "-f", str(makefile),
                    "all"], cwd=root)

    # Collect results
    errors = list(plan["errors"])
    known = read_known(root, errors)
    passed, failed, known_failed, surprises, failures = 0, 0, 0, [], []
    test_cpu = {}
    for name, spec in plan["tests"].items():
        result = Path(spec["dir"]) / "result.json"
        if result.exists():
            verdict, reason, _, cpu = json.loads(result.read_text())
            test_cpu[name] = cpu
        else:
            verdict, reason = "FAIL", "build failed"
        reason_known = known_reason(known, name)
        if verdict == "PASS":
            passed += 1
            if reason_known is not None:
                surprises.append(name)
        elif reason_known is not None:
            known_failed += 1
            print(f"KNOWN FAILURE {name}: {reason} (listed: {reason_known})")
        else:
            failed += 1
            failures.append(f"{name}: {reason}")
    for name, reason in errors:
        failed += 1
        failures.append(f"{name}: {reason}")
        print(f"FAIL {name}: {reason}")
    if not plan["tests"] and not errors:
        failed += 1
        failures.append("no tests found under dv/unit/ or in dv/tests/tests.list")

    # Report
    for name in surprises:
        print(f"!!! UNEXPECTED PASS {name}: listed in dv/tests/known_failures.list, "
              "remove it from the list and from the known issues")
    if failures:
        print("Failures:")
        for line in failures:
            print(f"  {line}")
    summary = f"{passed} passed, {failed} failed"
    print_cpu(plan, test_cpu, build)
    print(f"tests: finished in {time.time() - start:.0f} s")
    print(f"Known failures: {known_failed}")
    print(summary)
    (build / "test/summary.txt").write_text(f"Known failures: {known_failed}\n{summary}\n")
    status = 0 if failed == 0 else 1

    # Mutant summary
    if args.mutants:
        mutants = load_mutants()
        outcomes, mutant_cpu = [], 0.0
        for row in mutant_rows:
            path = mutants.outcome_path(build, row["id"])
            outcome, cpu = json.loads(path.read_text()) if path.exists() else ("no outcome", 0.0)
            outcomes.append(outcome)
            mutant_cpu += cpu
        print(f"mutants: {mutant_cpu:.0f} s of CPU in all")
        record_cpu(build, "mutants", mutant_cpu)
        if mutants.summarize(mutant_rows, outcomes, mutant_problems, start) != 0:
            status = 1
    return status


def record_cpu(build, target, cpu):
    """Keep a target's CPU seconds in test/cpu.json for the CI summary."""
    path = Path(build) / "test/cpu.json"
    table = json.loads(path.read_text()) if path.exists() else {}
    table[target] = cpu
    path.write_text(json.dumps(table, indent=1))


def print_cpu(plan, test_cpu, build):
    """Print the CPU seconds of every build and of its tests."""
    total_build, total_test = 0.0, 0.0
    print("CPU seconds per build: compile, its tests, tests run")
    for name, spec in plan["builds"].items():
        stamp = Path(spec["dir"]) / ".built"
        try:
            compiled = json.loads(stamp.read_text())["cpu"]
        except (OSError, ValueError, KeyError):
            compiled = None
        runs = [cpu for test, cpu in test_cpu.items() if plan["tests"][test]["build"] == name]
        total_build += compiled or 0.0
        total_test += sum(runs)
        shown = "not built" if compiled is None else f"{compiled:.0f}"
        print(f"  {name:28} {shown:>9} {sum(runs):9.0f} {len(runs):5}")
    print(f"  {'all':28} {total_build:9.0f} {total_test:9.0f} {len(test_cpu):5}")
    record_cpu(build, "test", total_build + total_test)


def load_plan(build):
    return json.loads((Path(build).resolve() / "test/plan.json").read_text())


def command_compile(args):
    return 0 if compile_build(load_plan(args.build), args.name) else 1


def command_exec(args):
    plan = load_plan(args.build)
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
    common = argparse.ArgumentParser(add_help=False)
    common.add_argument("--build", default="build")
    parser = argparse.ArgumentParser(description="Build and run the unit and top-level tests")
    sub = parser.add_subparsers(dest="command", required=True)
    run = sub.add_parser("run", parents=[common])
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run.add_argument("--root", default=str(Path(__file__).resolve().parent.parent),
                     help="source tree holding rtl/ and dv/")
    run.add_argument("--timeout", type=int, default=TEST_TIMEOUT)
    run.add_argument("--only", help="comma-separated globs of test names, such as top/stock/*")
    run.add_argument("--reuse", action="store_true",
                     help="run against the builds already compiled, and compile only those missing")
    run.add_argument("--release", action="store_true",
                     help=f"run the tests of the builds in {RELEASE_BUILDS} instead of the CI set")
    run.add_argument("--mutants", action="store_true",
                     help="also run the mutants of dv/mutants/ci_units, each after its test")
    run.add_argument("--mutant-timeout", type=int, default=120)
    sub.add_parser("compile", parents=[common]).add_argument("name")
    execute = sub.add_parser("exec", parents=[common])
    execute.add_argument("--timeout", type=int, default=TEST_TIMEOUT)
    execute.add_argument("name")
    args = parser.parse_args()
    return {"run": command_run, "compile": command_compile, "exec": command_exec}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
