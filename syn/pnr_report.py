#!/usr/bin/env python3

import argparse
import collections
import json
import pathlib
import re
import sys

WORST_PATHS = 10
LEAD_CORNER = "WC"
NO_PATH = 1e9
SUMMARY_KEYS = ("setup_wns", "setup_tns", "hold_wns", "hold_tns", "recovery_wns", "removal_wns",
                "gate_setup_wns", "gate_hold_wns", "register_pins", "async_pins", "gate_cells",
                "sync_cells")


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} is missing")
    text = path.read_text()
    if not text.strip():
        fail(f"{path} is empty")
    return text


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError:
        fail(f"{path} does not parse as json")
    values = {}
    for key in keys:
        if key not in metrics:
            fail(f"{path}: no {key}")
        try:
            values[key] = float(metrics[key])
        except (TypeError, ValueError):
            fail(f"{path}: {key} is not a number")
    return values


def unit_of(name):
    """Name the lm_top unit that holds a pin, from its first hierarchy level."""
    if "/" not in name:
        return "port"
    first = name.split("/", 1)[0].lstrip("\\")
    instance = first.split(".", 1)[0]
    match = re.fullmatch(r"u_(\w+)", instance)
    if match:
        return "lm_" + match.group(1)
    return "lm_top glue"


def read_summary(path, top, gated):
    summary = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(\w+) (\S+)", line.strip())
        if not match:
            fail(f"{path}: cannot parse '{line}'")
        summary[match.group(1)] = match.group(2)
    for key in SUMMARY_KEYS:
        if key not in summary:
            fail(f"{path}: no {key} line")
    figures = {}
    for key in SUMMARY_KEYS:
        if summary[key] == "none":
            figures[key] = None
            continue
        try:
            figures[key] = float(summary[key])
        except ValueError:
            fail(f"{path}: {key} '{summary[key]}' is not a number")
    if figures["register_pins"] == 0 or figures["async_pins"] == 0:
        fail(f"{path}: no register or no asynchronous pins were found")
    for key in ("setup_wns", "hold_wns"):
        if figures[key] is None or abs(figures[key]) >= NO_PATH:
            fail(f"{path}: {key} has no timed path")
    if top == "lm_top" and figures["sync_cells"] == 0:
        fail(f"{path}: no reset synchronizer cells were found")

    # A unit without a clock gate in its RTL has no enable check, and one
    # with a clock gate must show the gate cells and their timed enables.
    checks = ["recovery_wns", "removal_wns"]
    if gated:
        if figures["gate_cells"] == 0:
            fail(f"{path}: no clock-gate cells were found in {top}")
        checks += ["gate_setup_wns", "gate_hold_wns"]
    elif figures["gate_cells"] != 0:
        fail(f"{path}: {top} has clock-gate cells its RTL does not place")
    for key in checks:
        if figures[key] is None:
            fail(f"{path}: {key} has no timed path")
    return figures


def read_endpoints(path):
    lines = read_text(path).splitlines()
    if lines[0].split("\t") != ["check", "slack", "start", "end"]:
        fail(f"{path}: header is not check slack start end")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != 4 or fields[0] not in ("setup", "hold"):
            fail(f"{path}:{number}: cannot parse '{line}'")
        try:
            rows.append((fields[0], float(fields[1]), fields[2], fields[3]))
        except ValueError:
            fail(f"{path}:{number}: slack is not a number")
    return rows


def read_power(path):
    """Total power of the report_power table, in watts."""
    match = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", read_text(path), re.MULTILINE)
    if not match:
        fail(f"{path}: no Total line")
    try:
        return float(match.group(4))
    except ValueError:
        fail(f"{path}: the total power is not a number")


