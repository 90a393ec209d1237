#!/usr/bin/env python3

import argparse
import csv
import json
import pathlib
import re
import sys

PICOSECONDS = 1e12
HOLD_BUFFER = re.compile(r"(^|/)hold[0-9]+$")


def fail(message):
    print(f"port hold: {message}")
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def read_paths(path):
    """Worst path to every endpoint, from the json of report_checks."""
    text = read_text(path)
    if not text.strip():
        return []
    try:
        checks = json.loads(text)["checks"]
    except (json.JSONDecodeError, KeyError):
        fail(f"{path} does not parse as a path report")
    paths = []
    for check in checks:
        instances = {point["instance"] for point in check["source_path"] if point["instance"]}
        # An output port has no capture flop, and its pin name has no slash.
        clock_path = check.get("target_clock_path") or []
        captured = clock_path and "/" in check["endpoint"]
        paths.append({
            "slack": check["slack"] * PICOSECONDS,
            "end": check["endpoint"],
            "clock_gate": check["source_path"][-1]["cell"].startswith("ICG"),
            "clock_arrival": clock_path[-1]["arrival"] * PICOSECONDS if captured else None,
            "hold_buffers": sum(1 for name in instances if HOLD_BUFFER.search(name)),
        })
    return paths


def read_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def corner_figures(sta_dir, allowance):
    hold = read_paths(sta_dir / "hold_paths.json")
    setup = read_paths(sta_dir / "setup_paths.json")
    if not hold:
        fail(f"{sta_dir}: no hold path from the port")
    if not setup:
        fail(f"{sta_dir}: no setup path from the port")
    captured = [path for path in hold if path["clock_arrival"] is not None]
    flops = [path for path in captured if not path["clock_gate"]]
    gates = [path for path in captured if path["clock_gate"]]
    fanout = read_table(sta_dir / "fanout.tsv")
    cells = read_table(sta_dir / "cells.tsv")

    # The outside launch flop is assumed to see its clock edge the allowance
    # late. With its edge at the same time as our capture flop's instead,
    # each hold slack moves by the capture clock arrival less the allowance.
    return {
        "hold_ends": len(hold),
        "hold_wns": min(path["slack"] for path in hold),
        "setup_wns": min(path["slack"] for path in setup),
        "arrival_min": min((path["clock_arrival"] for path in flops), default=None),
        "arrival_max": max((path["clock_arrival"] for path in flops), default=None),
        "gate_arrival": min((path["clock_arrival"] for path in gates), default=None),
        "zero_skew_wns": min((path["slack"] - allowance + path["clock_arrival"]
                              for path in captured), default=None),
        "path_hold_buffers": max(path["hold_buffers"] for path in hold),
        "fanout_cells": len(fanout),
        "fanout_buffers": sum(1 for row in fanout if row["buffer"] == "1"),
        "fanout_hold_buffers": sum(1 for row in fanout if HOLD_BUFFER.search(row["cell"])),
        "design_hold_buffers": sum(1 for row in cells if HOLD_BUFFER.search(row["cell"])),
        "worst_hold_end": min(hold, key=lambda path: path["slack"])["end"],
    }


def number(value):
    return "-" if value is None else f"{value:.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--port", required=True)
    parser.add_argument("--fast-corner", default="BC")
    parser.add_argument("out_dir", help="folder with one sta_<corner> folder per corner")
    parser.add_argument("corners", nargs="+")
    args = parser.parse_args()
    out_dir = pathlib.Path(args.out_dir)

    allowances = set()
    figures = {}
    for corner in args.corners:
        sta_dir = out_dir / f"sta_{corner}"
        settings = dict(line.split(None, 1) for line in read_text(sta_dir / "allowance.txt")
                        .splitlines() if line.strip())
        if settings.get("port") != args.port:
            fail(f"{sta_dir} holds the paths of {settings.get('port')}, not {args.port}")
        try:
            allowance = float(settings["allowance"])
            unit_arrival = (None if settings["unit_arrival"] == "none"
                            else float(settings["unit_arrival"]))
        except (KeyError, ValueError):
            fail(f"{sta_dir}/allowance.txt: no allowance or unit clock arrival as a number")
        allowances.add(allowance)
        figures[corner] = corner_figures(sta_dir, allowance)
        figures[corner]["unit_arrival"] = unit_arrival
    if len(allowances) != 1:
        fail("the corners were timed with different allowances")
    allowance = allowances.pop()
    if args.fast_corner not in figures:
        fail(f"the fast corner {args.fast_corner} was not timed")

    # REPORT
    print(f"{args.top}: paths from {args.port}, routed netlist with extracted parasitics, "
          f"clock-latency allowance {allowance:.1f} ps")
    names = ("corner", "ends", "hold WNS", "setup WNS", "flop min", "flop max", "unit min", "ICG",
             "zero skew", "hold buffers")
    print(f"{names[0]:<7}" + "".join(f"{name:>11}" for name in names[1:-1]) + f"{names[-1]:>14}")
    for corner, values in figures.items():
        print(f"{corner:<7}{values['hold_ends']:11d}{values['hold_wns']:11.1f}"
              f"{values['setup_wns']:11.1f}{number(values['arrival_min']):>11}"
              f"{number(values['arrival_max']):>11}{number(values['unit_arrival']):>11}"
              f"{number(values['gate_arrival']):>11}{number(values['zero_skew_wns']):>11}"
              f"{values['fanout_hold_buffers']:14d}")
    print("(slacks in ps, flop min and max the capture clock arrivals at the port's flops, unit "
          "min the earliest at any flop of the unit and ICG the earliest at a clock-gate enable "
          "in ps, zero skew the worst hold slack with the outside flop clocked with the capture "
          "flop instead of the allowance late, hold buffers those in the port's fan-out)")
    for corner, values in figures.items():
        print(f"{corner}: worst hold endpoint {values['worst_hold_end']}, at most "
              f"{values['path_hold_buffers']} hold buffers on one worst path, "
              f"{values['fanout_buffers']} buffers among {values['fanout_cells']} cells of the "
              f"fan-out, hold buffers in {args.top}: {values['design_hold_buffers']}")

    # CHECKS
    # The allowance holds when every path from the port meets hold and setup
    # at every corner, and when it is no larger than the insertion delay of
    # the port's capture flops at the fast corner, where hold binds, as the
    # constraints state. A clock gate sits near the root of the tree, so its
    # enable is left out of the insertion delay and is covered by the
    # zero-skew figure instead.
    missed = []
    for corner, values in figures.items():
        if values["hold_wns"] < 0:
            missed.append(f"hold at {corner} ({values['hold_wns']:.1f} ps)")
        if values["setup_wns"] < 0:
            missed.append(f"setup at {corner} ({values['setup_wns']:.1f} ps)")
    fast_arrival = figures[args.fast_corner]["arrival_min"]
    if fast_arrival is None:
        missed.append(f"no flop captures {args.port}, so there is no insertion delay to compare")
    elif fast_arrival < allowance:
        missed.append(f"insertion delay {fast_arrival:.1f} ps at {args.fast_corner} below the "
                      f"allowance")
    if missed:
        fail(f"allowance on {args.port} not confirmed: " + ", ".join(missed))
    print(f"port hold: allowance on {args.port} confirmed, every path meets hold and setup at "
          f"{' and '.join(figures)}, and the earliest capture flop at {args.fast_corner} "
          f"is clocked {fast_arrival:.1f} ps after the edge")

if __name__ == "__main__":
    main()
