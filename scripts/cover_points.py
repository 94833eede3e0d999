#!/usr/bin/env python3
# Cover point counts of the test plan

import sys
from pathlib import Path

LIST = Path(__file__).resolve().parent.parent / "dv/coverage/cover_points.list"
HEADER = "# SystemC::Coverage-3"


def read_data(path, errors):
    """Yield (fields, count) for every point of a Verilator coverage data file."""
    lines = Path(path).read_text(errors="replace").splitlines()
    if not lines or lines[0].strip() != HEADER:
        errors.append(f"{path}:1: not a Verilator coverage data file")
        return
    for number, text in enumerate(lines[1:], 2):
        if not text.strip():
            continue
        head, quote, rest = text.partition(" '")
        key, quote_end, count = rest.rpartition("' ")
        fields = [field.partition("\x02") for field in key.split("\x01") if field]
        if head != "C" or not quote or not quote_end or not count.strip().isdigit() \
                or not all(separator for _, separator, _ in fields):
            errors.append(f"{path}:{number}: cannot parse line")
            continue
        yield {name: value for name, _, value in fields}, int(count)


def point_name(fields):
    """Name a cover point MODULE.LABEL, or a covergroup bin by its path, else ''."""
    # Drop the suffix of a specialized module copy (lpc_capacity_cov__T80)
    page = fields.get("page", "")
    if fields.get("t") == "user" and page.startswith("v_user/") and "o" in fields:
        return page[len("v_user/"):].split("__")[0] + "." + fields["o"]
    if fields.get("t") == "covergroup" and "h" in fields:
        return fields["h"]
    return ""


def report(paths):
    """Print every listed cover point with its count, return 1 if one is missing or at zero."""
    points, errors = {}, []
    for number, text in enumerate(LIST.read_text().splitlines(), 1):
        name, _, description = text.strip().partition(" ")
        if not name or name.startswith("#"):
            continue
        if "." not in name or name in points:
            errors.append(f"{LIST}:{number}: bad or repeated cover point name {name}")
        else:
            points[name] = description.strip()
    if not points:
        errors.append(f"{LIST}: no cover points")

    # Add up every file
    counts = {}
    for path in map(Path, paths):
        if not path.is_file():
            errors.append(f"{path}: missing")
            continue
        print(f"reading {path}", flush=True)
        for fields, count in read_data(path, errors):
            name = point_name(fields)
            if name:
                counts[name] = counts.get(name, 0) + count

    # Print listed, then unlisted
    width = max(map(len, points), default=0)
    missing = [name for name in points if name not in counts]
    zero = [name for name in points if counts.get(name) == 0]
    for name, description in points.items():
        value = f"{counts[name]:>8}" if name in counts else "MISSING"
        print(f"{name:<{width}}  {value}  {description}")
    for name in sorted(set(counts) - set(points)):
        print(f"not listed: {name} {counts[name]}")
    for kind, names in (("ERROR", errors), ("MISSING", missing), ("ZERO", zero)):
        for name in names:
            print(f"{kind} {name}")
    print(f"cover points: {len(points) - len(missing) - len(zero)} of {len(points)} hit, "
          f"{len(zero)} at zero, {len(missing)} missing, {len(errors)} errors")
    return 1 if errors or missing or zero else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: cover_points.py COVERAGE_DAT...")
    sys.exit(report(sys.argv[1:]))
