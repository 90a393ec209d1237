#!/usr/bin/env python3
# Try to prove a surviving mutant equivalent to the original module with eqy.

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True

import mutation

EQY_CONFIG = """[options]

[gold]
read_slang {defs} --top {top} {gold}
prep -top {top}

[gate]
read_slang {defs} --top {top} {gate}
prep -top {top}

{match}[strategy sat]
use sat
depth {depth}
"""

# Second attempt when the first fails. The net a mutated assignment drives
# differs by construction, so it is left out of the match, and every matched
# net is collected into one partition, so the module is cut only at its ports
# and registers. Cut at the inner nets, eqy loses what two of them share and
# fails on some mutants that are equivalent. A net named with --nomatch is
# left out as well, for a fault whose equivalence rests on a sibling net.
NOMATCH = """gold-nomatch {name}
gate-nomatch {name}
"""
WHOLE = """[collect *]
group *

"""


def unit_sources(root, unit):
    """Package, library and unit files in elaboration order, with the clock gate as a black box."""
    files = [root / "rtl" / "common" / "lm_pkg.sv"]
    files += sorted((root / "rtl" / unit).glob("*_pkg.sv"))
    files += [path for path in sorted((root / "rtl" / "lib").glob("*.sv"))
              if path.name != "lm_clk_gate.sv"]
    files.append(root / "syn" / "lm_clk_gate_bb.sv")
    files += [path for path in sorted((root / "rtl" / unit).glob("*.sv"))
              if not path.name.endswith(("_chk.sv", "_bind.sv", "_pkg.sv"))]
    return files


def module_of(path):
    """Name of the module a file defines."""
    found = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return found.group(1) if found else path.stem


def target_of(row):
    """Net or variable the row's line assigns, or None for a condition."""
    code, _ = mutation.split_comment(row["old"], False)
    if mutation.IF_HEAD.match(code):
        return None
    split = mutation.assignment_split(code)
    if split is None:
        return None
    target = code[:split].rstrip("<=").strip()
    if target.startswith("assign "):
        target = target[len("assign "):].strip()
    name = re.match(r"[A-Za-z_]\w*", target)
    return name.group(0) if name else None


def prove(root, row, work, defs, depth, nomatch=()):
    """Run eqy on the mutated module with and without the row's fault. Return (proved, log text).

    The proof is on the module that holds the line, which is faster than the
    whole unit and implies equivalence of every instance of it."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # GATE COPY OF THE MUTATED FILE
    gold = unit_sources(root, row["unit"])
    original = root / row["file"]
    lines = original.read_text().splitlines()
    index = mutation.locate(lines, row)
    if index is None:
        return False, f"{row['file']}:{row['line']} no longer reads the old text\n"
    lines[index] = mutation.apply_row(lines[index], row)
    mutated = work / original.name
    mutated.write_text("\n".join(lines) + "\n")
    gate = [mutated if path == original else path for path in gold]

    # The plain proof cuts at every matched net and is the faster one. The
    # cut proof leaves the assigned net out and still cuts at every other
    # matched net, which closes a changed compare whose result reaches the
    # next matched net unchanged without the whole module in one partition.
    target = [target_of(row)] if target_of(row) else []
    names = target + list(nomatch)
    match = "".join(NOMATCH.format(name=name) for name in names)
    attempts = [("plain", "")]
    if target:
        attempts.append(("cut", "[match *]\n" + NOMATCH.format(name=target[0]) + "\n"))
    attempts.append(("whole", (f"[match *]\n{match}\n" if match else "") + WHOLE))
    log = ""
    for name, match in attempts:
        config = work / f"{name}.eqy"
        config.write_text(EQY_CONFIG.format(
            defs=defs, top=module_of(original), depth=depth, match=match,
            gold=" ".join(str(path) for path in gold), gate=" ".join(str(path) for path in gate)))
        result = subprocess.run(["eqy", "-f", "-d", str(work / f"eqy_{name}"), str(config)],
                                capture_output=True, text=True, check=False)
        log += f"# {name} proof\n" + result.stdout + result.stderr
        (work / "eqy.log").write_text(log)
        if result.returncode == 0:
            return True, log
    return False, log


def waiver_text(depth, defs, nomatch=()):
    text = f"equivalent: eqy sat depth {depth}, {defs or 'default sizes'}"
    return text + (f", nomatch {' '.join(nomatch)}" if nomatch else "")


def parse_waiver(text):
    """Depth, size macros and extra unmatched nets of a waiver written by waiver_text."""
    depth = re.search(r"depth (\d+)", text)
    defs = " ".join(re.findall(r"-D\w+=\w+", text))
    nomatch = re.search(r"nomatch (\w+(?: \w+)*)", text)
    return (int(depth.group(1)) if depth else 10), defs, (nomatch.group(1).split() if nomatch else [])


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent with eqy.")
    parser.add_argument("id")
    parser.add_argument("--root", default=str(mutation.ROOT))
    parser.add_argument("--table", default=str(mutation.TABLE))
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--defs", default="", help="size macros, for example -DLM_NUM_CORES=4")
    parser.add_argument("--depth", type=int, default=10)
    parser.add_argument("--nomatch", action="append", default=[],
                        help="a further net to leave out of the match in the second attempt")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    rows = [row for row in mutation.read_rows(args.table) if row["id"] == args.id]
    if not rows:
        raise SystemExit(f"{args.id}: no such row")
    work = pathlib.Path(args.build).resolve() / args.id
    proved, _ = prove(root, rows[0], work, args.defs, args.depth, args.nomatch)
    if proved:
        print(f"{args.id} {waiver_text(args.depth, args.defs, args.nomatch)}")
        return
    print(f"{args.id} not proved equivalent, log in {work / 'eqy.log'}")
    sys.exit(1)


if __name__ == "__main__":
    main()
