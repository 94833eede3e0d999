#!/usr/bin/env python3
# Mutant draw

import argparse
import fnmatch
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test", "status"]
HEADER = """\
# Lena-PMC mutant table
#
# Every row is a deliberate test fault. dv/mutants/run.py applies it to a copy
# of rtl/ under the build folder, never to the RTL itself, builds the named
# test against the copy and expects the test to fail.
#
# Rows are drawn by dv/mutants/draw.py and only ever appended. shuf orders the
# candidate lines from a byte stream seeded as each draw line states, and the
# fault of a line is picked from a fixed operator list. A row is datapath when
# its line assigns a payload signal (data, address, tag, byte mask) and control
# otherwise. A row is removed only when its mutant does not build or its line
# no longer holds the old text. The status column is blank or "waived: reason".
"""

# Untouchable lines
SKIP_LINE = re.compile(
    r"^\s*($|//|/\*|\*|`|(module|endmodule|package|endpackage|import|typedef|function|endfunction|"
    r"task|endtask|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|integer|"
    r"genvar|endcase|endgenerate|generate|always_ff|always_comb|always_latch|initial|assert|"
    r"assume|cover)\b|(begin|end|else|end\s+else(\s+begin)?)\s*$)")
SKIP_TEXT = re.compile(r"\$(error|fatal|display|warning|info)|\bfor\s*\(")
DATAPATH_NAME = re.compile(
    r"(data|addr|tag|payload|line|_mask$|strb|hpa|dpa|local|offset|chunk|row|mem|storage|"
    r"record|rec|poison|load)", re.IGNORECASE)
LHS = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w\.]*)(\s*\[[^\]]*\])*\s*(<=|=)(?!=)")
PORT = re.compile(r"^\s*\.(\w+)\s*\(")
TERM = r"!?(?:\([^()]*\)|[A-Za-z_][\w\.']*(?:\[[^\]]*\])*|\d+'[bdhBDH][0-9a-fA-F_]+|'[01])"
COMPARE = re.compile(r"(?<![<>=!-])(==|!=|<=|>=|<|>)(?![<>=])")
SIZED = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
FILL = re.compile(r"(?<![\w'])'([01])\b")
PLAIN = re.compile(r"(?<![\w'\[])\b(\d+)\b(?!')")
FLIP_COMPARE = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def assignment_operator_span(text):
    """Return the span of the assignment operator of a statement, if any."""
    match = LHS.match(text)
    return match.span(4) if match else None


def op_invert_condition(text):
    match = re.search(r"\b(if)\s*\(", text)
    if not match:
        return []
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            condition = text[start + 1:index]
            return [text[:start + 1] + "!(" + condition + ")" + text[index:]]
    return []


def op_swap_comparison(text):
    assign_span = assignment_operator_span(text)
    variants = []
    for match in COMPARE.finditer(text):
        if assign_span and match.span(1) == assign_span:
            continue
        if "#" in text[:match.start()] or text.lstrip().startswith("."):
            continue
        new = FLIP_COMPARE[match.group(1)]
        variants.append(text[:match.start()] + new + text[match.end():])
    return variants


def op_constant(text):
    variants = []
    for match in SIZED.finditer(text):
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        limit = (1 << width) - 1
        changed = value + 1 if value < limit else value - 1
        literal = f"{width}'{base}" + (format(changed, "b") if base == "b" else
                                        format(changed, "x") if base == "h" else str(changed))
        variants.append(text[:match.start()] + literal + text[match.end():])
    for match in FILL.finditer(text):
        flipped = "1" if match.group(1) == "0" else "0"
        variants.append(text[:match.start()] + "'" + flipped + text[match.end():])
    code = SIZED.sub(lambda m: " " * len(m.group(0)), text)
    for match in PLAIN.finditer(code):
        if text[:match.start()].rstrip().endswith("#"):
            continue
        value = int(match.group(1))
        variants.append(text[:match.start()] + str(value + 1) + text[match.end():])
    return variants


def op_drop_term(text):
    variants = []
    for match in re.finditer(r"\s*(&&|\|\|)\s*(" + TERM + ")", text):
        variants.append(text[:match.start()] + text[match.end():])
    return variants


