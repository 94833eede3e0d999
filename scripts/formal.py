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


def sby_lines(sby_file, task, option):
    return subprocess.run(["sby", option, sby_file.name, task], cwd=sby_file.parent,
                          capture_output=True, text=True, check=True).stdout.splitlines()


def proof_kind(sby_file, task):
    """Describe a task as bounded or unbounded from its mode, engine and depth."""
    section, options, engines = "", {}, []
    for text in map(str.strip, sby_lines(sby_file, task, "--dumpcfg")):
        if text.startswith("[") and text.endswith("]"):
            section = text[1:-1]
        elif text and not text.startswith("#") and section == "options":
            key, _, value = text.partition(" ")
            options[key] = value.strip()
        elif text and not text.startswith("#") and section == "engines":
            engines.append(text)
    mode, depth = options.get("mode", ""), options.get("depth", "20")
    engine = engines[0] if engines else ""
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "prove" and engine.startswith("abc pdr"):
        return "unbounded, abc pdr"
    if mode == "prove" and engine.startswith("abc scorr;") and \
            engine.split(";")[-1].split() == ["pdr"]:
        return "unbounded, abc scorr and pdr"
    if mode == "prove" and engine.startswith("smtbmc"):
        return f"unbounded, k-induction at depth {depth}"
    return f"unknown mode {mode!r}"


def run_proof(job, work, timeout):
    """Run one task in its own process group, return its name and status."""
    sby_file, task, kind = job
    name = f"{sby_file.parent.name}_{task}"
    begin = time.monotonic()
    process = subprocess.Popen(["sby", "-f", "-d", str(work / name), sby_file.name, task],
                               cwd=sby_file.parent, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=timeout)
        words = (work / name / "status").read_text().split() if (work / name / "status").exists() \
            else []
        status = words[0] if words else "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        status = "TIMEOUT"
    (work / f"{name}.log").write_text(log)
    print(f"formal: {name:<28} {status:<8} {kind:<34} {time.monotonic() - begin:6.1f} s",
          flush=True)
    return name, status


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs in formal/")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per proof")
    parser.add_argument("--only", default="", help="comma-separated proof folder names")
    args = parser.parse_args()
    if shutil.which("sby") is None or shutil.which("yosys") is None:
        print("formal: sby or yosys is not on PATH")
        return 1

    # Collect the tasks of every proof, the bounded ones first because they take longest
    wanted = set(filter(None, args.only.split(",")))
    jobs = []
    for sby_file in sorted((ROOT / "formal").glob("*/*.sby")):
        if not wanted or sby_file.parent.name in wanted:
            for task in sby_lines(sby_file, "", "--dumptasks") or [""]:
                jobs.append((sby_file, task, proof_kind(sby_file, task)))
    if not jobs:
        print("formal: no proofs found")
        return 1
    jobs.sort(key=lambda job: not job[2].startswith("bounded"))
    work = (ROOT / args.build / "formal").resolve()
    work.mkdir(parents=True, exist_ok=True)
    print(f"formal: {len(jobs)} proofs, {args.jobs} at a time, logs in {work}", flush=True)

    # Run the proofs
    begin = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run_proof(job, work, args.timeout), jobs))
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    failed = [name for name, status in results if status != "PASS"]
    print(f"formal: {len(results) - len(failed)} passed, {len(failed)} failed, "
          f"wall {time.monotonic() - begin:.0f} s, CPU {usage.ru_utime + usage.ru_stime:.0f} s")
    for name in failed:
        print(f"formal: FAILED {name}, log in {work / name}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
