#!/usr/bin/env python3

import collections
import json
import pathlib
import re
import sys

WORST_PATHS = 10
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


def read_summary(path):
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
    if figures["gate_cells"] == 0 or figures["sync_cells"] == 0:
        fail(f"{path}: no clock-gate cells or no reset synchronizer cells were found")
    for key in ("recovery_wns", "removal_wns", "gate_setup_wns", "gate_hold_wns"):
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


def read_drc(path):
    """Violations listed in the detailed router's DRC report, which is empty when clean."""
    if not path.is_file():
        fail(f"{path} is missing")
    return len(re.findall(r"^\s*violation type:", path.read_text(), re.MULTILINE))


def main():
    if len(sys.argv) < 4:
        fail("usage: pnr_report.py PNR_DIR STAGE CORNER...")
    pnr_dir = pathlib.Path(sys.argv[1])
    stage = sys.argv[2]
    corners = sys.argv[3:]
    flow = pnr_dir / "flow"
    logs = flow / "logs/asap7/lm_top/base"
    reports = flow / "reports/asap7/lm_top/base"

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
        if drc_listed != drc_errors:
            fail(f"the DRC report lists {drc_listed} violations, the route metrics {drc_errors}")
        print(f"DRC violations after routing: {drc_errors}")
        print(f"cells {int(final['finish__design__instance__count'])}, "
              f"cell area {final['finish__design__instance__area']:.1f} um2, "
              f"core area {final['finish__design__core__area']:.1f} um2, "
              f"utilization {100 * final['finish__design__instance__utilization']:.1f}%")
        if (pnr_dir / "flow_time.txt").is_file():
            print(read_text(pnr_dir / "flow_time.txt").strip())
    else:
        sta_root = pnr_dir / f"stage_{stage}"
        print(f"stage {stage}, not routed, parasitics estimated from the placement or global route")

    # TIMING AND POWER
    print()
    columns = ("setup WNS", "setup TNS", "hold WNS", "hold TNS", "recovery", "removal",
               "ICG setup", "ICG hold")
    print(f"{'corner':<7}" + "".join(f"{name:>13}" for name in columns) + f"{'power W':>12}")
    failing = {}
    for corner in corners:
        sta = sta_root / f"sta_{corner}"
        summary = read_summary(sta / "summary.rpt")
        power = read_power(sta / "power.rpt")
        failing[corner] = read_endpoints(sta / "endpoints.tsv")
        keys = ("setup_wns", "setup_tns", "hold_wns", "hold_tns", "recovery_wns", "removal_wns",
                "gate_setup_wns", "gate_hold_wns")
        print(f"{corner:<7}" + "".join(f"{summary[key]:13.1f}" for key in keys) + f"{power:12.3e}")
        negative = min(summary["setup_wns"], summary["hold_wns"]) < 0
        if negative and not failing[corner]:
            fail(f"{corner}: negative slack but no failing endpoint listed")
    print("(slacks in ps, worst over the checks named, ICG the clock-gate enable pins)")

    # FAILING ENDPOINTS
    for corner in corners:
        rows = failing[corner]
        if not rows:
            continue
        pairs = collections.defaultdict(lambda: [0, 0.0, 0.0])
        for check, slack, start, end in rows:
            entry = pairs[(check, unit_of(start), unit_of(end))]
            entry[0] += 1
            entry[1] = min(entry[1], slack)
            entry[2] += slack
        print()
        print(f"{corner}: failing endpoints by check, start and end unit")
        print(f"{'check':<6} {'start unit':<12} {'end unit':<12} {'ends':>6} {'worst':>10} {'total':>13}")
        for (check, start, end), (count, worst, total) in sorted(pairs.items(),
                                                                 key=lambda kv: kv[1][1]):
            print(f"{check:<6} {start:<12} {end:<12} {count:6d} {worst:10.1f} {total:13.1f}")
        print(f"{corner}: worst {min(WORST_PATHS, len(rows))} endpoints")
        for check, slack, start, end in sorted(rows, key=lambda row: row[1])[:WORST_PATHS]:
            print(f"{check:<6} {slack:9.1f}  {start} -> {end}")


if __name__ == "__main__":
    main()
