#!/usr/bin/env python3
# Draw one unit's share of mutant lines with shuf and append the rows to the mutant table.

import argparse
import os
import pathlib
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True

import mutation


# Each fragment is included in the same order as the Makefile does, and the
# names it adds to TESTS are kept under its unit, so generated names count too.
PRINT_TESTS = """BUILD := build
TESTS :=
$(foreach f,$(sort $(wildcard dv/unit/*/unit.mk)),$(eval BEFORE := $$(TESTS))\
  $(eval include $(f))\
  $(eval TESTS_$(word 3,$(subst /, ,$(f))) := $$(filter-out $$(BEFORE),$$(TESTS))))
print-tests:
	@echo $(TESTS_{unit})
"""


def unit_tests(root, unit):
    env = {name: value for name, value in os.environ.items()
           if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    result = subprocess.run(["make", "-s", "--no-print-directory", "-f", "-", "print-tests"],
                            input=PRINT_TESTS.replace("{unit}", unit), capture_output=True,
                            text=True, cwd=root, env=env, check=False)
    if result.returncode != 0:
        raise SystemExit(f"cannot list the tests of {unit}: {result.stderr.strip()}")
    return result.stdout.split()


def unit_files(root, unit):
    folder = root / "rtl" / unit
    return sorted(path for path in folder.glob("*.sv")
                  if not path.name.endswith(("_chk.sv", "_bind.sv")))


def parse_lines(text, root, unit):
    """A FILE:FIRST-LAST range as (relative path, first, last)."""
    try:
        name, span = text.rsplit(":", 1)
        first, last = (int(part) for part in span.split("-", 1))
    except ValueError:
        raise SystemExit(f"{text}: give a line range as FILE:FIRST-LAST")
    path = resolve(root, unit, name)
    if first < 1 or last < first:
        raise SystemExit(f"{text}: empty line range")
    return path.relative_to(root).as_posix(), first, last


def resolve(root, unit, name):
    """RTL file of the unit named by its file name or by its path in the repository."""
    matches = [path for path in unit_files(root, unit)
               if name in (path.name, path.relative_to(root).as_posix())]
    if not matches:
        raise SystemExit(f"{name}: not an RTL file of {unit}")
    return matches[0]


def shuf(keys, count, random_source):
    if count == 0:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as handle:
        handle.write("".join(key + "\n" for key in keys))
        handle.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={random_source}", handle.name],
            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise SystemExit(f"shuf failed: {result.stderr.strip()}")
    return result.stdout.split()


def test_for(path, tests, choices):
    """Catching test of a file: a --test FILE=NAME choice, a plain --test NAME, or the first."""
    for choice in choices:
        if "=" in choice and choice.split("=", 1)[0] == path.name:
            return choice.split("=", 1)[1]
    plain = [choice for choice in choices if "=" not in choice]
    return plain[0] if plain else tests[0]


# DROP A ROW
def drop(args, table, dropped):
    """Move a row to the dropped list, only for a reason the report confirms."""
    report = pathlib.Path(args.report).read_text().splitlines()
    reason = None
    for line in report:
        fields = line.split()
        if fields and fields[0] == args.drop and fields[1:2] in (["no-build"], ["line-gone"]):
            reason = fields[1]
    if reason is None:
        raise SystemExit(f"{args.drop}: the report does not show no-build or line-gone")
    rows = mutation.read_rows(table)
    kept = [row for row in rows if row["id"] != args.drop]
    gone = [dict(row, reason=reason) for row in rows if row["id"] == args.drop]
    if not gone:
        raise SystemExit(f"{args.drop}: no such row in {table}")
    mutation.append_rows(dropped, gone, mutation.DROPPED_COLUMNS, note=None)
    mutation.write_rows(table, kept)
    print(f"{args.drop} moved to {dropped.name} ({reason})")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines for one unit.")
    parser.add_argument("unit", nargs="?")
    parser.add_argument("--test", action="append", default=[],
                        help="catching test, NAME for every row or FILE=NAME for one file")
    parser.add_argument("--root", default=str(mutation.ROOT))
    parser.add_argument("--table", default=str(mutation.TABLE))
    parser.add_argument("--shares", default=str(mutation.SHARES))
    parser.add_argument("--random-source", default=str(mutation.RANDOM_SOURCE))
    parser.add_argument("--files", default="",
                        help="space-separated RTL files of the unit, the only ones drawn from")
    parser.add_argument("--lines", action="append", default=[],
                        help="FILE:FIRST-LAST, a line range drawn from, given once per range")
    parser.add_argument("--count", type=int, default=0,
                        help="rows to draw, at most the share left, all of it by default")
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("--drop", help="row to remove because it does not build or its line is gone")
    parser.add_argument("--report", help="run report that shows the reason for --drop")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    table = pathlib.Path(args.table)
    dropped = table.with_name(mutation.DROPPED.name)

    if args.drop:
        if not args.report:
            raise SystemExit("--drop needs --report")
        drop(args, table, dropped)
        return
    if not args.unit:
        raise SystemExit("name a unit")

    # SHARE LEFT FOR THE UNIT
    shares = mutation.load_shares(args.shares)
    if args.unit not in shares:
        raise SystemExit(f"{args.unit}: no share in {args.shares}")
    rows = mutation.read_rows(table)
    gone = mutation.read_rows(dropped, mutation.DROPPED_COLUMNS)
    live = [row for row in rows if row["unit"] == args.unit]
    need = shares[args.unit] - len(live)
    if need <= 0:
        print(f"{args.unit}: refused, the table already holds its share of {shares[args.unit]}")
        sys.exit(1)
    if args.count < 0 or args.count > need:
        raise SystemExit(f"{args.unit}: {args.count} rows asked, {need} left in the share")
    if args.count:
        need = args.count

    tests = unit_tests(root, args.unit)
    if not tests:
        raise SystemExit(f"{args.unit}: no tests in dv/unit/{args.unit}/unit.mk")
    for choice in args.test:
        if choice.split("=", 1)[-1] not in tests:
            raise SystemExit(f"{choice}: not a test of {args.unit} ({' '.join(tests)})")

    # Half of all rows are control logic, so an odd share leans to the class that is short.
    control_rows = sum(row["class"] == "control" for row in rows)
    data_rows = len(rows) - control_rows
    control_need = need // 2
    data_need = need // 2
    if need % 2:
        if control_rows <= data_rows:
            control_need += 1
        else:
            data_need += 1

    # CANDIDATE LINES
    operators = mutation.load_operators()
    used = {(row["file"], row["line"]) for row in rows + gone}
    used |= {(row["file"], row["old"].strip()) for row in rows + gone}
    found = {"control": {}, "data": {}}
    files = unit_files(root, args.unit)
    if not files:
        raise SystemExit(f"{args.unit}: no RTL in rtl/{args.unit}")

    # A draw restricted to named files or line ranges keeps every other rule.
    ranges = [parse_lines(text, root, args.unit) for text in args.lines]
    if args.files.split():
        files = sorted({resolve(root, args.unit, name) for name in args.files.split()})
    if ranges:
        files = [path for path in files
                 if any(path.relative_to(root).as_posix() == span[0] for span in ranges)]
    for path in files:
        relative = path.relative_to(root).as_posix()
        spans = [(first, last) for name, first, last in ranges if name == relative]
        for number, line, code, region, kind in mutation.candidate_lines(path, operators):
            if spans and not any(first <= number <= last for first, last in spans):
                continue
            if (relative, str(number)) not in used and (relative, line.strip()) not in used:
                found[kind][f"{relative}:{number}"] = (path, line, code, region)
    for kind, count in (("control", control_need), ("data", data_need)):
        if len(found[kind]) < count:
            raise SystemExit(f"{args.unit}: {len(found[kind])} {kind} lines, {count} needed")

    # DRAW
    drawn = [("control", key) for key in shuf(found["control"], control_need, args.random_source)]
    drawn += [("data", key) for key in shuf(found["data"], data_need, args.random_source)]
    every_id = [int(row["id"]) for row in rows + gone]
    next_id = max(every_id, default=0) + 1
    new_rows = []
    for kind, key in drawn:
        path, line, code, region = found[kind][key]
        operator, changed = mutation.mutate(line, code, region, operators, next_id)
        new_rows.append({
            "id": str(next_id),
            "unit": args.unit,
            "file": key.rsplit(":", 1)[0],
            "line": key.rsplit(":", 1)[1],
            "class": kind,
            "operator": operator,
            "old": line,
            "new": changed,
            "test": test_for(path, tests, args.test),
            "waiver": "",
        })
        next_id += 1

    for row in new_rows:
        print(f"{row['id']:>3} {row['unit']} {row['class']:<7} {row['file']}:{row['line']} "
              f"{row['operator']} -> {row['test']}")
        print(f"      old: {row['old'].strip()}")
        print(f"      new: {row['new'].strip()}")
    if args.dry_run:
        print("dry run, table unchanged")
        return
    mutation.append_rows(table, new_rows)
    print(f"{len(new_rows)} rows appended to {table}")


if __name__ == "__main__":
    main()