def read_gate_leads(path):
    """Clock gates reached from a unit-to-unit input, with their lead over the unit's flops."""
    lines = read_text(path).splitlines()
    if lines[0].split("\t") != ["gate", "allowance", "gate_clock", "flop_clock", "slack"]:
        fail(f"{path}: header is not gate allowance gate_clock flop_clock slack")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != 5:
            fail(f"{path}:{number}: cannot parse '{line}'")
        try:
            allowance, gate_clock, flop_clock, slack = (float(field) for field in fields[1:])
        except ValueError:
            fail(f"{path}:{number}: a clock arrival, allowance or slack is not a number")
        lead = flop_clock - gate_clock
        rows.append({"gate": fields[0], "allowance": allowance, "gate_clock": gate_clock,
                     "flop_clock": flop_clock, "lead": lead,
                     "slack": slack - max(0.0, lead - allowance)})
    return rows


def read_routing(sta_dir):
    """Drivers of nets with loads but no extracted network, and of networks that miss a load."""
    text = read_text(sta_dir / "annotation.rpt")
    counts = {}
    for kind, pattern in (("none", r"^Found (\d+) unannotated drivers\.$"),
                          ("partial", r"^Found (\d+) partially unannotated drivers\.$")):
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            fail(f"{sta_dir}/annotation.rpt: no count of {kind} annotated drivers")
        counts[kind] = int(match.group(1))
    path = sta_dir / "drivers.tsv"
    lines = read_text(path).splitlines()
    if lines[0].split("\t") != ["driver", "annotation", "loads"]:
        fail(f"{path}: header is not driver annotation loads")
    listed = collections.Counter()
    unrouted, opens = [], []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != 3 or fields[1] not in counts:
            fail(f"{path}:{number}: cannot parse '{line}'")
        try:
            loads = int(fields[2])
        except ValueError:
            fail(f"{path}:{number}: the load count is not a number")
        if loads < 0:
            fail(f"{path}:{number}: {fields[0]} is not in the netlist")
        listed[fields[1]] += 1
        if fields[1] == "partial":
            opens.append(fields[0])
        elif loads > 0:
            unrouted.append(fields[0])
    for kind, count in counts.items():
        if listed[kind] != count:
            fail(f"{path}: {listed[kind]} {kind} annotated drivers listed, the report counts "
                 f"{count}")
    return {"unrouted": unrouted, "open": opens}


def read_route_log(path):
    """Violations the detailed router counted after its last iteration."""
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$", read_text(path),
                        re.MULTILINE)
    if not counts:
        fail(f"{path}: no violation count of the detailed router")
    return int(counts[-1])


def read_drc(path):
    """Violations listed in the detailed router's DRC report, which is empty when clean."""
    if not path.is_file():
        fail(f"{path} is missing")
    return len(re.findall(r"^\s*violation type:", path.read_text(), re.MULTILINE))


