#!/usr/bin/env python3
# Prove a unit of the working tree equal to the same unit at an earlier commit with eqy.

# A flattened design keeps every name a net had in the hierarchy. When a
# commit moves logic into a new submodule, a gold net and its gate copy both
# carry several names, and eqy refuses the conflicting matches. With --purge
# each net keeps one name, and the nets without a match are proved with the
# partition around them. Where a net that crosses into the new submodule is
# cut at both of its names, the partition loses that they are one net and
# fails falsely; --single-partition then cuts only at the ports and proves
# the whole unit by induction.

import argparse
import pathlib
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True

import equiv
import mutation

EQY_CONFIG = """[options]

[gold]
read_slang {defs} --top {top} {gold}
prep -flatten -top {top}
{purge}
[gate]
read_slang {defs} --top {top} {gate}
prep -flatten -top {top}
{purge}
[match *]
{match}
{collect}[strategy sat]
use sat
depth {depth}
"""


def prove(root, commit, unit, top, defs, depth, work, match="", jobs=2, purge=False,
          single_partition=False):
    """Return (proved, log text) for the unit top of the commit against the working tree."""
    if work.exists():
        shutil.rmtree(work)
    tree = work / "gold"
    tree.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(root), "archive", commit, "rtl", "syn"],
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(tree)], input=archive, check=True)
    gold = " ".join(str(path) for path in equiv.unit_sources(tree, unit))
    gate = " ".join(str(path) for path in equiv.unit_sources(root, unit))
    config = work / "compare.eqy"
    config.write_text(EQY_CONFIG.format(defs=defs, top=top, gold=gold, gate=gate,
                                        match=match, depth=depth,
                                        purge="opt_clean -purge\n" if purge else "",
                                        collect="[collect *]\ngroup *\n\n" if single_partition else ""))
    result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(config)],
                            capture_output=True, text=True, check=False)
    log = result.stdout + result.stderr
    (work / "compare.log").write_text(log)
    return result.returncode == 0 and "Successfully proved designs equivalent" in log, log


def main():
    parser = argparse.ArgumentParser(description="Prove a unit equal to an earlier commit with eqy.")
    parser.add_argument("commit")
    parser.add_argument("unit", help="unit folder under rtl, for example snsif")
    parser.add_argument("--root", default=str(mutation.ROOT))
    parser.add_argument("--build", default="build/compare")
    parser.add_argument("--top", help="module to compare instead of the unit top")
    parser.add_argument("--defs", default="", help="size macros, for example -DLM_NUM_CORES=8")
    parser.add_argument("--depth", type=int, default=10)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--purge", action="store_true", help="keep one name per net after flattening")
    parser.add_argument("--match", action="append", default=[],
                        help="an eqy match line for a renamed net, for example 'gate-match vote_used vote_eff'")
    parser.add_argument("--renames", help="file of gold and gate name patterns, one gold-match pair a line")
    parser.add_argument("--single-partition", action="store_true", help="cut the miter only at the ports")
    args = parser.parse_args()
    if args.renames:
        for line in pathlib.Path(args.renames).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                args.match.append(f"gold-match {line}")

    root = pathlib.Path(args.root).resolve()
    top = args.top or f"lm_{args.unit}"
    work = pathlib.Path(args.build).resolve() / f"{top}_{args.commit}"
    proved, log = prove(root, args.commit, args.unit, top, args.defs, args.depth, work,
                        "".join(line + "\n" for line in args.match), args.jobs, args.purge,
                        args.single_partition)
    if proved:
        print(f"{top}: equal to {args.commit}, eqy sat induction depth {args.depth}"
              f"{', purged names' if args.purge else ''}"
              f"{', one partition' if args.single_partition else ''}, {args.defs or 'default sizes'}")
        return
    print(f"{top}: not proved equal to {args.commit}, log in {work / 'compare.log'}")
    sys.exit(1)


if __name__ == "__main__":
    main()
