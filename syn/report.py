#!/usr/bin/env python3

import collections
import pathlib
import re
import sys

WORST_PATHS = 15

# Cell budget of the default size, total and per unit
BUDGET_TOTAL = 200_000
BUDGET_UNITS = {"lm_vfseq": 30_000, "lm_regs": 60_000}
FLOPS_BEFORE = 41_926  # flops before the guardband, meter and area changes


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"{path} is missing")
    lines = path.read_text().splitlines()
    if not lines:
        fail(f"{path} is empty")
    return lines


def unit_of(name):
    """Name the lm_top unit that holds a pin or cell, from its first hierarchy level."""
    if "/" not in name:
        # A pin without hierarchy is a port of lm_top, a cell is top-level glue.
        return None
    first = name.split("/", 1)[0].lstrip("\\")
    instance = first.split(".", 1)[0]
    match = re.fullmatch(r"u_(\w+)", instance)
    if match and instance != "u_rst_sync":
        return "lm_" + match.group(1)
    return "lm_top glue"


def read_summary(path):
    summary = {}
    for line in read_lines(path):
        match = re.fullmatch(r"(\w+) (\S+)", line.strip())
        if not match:
            fail(f"{path}: cannot parse '{line}'")
        summary[match.group(1)] = match.group(2)
    for key in ("wns", "tns", "hold_wns", "time_unit"):
        if key not in summary:
            fail(f"{path}: no {key} line")
    try:
        return {key: (float(value) if key != "time_unit" else value)
                for key, value in summary.items()}
    except ValueError:
        fail(f"{path}: a figure is not a number")


def read_table(path, columns, types):
    lines = read_lines(path)
    if lines[0].split("\t") != columns:
        fail(f"{path}: header is not {' '.join(columns)}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(columns):
            fail(f"{path}:{number}: expected {len(columns)} fields")
        try:
            rows.append([kind(field) for kind, field in zip(types, fields)])
        except ValueError:
            fail(f"{path}:{number}: cannot parse '{line}'")
    return rows


def main():
    if len(sys.argv) != 3:
        fail("usage: report.py STA_DIR FLOW_REPORT_DIR")
    sta_dir = pathlib.Path(sys.argv[1])
    flow_dir = pathlib.Path(sys.argv[2])

    summary = read_summary(sta_dir / "summary.rpt")
    endpoints = read_table(sta_dir / "endpoints.tsv", ["slack", "start", "end"], [float, str, str])
    slacks = read_table(sta_dir / "slacks.tsv", ["pin", "slack"], [str, float])
    cells = read_table(sta_dir / "cells.tsv", ["instance", "cell", "area"], [str, str, float])
    if not cells or not slacks:
        fail("no cells or no register data pins were reported")
    paths = "\n".join(read_lines(sta_dir / "paths.rpt"))
    if "slack" not in paths:
        fail("paths.rpt holds no path")
    stat = "\n".join(read_lines(flow_dir / "synth_stat.txt"))
    stat_cells = re.findall(r"^\s*(\d+)\s+[\d.E+-]*\s*cells$", stat, re.MULTILINE)
    unit = summary["time_unit"]
    failing = [row for row in endpoints if row[0] < 0]

    # TIMING
    print(f"slow corner: WNS {summary['wns']:.1f} {unit}, TNS {summary['tns']:.1f} {unit}, "
          f"{len(failing)} failing endpoints")
    if summary["wns"] < 0 and not failing:
        fail("negative slack but no failing endpoint listed")
    print(f"hold before clock tree synthesis: WNS {summary['hold_wns']:.1f} {unit}")

    def label(name):
        return unit_of(name) or "port"

    print()
    print(f"Worst {min(WORST_PATHS, len(endpoints))} endpoints within a tenth of the period")
    print(f"{'slack':>9}  {'start unit':<12} {'end unit':<12} start -> end")
    for slack, start, end in sorted(endpoints)[:WORST_PATHS]:
        print(f"{slack:9.1f}  {label(start):<12} {label(end):<12} {start} -> {end}")

    pairs = collections.defaultdict(lambda: [0, 0.0, 0.0])
    for slack, start, end in failing:
        entry = pairs[(label(start), label(end))]
        entry[0] += 1
        entry[1] = min(entry[1], slack)
        entry[2] += slack
    if pairs:
        print()
        print("Failing endpoints by start and end unit")
        print(f"{'start unit':<12} {'end unit':<12} {'ends':>6} {'worst':>9} {'total':>11}")
        for (start, end), (count, worst, total) in sorted(pairs.items(), key=lambda kv: kv[1][1]):
            print(f"{start:<12} {end:<12} {count:6d} {worst:9.1f} {total:11.1f}")

    ends = collections.defaultdict(lambda: [0, float("inf"), 0.0])
    for pin, slack in slacks:
        entry = ends[label(pin)]
        entry[0] += 1
        entry[1] = min(entry[1], slack)
        entry[2] += min(slack, 0.0)
    print()
    print("Register data pins by unit")
    print(f"{'unit':<12} {'pins':>8} {'worst':>9} {'total neg':>11}")
    for name, (count, worst, total) in sorted(ends.items(), key=lambda kv: kv[1][1]):
        print(f"{name:<12} {count:8d} {worst:9.1f} {total:11.1f}")

    # CELLS
    units = collections.defaultdict(lambda: [0, 0, 0.0])
    for instance, cell, area in cells:
        entry = units[unit_of(instance) or "lm_top glue"]
        entry[0] += 1
        entry[1] += "DFF" in cell
        entry[2] += area
    print()
    print("Cells, flops and area by unit")
    print(f"{'unit':<12} {'cells':>8} {'flops':>7} {'area um2':>11} {'budget':>8}")
    for name, (count, flops, area) in sorted(units.items(), key=lambda kv: -kv[1][2]):
        budget = BUDGET_UNITS.get(name)
        budget_text = f"{budget:8d}" if budget else ""
        print(f"{name:<12} {count:8d} {flops:7d} {area:11.1f} {budget_text}")
    total_cells = sum(entry[0] for entry in units.values())
    total_flops = sum(entry[1] for entry in units.values())
    total_area = sum(entry[2] for entry in units.values())
    print(f"{'total':<12} {total_cells:8d} {total_flops:7d} {total_area:11.1f} {BUDGET_TOTAL:8d}")
    if stat_cells:
        print(f"(yosys stat of the top module: {stat_cells[-1]} cells)")
    if total_flops == 0:
        fail("no flop cells found in cells.tsv")
    print(f"flops {total_flops} against {FLOPS_BEFORE} before the guardband, meter and area changes")

    # BUDGET
    over = []
    if total_cells > BUDGET_TOTAL:
        over.append(f"total {total_cells} cells over {BUDGET_TOTAL}")
    for name, budget in BUDGET_UNITS.items():
        if name not in units:
            fail(f"no cells of {name} found")
        if units[name][0] > budget:
            over.append(f"{name} {units[name][0]} cells over {budget}")
    if summary["wns"] < 0:
        over.append(f"negative slack {summary['wns']:.1f} {unit}")
    if over:
        print()
        for line in over:
            print(f"synth budget: {line}")
        sys.exit(1)
    print("synth budget met")


if __name__ == "__main__":
    main()