def unit_figures(pnr_dir, top, stage, corners, gated, unit):
    """Every figure of one layout, checked, with its failing endpoints."""
    logs = pnr_dir / f"flow/logs/asap7/{top}/base"
    reports = pnr_dir / f"flow/reports/asap7/{top}/base"
    figures = {"top": top, "stage": stage, "corners": {}}

    # LAYOUT
    # Only the routed result has DRC figures. A stage before it is timed with
    # estimated parasitics, and its timing is all that is reported.
    if stage == "final":
        sta_root = pnr_dir
        route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        final = read_metrics(logs / "6_report.json", [
            "finish__design__instance__count", "finish__design__instance__area",
            "finish__design__instance__utilization", "finish__design__core__area"])
        drc_errors = int(route["detailedroute__route__drc_errors"])
        drc_listed = read_drc(reports / "5_route_drc.rpt")
        drc_logged = read_route_log(logs / "5_2_route.log")
        if not drc_listed == drc_logged == drc_errors:
            fail(f"{top}: the DRC report lists {drc_listed} violations, the router's log "
                 f"{drc_logged} and the route metrics {drc_errors}")
        figures.update(drc=drc_errors, cells=int(final["finish__design__instance__count"]),
                       cell_area=final["finish__design__instance__area"],
                       core_area=final["finish__design__core__area"],
                       utilization=100 * final["finish__design__instance__utilization"])
        if (pnr_dir / "flow_time.txt").is_file():
            figures["flow_time"] = read_text(pnr_dir / "flow_time.txt").strip()
    else:
        sta_root = pnr_dir / f"stage_{stage}"

    # TIMING AND POWER
    for corner in corners:
        sta = sta_root / f"sta_{corner}"
        summary = read_summary(sta / "summary.rpt", top, gated)
        summary["power"] = read_power(sta / "power.rpt")
        summary["failing"] = read_endpoints(sta / "endpoints.tsv")
        for check, key in (("setup", "setup_wns"), ("hold", "hold_wns")):
            listed = any(row[0] == check for row in summary["failing"])
            if (summary[key] < 0) != listed:
                fail(f"{top} {corner}: {check} WNS {summary[key]} does not match the failing "
                     f"endpoints listed")
        if stage == "final":
            summary.update(read_routing(sta))
        figures["corners"][corner] = summary

    # GATE LEADS
    # The constraints take a fixed lead off the paths from unit inputs to
    # clock-gate enables. Where the routed tree clocks a gate earlier than
    # that before the unit's latest flop, the rest comes off the slack.
    if stage == "final" and unit and LEAD_CORNER in corners:
        figures["leads"] = read_gate_leads(sta_root / f"sta_{LEAD_CORNER}" / "gate_leads.tsv")
    return figures


TIMING_KEYS = ("setup_wns", "setup_tns", "hold_wns", "hold_tns", "recovery_wns", "removal_wns",
               "gate_setup_wns", "gate_hold_wns")
TIMING_NAMES = ("setup WNS", "setup TNS", "hold WNS", "hold TNS", "recovery", "removal",
                "ICG setup", "ICG hold")


def slack_text(value):
    return f"{'-':>11}" if value is None else f"{value:11.1f}"


def print_leads(figures):
    top = figures["top"]
    leads = figures["leads"]
    if not leads:
        print(f"{top}: no clock gate is reached from a unit-to-unit input")
        return
    print(f"{top}: {LEAD_CORNER} clock gates reached from unit-to-unit inputs, lead over the "
          "latest flop clock and setup slack with the lead beyond the allowance taken off (ps)")
    for row in sorted(leads, key=lambda row: row["slack"]):
        print(f"  {row['lead']:7.1f} of {row['allowance']:.0f}  slack {row['slack']:7.1f}  "
              f"{row['gate']} (gate {row['gate_clock']:.1f}, flops up to {row['flop_clock']:.1f})")


def late_gates(figures):
    return [row for row in figures.get("leads", []) if row["slack"] < 0]


SLACK_CHECKS = (("setup_wns", "setup"), ("hold_wns", "hold"), ("recovery_wns", "recovery"),
                ("removal_wns", "removal"), ("gate_setup_wns", "ICG setup"),
                ("gate_hold_wns", "ICG hold"))


def missed_targets(figures):
    """Every target of one layout that it misses: slack, DRC, routing and gate leads."""
    missed = []
    for corner, summary in figures["corners"].items():
        for key, name in SLACK_CHECKS:
            if summary[key] is not None and summary[key] < 0:
                missed.append(f"{corner} {name} {summary[key]:.1f} ps")
        if summary.get("unrouted"):
            missed.append(f"{corner} {len(summary['unrouted'])} unrouted nets")
        if summary.get("open"):
            missed.append(f"{corner} {len(summary['open'])} open nets")
    if figures.get("drc"):
        missed.append(f"{figures['drc']} DRC violations")
    if late_gates(figures):
        missed.append(f"clock-gate enable late at {LEAD_CORNER}")
    return missed


