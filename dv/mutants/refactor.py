#!/usr/bin/env python3
# Prove a module of a unit equal to an earlier commit after a split or a rename, with eqy.

import argparse
import pathlib
import subprocess
import sys

sys.dont_write_bytecode = True

import equiv
import mutation

# Every net goes into one partition, so the miter is cut only at the ports.
# A net that crosses into a split module has a name on each side, and cut at
# both names eqy loses that they are one net.
EQY_CONFIG = """[options]

[gold]
read_slang {defs} --top {top} {gold}
prep -top {top}
flatten
opt_clean

[gate]
read_slang {defs} --top {top} {gate}
prep -top {top}
flatten
opt_clean

[match *]
{match}
[collect *]
group *

[strategy sat]
use sat
depth {depth}
"""


def read_matches(path):
    """The gold-match lines of a rename file, one pair of patterns a line."""
    lines = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            lines.append(f"gold-match {line}")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Prove a refactor of a unit equal with eqy.")
    parser.add_argument("commit", help="earlier commit, the gold side")
    parser.add_argument("unit")
    parser.add_argument("--top", help="module to compare, the unit's top by default")
    parser.add_argument("--defs", default="", help="size macros, for example -DLM_NUM_CORES=4")
    parser.add_argument("--renames", help="file of gold and gate name patterns for nets that moved")
    parser.add_argument("--depth", type=int, default=5)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--root", default=str(mutation.ROOT), help="tree of the gate side")
    parser.add_argument("--repo", help="repository of the commit, the tree by default")
    parser.add_argument("--build", default="build/refactor")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    work = pathlib.Path(args.build).resolve() / args.unit
    old = work / "gold_tree"
    old.mkdir(parents=True, exist_ok=True)
    repo = pathlib.Path(args.repo).resolve() if args.repo else root
    archive = subprocess.run(["git", "-C", str(repo), "archive", args.commit, "rtl", "syn"],
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(old)], input=archive, check=True)

    top = args.top or f"lm_{args.unit}"
    matches = read_matches(args.renames) if args.renames else []
    config = work / "refactor.eqy"
    config.write_text(EQY_CONFIG.format(
        defs=args.defs, top=top, depth=args.depth, match="\n".join(matches),
        gold=" ".join(str(path) for path in equiv.unit_sources(old, args.unit)),
        gate=" ".join(str(path) for path in equiv.unit_sources(root, args.unit))))
    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(work / "eqy"), str(config)],
                            capture_output=True, text=True, check=False)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        print(f"{top} not proved equal to {args.commit}, log in {work / 'eqy.log'}")
        sys.exit(1)
    print(f"{top} equal to {args.commit}: eqy sat depth {args.depth}, {args.defs or 'default sizes'}")


if __name__ == "__main__":
    main()
