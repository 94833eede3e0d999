#!/usr/bin/env python3
# Line and branch coverage of rtl/ from the CI test runs

import argparse
import fnmatch
import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import tests  # noqa: E402

GOAL = 90.0
EXCLUSIONS = ROOT / "dv/coverage/exclusions.list"
COVER_POINTS = ROOT / "scripts/cover_points.py"
RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")
EXCLUSION = re.compile(r"^(rtl/\S+\.sv)\s+(\d+)(?:-(\d+))?\s+(line|branch|both)\s+(\S.*)$")


def read_points(path):
    """Yield (keys, count) for every point of a Verilator coverage data file."""
    for text in Path(path).read_text(errors="replace").splitlines():
        if text.startswith("#") or not text.strip():
            continue
        match = RECORD.match(text)
        if not match:
            raise ValueError(f"{path}: cannot read the line {text[:80]!r}")
        fields = match.group(1).split("\x01")[1:]
        keys = dict(field.split("\x02", 1) for field in fields)
        yield keys, int(match.group(2))


def source(name):
    """Name a covered file relative to the repository, or None outside rtl/."""
    path = Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return None
    text = path.as_posix()
    return text if text.startswith("rtl/") else None


def read_info(path):
    """Return {(file, line): count} from the DA records of an lcov info file."""
    lines, current = {}, None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            current = source(text[3:])
        elif text.startswith("DA:") and current:
            number, count = text[3:].split(",")[:2]
            key = (current, int(number))
            lines[key] = max(lines.get(key, 0), int(count))
    return lines


def read_exclusions(path, problems):
    """Return [(file, first, last, kind, reason, line of the list)]."""
    rows = []
    if not path.exists():
        problems.append(f"{path.relative_to(ROOT)} is missing")
        return rows
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION.match(text)
        if not match:
            problems.append(f"{path.name}:{number}: cannot read \"{text}\"")
            continue
        name, first, last, kind, reason = match.groups()
        if not (ROOT / name).exists():
            problems.append(f"{path.name}:{number}: {name} does not exist")
            continue
        rows.append((name, int(first), int(last or first), kind, reason, number))
    return rows


def excluded(rows, kind, name, line):
    for row in rows:
        if row[0] == name and row[1] <= line <= row[2] and row[3] in (kind, "both"):
            return row
    return None


def ranges(numbers):
    """Write sorted line numbers as ranges, 12-15,20."""
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}-{b}" if a != b else f"{a}" for a, b in spans)


