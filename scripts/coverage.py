#!/usr/bin/env python3
# Coverage of the CI test runs

import argparse
import re
import subprocess
import sys
from pathlib import Path

import cover_points
import tests

ROOT = tests.ROOT
GOAL = 90.0
AREAS = 15
EXCLUSIONS = ROOT / "dv/coverage/exclusions.list"
EXCLUSION = re.compile(r"^(rtl/\S+\.sv)\s+(\d+)(?:-(\d+))?\s+(line|branch|both)\s+(\S.*)$")


def source(name):
    """Name a covered file relative to the repository, or None outside rtl/."""
    path = Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return None
    return path.as_posix() if path.as_posix().startswith("rtl/") else None


def read_info(path, lines):
    """Add the highest count of each (file, line) of the DA records of an lcov file."""
    current = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            current = source(text[3:])
        elif text.startswith("DA:") and current:
            key = (current, int(text[3:].split(",")[0]))
            lines[key] = max(lines.get(key, 0), int(text[3:].split(",")[1]))
    return lines


def read_exclusions(problems):
    """Return [file, first, last, kind, line of the list] of the listed exclusions."""
    rows = []
    if not EXCLUSIONS.exists():
        problems.append(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
        return rows
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        match = EXCLUSION.match(text)
        if not text or text.startswith("#"):
            continue
        if not match:
            problems.append(f"{EXCLUSIONS.name}:{number}: cannot read \"{text}\"")
        elif not (ROOT / match.group(1)).exists():
            problems.append(f"{EXCLUSIONS.name}:{number}: {match.group(1)} does not exist")
        else:
            name, first, last, kind, _ = match.groups()
            rows.append((name, int(first), int(last or first), kind, number))
    return rows


def keep(points, rows, kind, used):
    """Return the points that no exclusion of the kind covers, noting the rows used."""
    kept = {}
    for key, count in points.items():
        row = next((row for row in rows if row[0] == key[0] and row[1] <= key[1] <= row[2]
                    and row[3] in (kind, "both")), None)
        if row:
            used.add(row[4])
        else:
            kept[key] = count
    return kept


def ranges(numbers):
    """Write sorted line numbers as ranges, 12-15,20."""
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{first}-{last}" if first != last else f"{first}" for first, last in spans)


def collect(build, problems):
    """Return the coverage files of every CI test, checking that each test left one."""
    plan = tests.make_plan(ROOT, build)
    chosen = {name: spec for name, spec in plan["tests"].items()
              if not plan["builds"][spec["build"]]["release"]}
    known = tests.read_known(ROOT, [])
    files, missing_known = [], []
    for name, spec in sorted(chosen.items()):
        data = Path(spec["dir"]) / tests.COVERAGE_FILE
        if data.exists():
            files.append(data)
        elif tests.known_reason(known, name) is not None:
            missing_known.append(name)
        elif not (Path(spec["dir"]) / "result.json").exists():
            problems.append(f"{name} has not run, run make test first")
        else:
            problems.append(f"{name} left no {tests.COVERAGE_FILE}")
    builds = {spec["build"] for spec in chosen.values()}
    print(f"coverage: {len(files)} coverage files from {len(chosen)} CI tests of "
          f"{len(builds)} builds")
    for name in missing_known:
        print(f"coverage: {name} is a known failure and left no coverage file")
    return files


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage of the CI tests and check it")
    parser.add_argument("--build", default="build")
    build = Path(parser.parse_args().build).resolve()
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    problems = []

    # Merge the CI coverage files
    files = collect(build, problems)
    if not files:
        print("coverage: FAILED, no coverage file found")
        return 1
    merged = out / "merged.dat"
    infos = {kind: out / f"{kind}.info" for kind in ("line", "branch")}
    for path in [merged, *infos.values()]:
        path.unlink(missing_ok=True)
    (out / "files.txt").write_text("".join(f"{path}\n" for path in files))
    commands = [["verilator_coverage", "--write", str(merged), *map(str, files)]]
    commands += [["verilator_coverage", "--filter-type", kind, "--write-info", str(info),
                  str(merged)] for kind, info in infos.items()]
    for command in commands:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or result.stderr.strip():
            print(f"coverage: FAILED, {' '.join(command[:3])} exited "
                  f"{result.returncode}:\n{result.stderr}")
            return 1
    print(f"coverage: merged into {merged}")

    # Count a line as covered when a line or branch point that holds it was reached
    lines = read_info(infos["branch"], read_info(infos["line"], {}))
    branches = {}
    for fields, count in cover_points.read_data(merged, problems):
        name = source(fields.get("f", ""))
        if name and fields.get("t") == "branch":
            key = (name, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count
    if not lines or not branches:
        print(f"coverage: FAILED, the data holds {len(lines)} lines and {len(branches)} "
              "branches of rtl/")
        return 1

    # Take out the listed exclusions
    exclusions, used = read_exclusions(problems), set()
    kept_lines = keep(lines, exclusions, "line", used)
    kept_branches = keep(branches, exclusions, "branch", used)
    for name, first, last, kind, number in exclusions:
        if number not in used:
            problems.append(f"{EXCLUSIONS.name}:{number}: {name} {first}-{last} matches no "
                            f"{kind} point")

    # Per-file figures
    table = {}
    for index, points in enumerate((kept_lines, kept_branches)):
        for key, count in points.items():
            entry = table.setdefault(key[0], [0, 0, 0, 0, set()])
            entry[2 * index] += 1
            entry[2 * index + 1] += count > 0
            if count == 0:
                entry[4].add(key[1])
    print(f"{'file':52} {'lines':>13} {'branches':>13}")
    for name, (line_total, line_hit, branch_total, branch_hit, _) in sorted(table.items()):
        print(f"{name:52} {line_hit:6}/{line_total:<6} {branch_hit:6}/{branch_total:<6}")
    print("coverage: largest uncovered areas (file, lines with a missed line or branch point)")
    for name, entry in sorted(table.items(), key=lambda item: -len(item[1][4]))[:AREAS]:
        if entry[4]:
            count = len(entry[4])
            print(f"  {name}: {count} line{'s' if count > 1 else ''}, {ranges(entry[4])}")
    print(f"coverage: {len(exclusions)} exclusions in {EXCLUSIONS.relative_to(ROOT)}, "
          f"{len(lines) - len(kept_lines)} lines and {len(branches) - len(kept_branches)} "
          "branches excluded")

    # Check against the goal
    figures, below = [], []
    for kind, points in (("line", kept_lines), ("branch", kept_branches)):
        hit = sum(count > 0 for count in points.values())
        percent = 100.0 * hit / len(points)
        figures.append(f"{kind} {percent:.1f}% ({hit} of {len(points)})")
        below += [f"{kind} coverage {percent:.1f}% is below {GOAL:.0f}%"] if percent < GOAL else []
    print(f"coverage: {', '.join(figures)}, goal {GOAL:.0f}%")
    for message in below:
        print(f"coverage: FAILED, {message}")
    status = 1 if below else 0

    # Count the cover points
    print("coverage: counting the cover points with scripts/cover_points.py", flush=True)
    if cover_points.report([merged]) != 0:
        print("coverage: FAILED, cover_points.py exited 1")
        status = 1
    for problem in problems:
        print(f"coverage: FAILED, {problem}")
    status = 1 if problems else status
    print("coverage: passed" if status == 0 else "coverage: FAILED")
    return status


if __name__ == "__main__":
    sys.exit(main())
