#!/usr/bin/env python3
# Cover point counts from Verilator coverage data

import argparse
import sys
from pathlib import Path

LIST = Path(__file__).resolve().parent.parent / "dv/coverage/cover_points.list"
HEADER = "# SystemC::Coverage-3"


def read_list(path):
    """Return the listed cover points in order as (name, description)."""
    points, seen, errors = [], set(), []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        name, _, description = text.partition(" ")
        if "." not in name or name in seen:
            errors.append(f"{path}:{number}: bad or repeated cover point name {name}")
            continue
        seen.add(name)
        points.append((name, description.strip()))
    return points, errors


def point_name(key):
    """Name a point of the data file as MODULE.LABEL, or a covergroup bin by its path.

    Verilator adds a suffix after a double underscore to the module name of a
    specialized copy (lpc_capacity_cov__T80), and it is dropped here.
    """
    fields = {}
    for field in key.split("\x01"):
        if not field:
            continue
        name, separator, value = field.partition("\x02")
        if not separator:
            return None
        fields[name] = value
    kind = fields.get("t")
    if kind == "user" and fields.get("page", "").startswith("v_user/") and "o" in fields:
        module = fields["page"][len("v_user/"):].split("__")[0]
        return module + "." + fields["o"]
    if kind == "covergroup" and "h" in fields:
        return fields["h"]
    return ""


def read_data(path, counts, errors):
    """Add the counts of one data file, keyed by point name."""
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0].strip() != HEADER:
        errors.append(f"{path}:1: not a Verilator coverage data file")
        return
    for number, text in enumerate(lines[1:], 2):
        if not text.strip():
            continue
        head, quote, rest = text.partition(" '")
        key, quote_end, count = rest.rpartition("' ")
        if head != "C" or not quote or not quote_end or not count.strip().isdigit():
            errors.append(f"{path}:{number}: cannot parse line")
            continue
        name = point_name(key)
        if name is None:
            errors.append(f"{path}:{number}: cannot parse key")
        elif name:
            counts[name] = counts.get(name, 0) + int(count)


def main():
    parser = argparse.ArgumentParser(description="Print each listed cover point with its count")
    parser.add_argument("data", nargs="+", help="coverage.dat files, merged or not")
    parser.add_argument("--list", default=str(LIST), help="cover point list")
    args = parser.parse_args()

    points, errors = read_list(Path(args.list))
    if not points:
        errors.append(f"{args.list}: no cover points")
    counts = {}
    for data in args.data:
        path = Path(data)
        if not path.is_file():
            errors.append(f"{data}: missing")
            continue
        print(f"reading {data}", flush=True)
        read_data(path, counts, errors)

    # Print every listed point
    width = max((len(name) for name, _ in points), default=0)
    missing, zero = [], []
    for name, description in points:
        if name not in counts:
            missing.append(name)
            print(f"{name:<{width}}  MISSING  {description}")
        else:
            if counts[name] == 0:
                zero.append(name)
            print(f"{name:<{width}}  {counts[name]:>8}  {description}")

    # Points in the data that the list does not name
    listed = {name for name, _ in points}
    for name in sorted(set(counts) - listed):
        print(f"not listed: {name} {counts[name]}")

    for error in errors:
        print(f"ERROR {error}")
    for name in missing:
        print(f"MISSING {name}")
    for name in zero:
        print(f"ZERO {name}")
    hit = len(points) - len(missing) - len(zero)
    print(f"cover points: {hit} of {len(points)} hit, {len(zero)} at zero, "
          f"{len(missing)} missing, {len(errors)} errors")
    return 1 if errors or missing or zero else 0


if __name__ == "__main__":
    sys.exit(main())
