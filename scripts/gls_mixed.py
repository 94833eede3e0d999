#!/usr/bin/env python3
# File list of a mixed gate-level build

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BIND = re.compile(r"^[ \t]*bind\s+(\w+)\s+(\w+)\b.*?\);[ \t]*\n?", re.M | re.S)
INSTANCE = re.compile(r"^\s*(lpc_\w+)\s*(?:#\s*\(.*?\)\s*)?(u_\w+)\s*(?:\[[^]]*\]\s*)?\(",
                      re.M | re.S)
PATH = re.compile(r"\(\s*((?:u_\w+\s*(?:\[[^]]*\]\s*)?\.\s*)+)")
STEP = re.compile(r"(u_\w+)")
CHECKER_DIRS = ("dv/checkers/", "dv/coverage/")


def read_list(path):
    """Return the words of a file list, without comments and blank lines."""
    words = []
    for text in (ROOT / path).read_text().splitlines():
        text = text.split("//", 1)[0].strip()
        if text:
            words.append(text)
    return words


def instances(module, sources):
    """Map each instance name in a module's RTL to the module it instantiates."""
    path = sources.get(module)
    if path is None:
        return {}
    return {name: kind for kind, name in INSTANCE.findall((ROOT / path).read_text())}


def path_modules(target, path, sources):
    """Return the modules that a dotted path from a target passes through."""
    modules, module = set(), target
    for name in STEP.findall(path):
        module = instances(module, sources).get(name)
        if module is None:
            break
        modules.add(module)
    return modules


def main():
    parser = argparse.ArgumentParser(description="Write the file list of tb_top on RTL with "
                                     "some modules taken from the netlist")
    parser.add_argument("--out", required=True, help="folder for the list and edited bind files")
    parser.add_argument("--replace", nargs="*", default=[],
                        help="modules whose RTL the netlist replaces")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    replaced = set(args.replace)

    # Drop replaced RTL files
    rtl = read_list("rtl/lpc.f")
    sources = {Path(word).stem: word for word in rtl if word.endswith(".sv")}
    missing = sorted(replaced - set(sources))
    if missing:
        print(f"gls_mixed: no RTL file in rtl/lpc.f for {' '.join(missing)}")
        return 1
    words = [word for word in rtl if Path(word).stem not in replaced]

    # Keep binds that stay in RTL
    for word in read_list("dv/tb/tb.f"):
        if not word.startswith(CHECKER_DIRS):
            words.append(word)
            continue
        text = (ROOT / word).read_text()
        dropped = []

        def keep(match):
            target, checker = match.group(1), match.group(2)
            through = set()
            for path in PATH.findall(match.group(0)):
                through |= path_modules(target, path, sources)
            if target in replaced or through & replaced:
                dropped.append(f"{checker} in {target}")
                return ""
            return match.group(0)

        kept = BIND.sub(keep, text)
        if dropped:
            edited = out / Path(word).name
            edited.write_text(kept)
            words.append(str(edited))
            print(f"gls_mixed: left out of {word}: {', '.join(dropped)}")
        else:
            words.append(word)
    words.insert(words.index("dv/tb/tb_top.sv"), "dv/gls/lpc_gls_progress.sv")
    (out / "mixed.f").write_text("\n".join(words) + "\n")
    print(f"gls_mixed: wrote {out / 'mixed.f'} with {len(words)} files, without the RTL of "
          f"{' '.join(sorted(replaced)) or 'no module'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