def op_swap_operands(text):
    variants = []
    for match in re.finditer(r"\?\s*(" + TERM + r")\s*:\s*(" + TERM + r")(?=\s*[;),])", text):
        first, second = match.group(1), match.group(2)
        if first != second:
            variants.append(text[:match.start()] + f"? {second} : {first}" + text[match.end():])
    for match in re.finditer(r"(" + TERM + r")\s*-\s*(" + TERM + r")(?=\s*[;),])", text):
        first, second = match.group(1), match.group(2)
        if first != second and "[" not in text[match.start() - 1:match.start()]:
            variants.append(text[:match.start()] + f"{second} - {first}" + text[match.end():])
    return variants


def op_stuck(text):
    span = assignment_operator_span(text)
    if not span or not text.rstrip().endswith(";"):
        return []
    head = text[:span[1]]
    return [f"{head} '0;", f"{head} '1;"]


def op_swap_logic(text):
    variants = []
    for match in re.finditer(r"&&|\|\|", text):
        new = "||" if match.group(0) == "&&" else "&&"
        variants.append(text[:match.start()] + new + text[match.end():])
    return variants


# Operator list, in draw order
OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("swap-comparison", op_swap_comparison),
    ("constant-by-one", op_constant),
    ("drop-term", op_drop_term),
    ("swap-operands", op_swap_operands),
    ("stuck-at", op_stuck),
    ("swap-and-or", op_swap_logic),
]


def mutations(text):
    """Return [(operator, new line)] for one source line."""
    code = strip_comment(text)
    if SKIP_LINE.match(code) or SKIP_TEXT.search(code) or "\t" in text:
        return []
    found = []
    for name, operator in OPERATORS:
        for variant in operator(code):
            if variant != code:
                found.append((name, variant))
    return found


def classify(text):
    """Control unless the line assigns a payload signal."""
    code = strip_comment(text)
    match = LHS.match(code) or PORT.match(code)
    target = (match.group(2) if match.re is LHS else match.group(1)) if match else ""
    if target and not re.search(r"\bif\s*\(|\bcase\b", code) and DATAPATH_NAME.search(target):
        return "datapath"
    return "control"


def random_source(seed, path, size=1 << 20):
    """Write a byte stream for shuf from a stated seed."""
    with open(path, "wb") as stream:
        counter = 0
        while counter * 32 < size:
            stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
            counter += 1


def read_table(path):
    rows = []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def candidates(files):
    """Every file:line that some operator applies to."""
    found = []
    for path in files:
        relative = Path(path).resolve().relative_to(ROOT)
        lines = Path(path).read_text().splitlines()
        for number, text in enumerate(lines, 1):
            # Parameter checks only stop elaboration, so leave them alone
            following = lines[number] if number < len(lines) else ""
            if mutations(text) and not SKIP_TEXT.search(following):
                found.append(f"{relative}:{number}")
    return found


def test_for(file, args):
    """The first --test-for pattern that matches the file, else --test."""
    for spec in args.test_for:
        pattern, test = spec.split("=", 1)
        if fnmatch.fnmatchcase(file, pattern):
            return test
    return args.test


def command_shares(args):
    """Split a mutant count among units by their candidate lines."""
    sizes = {}
    for spec in args.units:
        name, folder = spec.split("=", 1)
        sizes[name] = len(candidates(sorted(Path(folder).glob("*.sv"))))
    total = sum(sizes.values())
    exact = {name: args.shares * size / total for name, size in sizes.items()}
    share = {name: int(value) for name, value in exact.items()}
    for name in sorted(exact, key=lambda n: exact[n] - share[n], reverse=True):
        if sum(share.values()) == args.shares:
            break
        share[name] += 1
    for name in sizes:
        print(f"{name}\t{sizes[name]} candidate lines\t{share[name]} mutants")
    return 0