def print_unit(figures, unit):
    top = figures["top"]
    if figures["stage"] == "final":
        print(f"{top}: DRC violations after routing: {figures['drc']}")
        print(f"{top}: cells {figures['cells']}, cell area {figures['cell_area']:.1f} um2, "
              f"core area {figures['core_area']:.1f} um2, "
              f"utilization {figures['utilization']:.1f}%")
        if "flow_time" in figures:
            print(f"{top}: {figures['flow_time']}")
    else:
        print(f"{top}: stage {figures['stage']}, not routed, "
              "parasitics estimated from the placement or global route")
    print()
    print(f"{'corner':<7}" + "".join(f"{name:>11}" for name in TIMING_NAMES) + f"{'power W':>12}")
    for corner, summary in figures["corners"].items():
        print(f"{corner:<7}" + "".join(slack_text(summary[key]) for key in TIMING_KEYS)
              + f"{summary['power']:12.3e}")
    print("(slacks in ps, worst over the checks named, ICG the clock-gate enable pins, "
          "- where the unit has no clock gate)")
    if "leads" in figures:
        print()
        print_leads(figures)

    # ROUTING
    if figures["stage"] == "final":
        print()
        for corner, summary in figures["corners"].items():
            print(f"{top} {corner}: extracted networks, {len(summary['unrouted'])} nets with "
                  f"loads and no network (unrouted), {len(summary['open'])} networks that miss "
                  "a load (open)")
            for kind in ("unrouted", "open"):
                for driver in summary[kind][:WORST_PATHS]:
                    print(f"  {kind:<9}{driver}")

    # FAILING ENDPOINTS
    for corner, summary in figures["corners"].items():
        rows = summary["failing"]
        if not rows:
            continue
        print()
        if not unit:
            pairs = collections.defaultdict(lambda: [0, 0.0, 0.0])
            for check, slack, start, end in rows:
                entry = pairs[(check, unit_of(start), unit_of(end))]
                entry[0] += 1
                entry[1] = min(entry[1], slack)
                entry[2] += slack
            print(f"{corner}: failing endpoints by check, start and end unit")
            print(f"{'check':<6} {'start unit':<12} {'end unit':<12} {'ends':>6} {'worst':>10} "
                  f"{'total':>13}")
            for (check, start, end), (count, worst, total) in sorted(pairs.items(),
                                                                     key=lambda kv: kv[1][1]):
                print(f"{check:<6} {start:<12} {end:<12} {count:6d} {worst:10.1f} {total:13.1f}")
        counts = collections.Counter(check for check, _, _, _ in rows)
        print(f"{top} {corner}: {counts['setup']} setup and {counts['hold']} hold endpoints "
              f"failing, worst {min(WORST_PATHS, len(rows))}")
        for check, slack, start, end in sorted(rows, key=lambda row: row[1])[:WORST_PATHS]:
            print(f"{check:<6} {slack:9.1f}  {start} -> {end}")