def collect(build, only, problems):
    """Return the coverage files of every CI test, checking that each test left one."""
    plan = tests.make_plan(ROOT, build)
    chosen = {name: spec for name, spec in plan["tests"].items()
              if not plan["builds"][spec["build"]]["release"]}
    if only:
        patterns = only.split(",")
        chosen = {name: spec for name, spec in chosen.items()
                  if any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns)}
        print(f"coverage: only the tests named by --only, so the figures are not those of CI")
    known = tests.read_known(ROOT, [])
    files, missing_known = [], []
    for name, spec in sorted(chosen.items()):
        rundir = Path(spec["dir"])
        data = rundir / tests.COVERAGE_FILE
        if data.exists():
            files.append(data)
        elif tests.known_reason(known, name) is not None:
            missing_known.append(name)
        elif not (rundir / "result.json").exists():
            problems.append(f"{name} has not run, run make test first")
        else:
            problems.append(f"{name} left no {tests.COVERAGE_FILE}")
    builds = sorted({spec["build"] for spec in chosen.values()})
    print(f"coverage: {len(files)} coverage files from {len(chosen)} CI tests of "
          f"{len(builds)} builds")
    for name in missing_known:
        print(f"coverage: {name} is a known failure and left no coverage file")
    return files


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage of the CI tests and check it")
    parser.add_argument("--build", default="build")
    parser.add_argument("--areas", type=int, default=15, help="uncovered areas to list")
    parser.add_argument("--only", help="comma-separated globs of test names, for a partial report")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    problems = []

    # Merge the coverage files of every CI test
    files = collect(build, args.only, problems)
    if not files:
        print("coverage: FAILED, no coverage file found")
        return 1
    merged = out / "merged.dat"
    infos = {kind: out / f"{kind}.info" for kind in ("line", "branch")}
    for path in [merged] + list(infos.values()):
        path.unlink(missing_ok=True)
    listing = out / "files.txt"
    listing.write_text("".join(f"{path}\n" for path in files))
    commands = [["verilator_coverage", "--write", str(merged)] + [str(f) for f in files]]
    for kind, info in infos.items():
        commands.append(["verilator_coverage", "--filter-type", kind, "--write-info", str(info),
                         str(merged)])
    for command in commands:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or result.stderr.strip():
            print(f"coverage: FAILED, {command[0]} {command[1]} {command[2]} exited "
                  f"{result.returncode}:\n{result.stderr}")
            return 1
    print(f"coverage: merged into {merged}")

    # A statement inside an if or case arm is counted by its branch point
    # alone, so the lines are those of the line and the branch points together
    lines = read_info(infos["line"])
    for key, count in read_info(infos["branch"]).items():
        lines[key] = max(lines.get(key, 0), count)
    branches = {}
    for keys, count in read_points(merged):
        name = source(keys.get("f", ""))
        if name and keys.get("t") == "branch":
            key = (name, int(keys.get("l", 0)), keys.get("n", ""), keys.get("o", ""))
            branches[key] = branches.get(key, 0) + count
    if not lines or not branches:
        print(f"coverage: FAILED, the data holds {len(lines)} lines and {len(branches)} "
              "branches of rtl/")
        return 1

    # Take out the listed exclusions
    exclusions = read_exclusions(EXCLUSIONS, problems)
    used = set()
    kept_lines, kept_branches = {}, {}
    for key, count in lines.items():
        row = excluded(exclusions, "line", *key)
        if row:
            used.add(row[5])
        else:
            kept_lines[key] = count
    for key, count in branches.items():
        row = excluded(exclusions, "branch", key[0], key[1])
        if row:
            used.add(row[5])
        else:
            kept_branches[key] = count
    for row in exclusions:
        if row[5] not in used:
            problems.append(f"{EXCLUSIONS.name}:{row[5]}: {row[0]} {row[1]}-{row[2]} matches "
                            f"no {row[3]} point")

    # Per-file figures
    table = {}
    for (name, _), count in kept_lines.items():
        entry = table.setdefault(name, [0, 0, 0, 0, set()])
        entry[0] += 1
        entry[1] += count > 0
    for (name, line, _, _), count in kept_branches.items():
        entry = table.setdefault(name, [0, 0, 0, 0, set()])
        entry[2] += 1
        entry[3] += count > 0
    for (name, line), count in kept_lines.items():
        if count == 0:
            table[name][4].add(line)
    for (name, line, _, _), count in kept_branches.items():
        if count == 0:
            table[name][4].add(line)

    print(f"{'file':52} {'lines':>13} {'branches':>13}")
    for name in sorted(table):
        line_total, line_hit, branch_total, branch_hit, _ = table[name]
        print(f"{name:52} {line_hit:6}/{line_total:<6} {branch_hit:6}/{branch_total:<6}")
    line_total = len(kept_lines)
    line_hit = sum(count > 0 for count in kept_lines.values())
    branch_total = len(kept_branches)
    branch_hit = sum(count > 0 for count in kept_branches.values())
    line_percent = 100.0 * line_hit / line_total
    branch_percent = 100.0 * branch_hit / branch_total

    # Largest uncovered areas
    print("coverage: largest uncovered areas (file, lines with a missed line or branch point)")
    worst = sorted(table.items(), key=lambda item: -len(item[1][4]))[:args.areas]
    for name, entry in worst:
        if entry[4]:
            count = len(entry[4])
            print(f"  {name}: {count} line{'s' if count > 1 else ''}, {ranges(entry[4])}")
    print(f"coverage: {len(exclusions)} exclusions in {EXCLUSIONS.relative_to(ROOT)}, "
          f"{len(lines) - len(kept_lines)} lines and {len(branches) - len(kept_branches)} "
          "branches excluded")
    print(f"coverage: line {line_percent:.1f}% ({line_hit} of {line_total}), "
          f"branch {branch_percent:.1f}% ({branch_hit} of {branch_total}), goal {GOAL:.0f}%")
    (out / "summary.json").write_text(json.dumps({
        "line": [line_hit, line_total], "branch": [branch_hit, branch_total]}))
    status = 0
    for kind, percent in (("line", line_percent), ("branch", branch_percent)):
        if percent < GOAL:
            print(f"coverage: FAILED, {kind} coverage {percent:.1f}% is below {GOAL:.0f}%")
            status = 1

    # Cover points of the test plan
    if not COVER_POINTS.exists():
        print(f"coverage: FAILED, {COVER_POINTS.relative_to(ROOT)} is missing, so the cover "
              "points are not counted")
        status = 1
    else:
        print(f"coverage: counting the cover points with {COVER_POINTS.relative_to(ROOT)}",
              flush=True)
        result = subprocess.run([sys.executable, str(COVER_POINTS), str(merged)], cwd=ROOT)
        if result.returncode != 0:
            print(f"coverage: FAILED, {COVER_POINTS.name} exited {result.returncode}")
            status = 1
    for problem in problems:
        print(f"coverage: FAILED, {problem}")
    if problems:
        status = 1
    print("coverage: passed" if status == 0 else "coverage: FAILED")
    return status


if __name__ == "__main__":
    sys.exit(main())