def command_draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    control_before = sum(row["class"] == "control" for row in rows)
    control = args.control
    if control is None:
        control = min(args.count, max(0, -(-(len(rows) + args.count) // 2) - control_before))
    quota = {"control": control, "datapath": args.count - control}
    print(f"draw: unit {args.unit}, {args.count} mutants ({quota['control']} control), "
          f"seed {args.seed}, {len(args.files)} files")

    # Shuffle with a seeded shuf
    pool = [entry for entry in candidates(args.files) if tuple(entry.rsplit(":", 1)) not in taken]
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        random_source(args.seed, source)
        shuffled = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(pool) + "\n",
                                  capture_output=True, text=True, check=True).stdout.split()
    print(f"draw: {len(pool)} candidate lines")

    # Fill each class quota
    new_rows = []
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] + [0])
    for entry in shuffled:
        if sum(quota.values()) == 0:
            break
        file, line = entry.rsplit(":", 1)
        text = (ROOT / file).read_text().splitlines()[int(line) - 1]
        kind = classify(text)
        if quota[kind] == 0:
            continue
        choices = mutations(text)
        chooser = random.Random(f"{args.seed}:{entry}")
        operators = sorted({name for name, _ in choices}, key=[n for n, _ in OPERATORS].index)
        operator = chooser.choice(operators)
        new = chooser.choice([variant for name, variant in choices if name == operator])
        quota[kind] -= 1
        new_rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": file, "line": line,
                         "old": strip_comment(text).strip(), "new": new.strip(), "class": kind,
                         "test": test_for(file, args), "status": ""})
        print(f"  M{next_id:02d} {file}:{line} {kind} {operator}")
        next_id += 1
    if sum(quota.values()) != 0:
        print(f"draw: not enough candidate lines, {quota} left undrawn")
        return 1

    # Append the rows
    new_table = not table.exists() or table.stat().st_size == 0
    with open(table, "a") as stream:
        if new_table:
            stream.write(HEADER)
            stream.write("\t".join(COLUMNS) + "\n")
        stream.write(f"# draw: unit {args.unit}, seed {args.seed}, {args.count} rows, files "
                     + " ".join(str(Path(f).resolve().relative_to(ROOT)) for f in args.files) + "\n")
        for row in new_rows:
            stream.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"draw: appended {len(new_rows)} rows to {table}")
    return 0


def stripped_lines(path):
    return [strip_comment(line).strip() for line in path.read_text().splitlines()] \
        if path.exists() else []


def command_relocate(args):
    """Follow rows whose old text moved to another line of the same file, or into a
    module split out of it (a file named after it with a suffix, lpc_x_*.sv for lpc_x.sv)."""
    table = Path(args.table)
    text = table.read_text().splitlines(keepends=True)
    moved = gone = 0
    out = []
    for raw in text:
        fields = raw.rstrip("\n").split("\t")
        if raw.startswith("#") or len(fields) != len(COLUMNS) or fields[0] == "id":
            out.append(raw)
            continue
        row = dict(zip(COLUMNS, fields))
        path = ROOT / row["file"]
        lines = stripped_lines(path)
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index] == row["old"]:
            out.append(raw)
            continue
        hits = [(row["file"], number) for number, line in enumerate(lines, 1)
                if line == row["old"]]
        if not hits:
            for split in sorted(path.parent.glob(f"{path.stem}_*{path.suffix}")):
                name = str(split.relative_to(ROOT))
                hits += [(name, number) for number, line in enumerate(stripped_lines(split), 1)
                         if line == row["old"]]
        if len(hits) == 1:
            print(f"relocate: {row['id']} {row['file']}:{row['line']} moved to "
                  f"{hits[0][0]}:{hits[0][1]}")
            row["file"], row["line"] = hits[0][0], str(hits[0][1])
            out.append("\t".join(row[column] for column in COLUMNS) + "\n")
            moved += 1
        else:
            print(f"relocate: {row['id']} {row['file']}:{row['line']} line gone "
                  f"({len(hits)} lines hold its old text)")
            out.append(raw)
            gone += 1
    table.write_text("".join(out))
    print(f"relocate: {moved} rows moved, {gone} rows with the line gone")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw mutants into the mutant table")
    parser.add_argument("--shares", type=int, help="print how many mutants each unit gets")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--unit")
    parser.add_argument("--test", help="test name as printed by make test")
    parser.add_argument("--test-for", action="append", default=[], metavar="GLOB=TEST",
                        help="test for the files matching GLOB, for example rtl/host/lpc_div3.sv="
                        "unit/addr_decode/default")
    parser.add_argument("--count", type=int)
    parser.add_argument("--control", type=int, help="control rows, default keeps the table at half")
    parser.add_argument("--seed")
    parser.add_argument("--relocate", action="store_true",
                        help="follow rows whose old text moved within its file")
    parser.add_argument("units_or_files", nargs="*", metavar="FILE or UNIT=FOLDER")
    args = parser.parse_args()
    if args.relocate:
        return command_relocate(args)
    if args.shares:
        args.units = args.units_or_files
        return command_shares(args)
    if not (args.unit and args.test and args.count and args.seed):
        parser.error("a draw needs --unit, --test, --count and --seed")
    args.files = args.units_or_files
    return command_draw(args)


if __name__ == "__main__":
    sys.exit(main())