def summary(size_dir, units, gated_units, corners):
    """One line per unit and corner over every unit laid out at a size point."""
    print(f"{'unit':<10} {'corner':<6}" + "".join(f"{name:>11}" for name in TIMING_NAMES)
          + f"{'power W':>11}{'DRC':>6}{'cells':>8}{'core um2':>10}{'util %':>8}")
    missing = []
    missed_units = []
    totals = {"cells": 0, "core_area": 0.0, "drc": 0, "unrouted": 0, "open": 0}
    worst = {key: None for key in TIMING_KEYS}
    power = collections.Counter()
    leads = {}
    for unit in units:
        unit_dir = size_dir / unit
        if not (unit_dir / f"flow/logs/asap7/{unit}/base/6_report.json").is_file():
            missing.append(unit)
            print(f"{unit:<10} not routed")
            continue
        figures = unit_figures(unit_dir, unit, "final", corners, unit in gated_units, True)
        missed_units += [f"{unit} {target}" for target in missed_targets(figures)]
        leads[unit] = figures.get("leads")
        totals["cells"] += figures["cells"]
        totals["core_area"] += figures["core_area"]
        totals["drc"] += figures["drc"]
        for kind in ("unrouted", "open"):
            totals[kind] += max(len(corner[kind]) for corner in figures["corners"].values())
        for corner, corner_figures in figures["corners"].items():
            print(f"{unit:<10} {corner:<6}" +
                  "".join(slack_text(corner_figures[key]) for key in TIMING_KEYS) +
                  f"{corner_figures['power']:11.3e}{figures['drc']:6d}{figures['cells']:8d}"
                  f"{figures['core_area']:10.1f}{figures['utilization']:8.1f}")
            power[corner] += corner_figures["power"]
            for key in TIMING_KEYS:
                value = corner_figures[key]
                if value is None:
                    continue
                if key.endswith("_tns"):
                    worst[key] = (worst[key] or 0.0) + value
                elif worst[key] is None or value < worst[key]:
                    worst[key] = value
    print()
    print(f"{LEAD_CORNER} clock gates reached from unit-to-unit inputs (ps)")
    print(f"{'unit':<10} {'gates':>6} {'lead':>8} {'allowed':>8} {'slack':>8}")
    for unit, rows in leads.items():
        if not rows:
            print(f"{unit:<10} {0:6d}")
            continue
        largest = max(rows, key=lambda row: row["lead"])
        least = min(row["slack"] for row in rows)
        print(f"{unit:<10} {len(rows):6d} {largest['lead']:8.1f} {largest['allowance']:8.0f} "
              f"{least:8.1f}")
    print()
    routed = len(units) - len(missing)
    print(f"units routed: {routed} of {len(units)}, cells {totals['cells']}, "
          f"core area {totals['core_area']:.1f} um2, DRC violations {totals['drc']}, "
          f"unrouted nets {totals['unrouted']}, open nets {totals['open']}")
    print("worst over the units and corners (TNS summed): " +
          ", ".join(f"{name} {slack_text(worst[key]).strip()}"
                    for name, key in zip(TIMING_NAMES, TIMING_KEYS)))
    print("power summed over the units: " +
          ", ".join(f"{corner} {power[corner]:.3e} W" for corner in corners))
    # Every missed target is listed before the summary fails, missing units
    # included, so one run tells all that is left.
    missed = ([f"no routed result for {' '.join(missing)}"] if missing else []) + missed_units
    if missed:
        fail("targets missed: " + ", ".join(missed))
    print("pnr summary: every unit routed with no unrouted or open net, no DRC violation, "
          "no negative slack and no clock-gate enable late")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", default="lm_top")
    parser.add_argument("--unit", action="store_true", help="the layout is one unit of lm_top")
    parser.add_argument("--gated", action="store_true", help="the RTL holds a clock gate")
    parser.add_argument("--summary", action="store_true",
                        help="PNR_DIR is a size folder and the units follow it")
    parser.add_argument("--gated-units", default="")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("pnr_dir")
    parser.add_argument("rest", nargs="+")
    args = parser.parse_args()
    if args.summary:
        summary(pathlib.Path(args.pnr_dir), args.rest, args.gated_units.split(),
                args.corners.split())
        return
    if len(args.rest) < 2:
        fail("usage: pnr_report.py [--top NAME] [--unit] [--gated] PNR_DIR STAGE CORNER...")
    stage, corners = args.rest[0], args.rest[1:]
    figures = unit_figures(pathlib.Path(args.pnr_dir), args.top, stage, corners, args.gated,
                           args.unit)
    print_unit(figures, args.unit)
    print()
    missed = missed_targets(figures)
    if missed:
        fail(f"{args.top} {stage}: targets missed: " + ", ".join(missed))
    checks = "no unrouted or open net, no DRC violation, " if stage == "final" else ""
    print(f"pnr report: {args.top} {stage} has {checks}no negative setup, hold, recovery or "
          f"removal slack at {' or '.join(corners)} and no clock-gate enable late")


if __name__ == "__main__":
    main()
