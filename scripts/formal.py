#!/usr/bin/env python3
# SymbiYosys proof runner

import argparse
import os
import resource
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PROOF_TIMEOUT = 1200


def sby_lines(sby_file, task, option):
    """Return the lines of one section of the task's preprocessed configuration."""
    result = subprocess.run(["sby", option, sby_file.name, task], cwd=sby_file.parent,
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def proof_kind(sby_file, task):
    """Describe the proof as unbounded or bounded from its mode, engine and depth."""
    section = ""
    options = {}
    engines = []
    for line in sby_lines(sby_file, task, "--dumpcfg"):
        text = line.strip()
        if text.startswith("[") and text.endswith("]"):
            section = text[1:-1]
        elif text and not text.startswith("#"):
            if section == "options":
                key, _, value = text.partition(" ")
                options[key] = value.strip()
            elif section == "engines":
                engines.append(text)
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "prove" and engines and engines[0].startswith("abc pdr"):
        return "unbounded, abc pdr"
    if mode == "prove" and engines and engines[0].startswith("smtbmc"):
        return f"unbounded, k-induction at depth {depth}"
    return f"unknown mode {mode!r}"


def run_proof(job, work, timeout):
    """Run one task and return its name, status, kind and wall time."""
    sby_file, task = job
    name = f"{sby_file.parent.name}_{task}"
    folder = work / name
    kind = proof_kind(sby_file, task)
    begin = time.monotonic()
    # Run each proof in its own process group, so a time-out also stops the solvers
    process = subprocess.Popen(["sby", "-f", "-d", str(folder), sby_file.name, task],
                               cwd=sby_file.parent, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=timeout)
        status = "ERROR"
        status_file = folder / "status"
        if status_file.exists():
            words = status_file.read_text().split()
            status = words[0] if words else "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        status = "TIMEOUT"
    took = time.monotonic() - begin
    (work / f"{name}.log").write_text(log)
    print(f"formal: {name:<28} {status:<8} {kind:<34} {took:6.1f} s", flush=True)
    return name, status, kind, took


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs in formal/")
    parser.add_argument("--build", default="build", help="build folder")
    parser.add_argument("--jobs", type=int, default=3, help="proofs run at once")
    parser.add_argument("--timeout", type=int, default=PROOF_TIMEOUT,
                        help="wall-clock limit per proof in seconds")
    parser.add_argument("--only", default="", help="comma-separated proof folder names")
    args = parser.parse_args()

    if shutil.which("sby") is None or shutil.which("yosys") is None:
        print("formal: sby or yosys is not on PATH")
        return 1

    # Collect the tasks of every proof
    wanted = [name for name in args.only.split(",") if name]
    jobs = []
    for sby_file in sorted((ROOT / "formal").glob("*/*.sby")):
        if wanted and sby_file.parent.name not in wanted:
            continue
        tasks = sby_lines(sby_file, "", "--dumptasks") or [""]
        jobs.extend((sby_file, task) for task in tasks)
    if not jobs:
        print("formal: no proofs found")
        return 1

    # Start the bounded proofs first, because they take longest
    jobs.sort(key=lambda job: not proof_kind(*job).startswith("bounded"))

    work = (ROOT / args.build / "formal").resolve()
    work.mkdir(parents=True, exist_ok=True)
    print(f"formal: {len(jobs)} proofs, {args.jobs} at a time, logs in {work}", flush=True)

    # Run them and count the failures, an undecided proof fails
    begin = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run_proof(job, work, args.timeout), jobs))
    took = time.monotonic() - begin
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    failed = [name for name, status, _, _ in results if status != "PASS"]
    print(f"formal: {len(results) - len(failed)} passed, {len(failed)} failed, "
          f"wall {took:.0f} s, CPU {usage.ru_utime + usage.ru_stime:.0f} s")
    for name in failed:
        print(f"formal: FAILED {name}, log in {work / name}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
