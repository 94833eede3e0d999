#!/usr/bin/env python3
# Mutant runner

import argparse
import json
import os
import re
import shutil
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT / "dv/mutants"))
import tests  # noqa: E402
from draw import read_table  # noqa: E402

MAX_WAIVED = 2


def shown(path):
    """Name a path relative to the repository where possible."""
    path = Path(path).resolve()
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def read_units(path):
    units = []
    for text in Path(path).read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if text:
            units.append(text)
    return units


def make_copy(work):
    """Copy rtl/ and point dv/ back at the repository, so file lists resolve to the copy."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "dv").symlink_to(ROOT / "dv")


def build_and_run(tree, build, test, timeout, cache):
    """Return (verdict, reason) for one test against one source tree."""
    plan = tests.make_plan(tree, build)
    plan["cache"] = str(cache)
    if test not in plan["tests"]:
        return "missing", f"no test named {test}"

    # Leave out the coverage counters, which judge no run and which make
    # coverage never reads from a mutant
    plan["builds"][plan["tests"][test]["build"]]["coverage"] = []
    if not tests.compile_build(plan, plan["tests"][test]["build"], quiet=True):
        return "build error", f"see {plan['builds'][plan['tests'][test]['build']]['dir']}/build.log"
    verdict, reason, _ = tests.run_test(plan, test, timeout)
    return verdict, reason


def run_row(row, build, timeout):
    """Apply one row to its own copy and judge the result."""
    work = build / "mutants" / row["id"]
    make_copy(work)
    source = work / row["file"]
    lines = source.read_text().splitlines(keepends=True) if source.exists() else []
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//", 1)[0].strip() != row["old"]:
        return "line gone", f"{row['file']}:{row['line']} no longer holds the old text"
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    source.write_text("".join(lines))
    verdict, reason = build_and_run(work, work / "build", row["test"], timeout, build / "ccache")
    first_error = ""
    for log in sorted((work / "build").rglob("run.log")):
        found = [line.strip() for line in log.read_text(errors="replace").splitlines()
                 if re.search(r"ERROR|%Error|%Fatal", line)]
        first_error = found[0] if found else ""

    # Keep logs, drop the model
    for path in sorted((work / "build").rglob("*"), reverse=True):
        if path.is_file() and path.suffix not in (".log", ".cmd"):
            path.unlink()
        elif path.is_dir() and not any(path.iterdir()):
            path.rmdir()
    if verdict == "FAIL":
        return "killed", f"{reason}, {first_error}" if first_error else reason
    if verdict == "PASS":
        return "survived", "the test passed"
    if verdict == "TIMEOUT":
        return "not killed", f"time-out: {reason}"
    return "not killed", f"{verdict}: {reason}"


def select_rows(table, units_file, ids=None):
    """Return (rows, units, problems) for the units in ci_units or the given ids, None on error."""
    units = read_units(units_file)
    wanted = set(filter(None, (ids or "").split(",")))
    if wanted:
        selector = lambda row: row["id"] in wanted  # noqa: E731
    elif not units:
        print(f"mutants: FAILED, no unit is listed in {shown(units_file)}")
        return None
    else:
        selector = lambda row: row["unit"] in units  # noqa: E731
    table = Path(table)
    if not table.exists():
        print(f"mutants: FAILED, {shown(table)} is missing")
        return None
    all_rows = read_table(table)
    rows = [row for row in all_rows if selector(row)]
    waived = [row for row in all_rows if row["status"].startswith("waived:")]
    missing = sorted(set(units) - {row["unit"] for row in all_rows})
    problems = [f"unit {unit} is listed in ci_units but has no rows" for unit in missing]
    problems += [f"no row {row_id} in {shown(table)}"
                 for row_id in sorted(wanted - {row["id"] for row in all_rows})]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows are waived, at most {MAX_WAIVED} may be")
    for row in waived:
        if len(row["status"]) <= len("waived:") + 1:
            problems.append(f"{row['id']} is waived without a reason")
    return rows, units, problems


def outcome_path(build, row_id):
    return Path(build).resolve() / "mutants" / f"{row_id}.json"


def run_one(row_id, build, timeout, baseline_result):
    """Run one row after its test has passed in the test run, and record the outcome."""
    rows = [row for row in read_table(ROOT / "dv/mutants/mutants.tsv") if row["id"] == row_id]
    path = outcome_path(build, row_id)
    path.unlink(missing_ok=True)
    if not rows:
        print(f"mutants: FAILED, no row {row_id}")
        return 1
    row = rows[0]
    verdict = json.loads(Path(baseline_result).read_text())[0] if Path(baseline_result).exists() \
        else "missing"
    cpu_start = tests.cpu_seconds()
    if verdict != "PASS":
        outcome = "no baseline"
        print(f"{row_id}: not run, test {row['test']} does not pass without a fault", flush=True)
    else:
        outcome = judge(row, Path(build).resolve(), timeout)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps([outcome, tests.cpu_seconds() - cpu_start]))
    return 0


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the listed units")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--units", default=str(ROOT / "dv/mutants/ci_units"))
    parser.add_argument("--ids", help="comma-separated row ids to run, whatever their unit")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=120)
    parser.add_argument("--row", help="run one row after the test run, whose result file follows")
    parser.add_argument("baseline", nargs="?", help="result file of the row's test, with --row")
    args = parser.parse_args()
    if args.row:
        return run_one(args.row, args.build, args.timeout, args.baseline)
    build = Path(args.build).resolve()
    start = time.time()

    # Pick the rows
    selected = select_rows(args.table, args.units, args.ids)
    if selected is None:
        return 1
    rows, units, problems = selected
    if not rows and not problems:
        return 0
    print(f"mutants: {len(rows)} rows of units {', '.join(units) or '-'}, {args.jobs} jobs, "
          f"a limit of {args.timeout} CPU s per run")

    # Check the baselines
    workers = max(1, args.jobs // 2)
    baseline = {}
    with ThreadPoolExecutor(workers) as pool:
        names = sorted({row["test"] for row in rows})
        for name, result in zip(names, pool.map(
                lambda name: build_and_run(ROOT, build / "mutants" / "baseline", name, args.timeout,
                                           build / "ccache"),
                names)):
            baseline[name] = result
            print(f"baseline {name}: {result[0]} {result[1]}".rstrip(), flush=True)
    for name, (verdict, reason) in baseline.items():
        if verdict != "PASS":
            problems.append(f"test {name} does not pass without a fault ({verdict} {reason})")
    rows = [row for row in rows if baseline[row["test"]][0] == "PASS"]

    # Run every mutant
    with ThreadPoolExecutor(workers) as pool:
        outcomes = list(pool.map(lambda row: judge(row, build, args.timeout), rows))
    return summarize(rows, outcomes, problems, start)


def judge(row, build, timeout):
    """Run one row, print its verdict and return its outcome."""
    outcome, reason = run_row(row, build, timeout)
    label = f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['class']}"
    if outcome == "killed":
        note = " (its waiver can go)" if row["status"] else ""
        print(f"{label}: killed by {row['test']}, {reason}{note}", flush=True)
    elif row["status"].startswith("waived:") and outcome != "line gone":
        outcome = "waived"
        print(f"{label}: survived, {row['status']}", flush=True)
    else:
        print(f"{label}: {outcome}, {row['test']}: {reason}", flush=True)
    return outcome


def summarize(rows, outcomes, problems, start):
    """Print the mutant summary and return the exit status."""
    counts = {"killed": 0, "survived": 0, "waived": 0, "not killed": 0, "line gone": 0}
    for row, outcome in zip(rows, outcomes):
        if outcome in counts:
            counts[outcome] += 1
        else:
            problems.append(f"{row['id']}: {outcome}")

    failing = counts["survived"] + counts["not killed"] + counts["line gone"]
    for problem in problems:
        print(f"mutants: FAILED, {problem}")
    print(f"mutants: {len(rows)} run in {time.time() - start:.0f} s, {counts['killed']} killed, "
          f"{counts['survived']} survived, {counts['waived']} waived, "
          f"{counts['not killed']} not killed by a build error or time-out, "
          f"{counts['line gone']} with the line gone")
    return 0 if failing == 0 and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
