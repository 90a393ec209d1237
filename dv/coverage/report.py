"""Merge the coverage data of make coverage and report it against the target."""

import argparse
import collections
import glob
import pathlib
import re
import subprocess
import sys

RTL_GLOB = "rtl/*/*.sv"
CHECKER_RE = re.compile(r"_chk\.sv$|_bind\.sv$")


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--no-rtl", default="")
    parser.add_argument("--tests", required=True)
    return parser.parse_args()


def read_list(path):
    names = set()
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line)
    return names


# TEST RESULTS AND DATA FILES
def check_runs(args, errors):
    tests = args.tests.split()
    if not tests:
        errors.append("no tests were listed")
    known = read_list(args.known) if pathlib.Path(args.known).exists() else set()
    no_rtl = set(args.no_rtl.split())
    passed, known_failed = 0, []
    data_files = []
    for name in tests:
        res = pathlib.Path(args.results) / f"{name}.res"
        if not res.exists():
            errors.append(f"no result for {name} (build or run did not finish)")
            continue
        verdict = res.read_text().strip()
        if verdict == "PASS":
            passed += 1
        elif name in known:
            known_failed.append(name)
        else:
            errors.append(f"{name} failed on its coverage build")
        if name in no_rtl:
            continue
        files = sorted(glob.glob(f"{args.data}/{name}.dat") + glob.glob(f"{args.data}/{name}.dat.*"))
        if not files:
            errors.append(f"{name} wrote no coverage data")
        data_files += files
    print(f"coverage runs: {len(tests)} tests, {passed} passed, "
          f"{len(known_failed)} known failing (data counted), {len(no_rtl & set(tests))} without RTL")
    for name in known_failed:
        print(f"  known failing: {name}")
    return data_files


# MERGE
def merge(files, out, errors):
    merged = out / "merged.dat"
    if not files:
        errors.append("no coverage data to merge")
        return None
    cmd = ["verilator_coverage", "--write", str(merged)] + files
    if subprocess.run(cmd, stdout=subprocess.DEVNULL).returncode != 0:
        errors.append("verilator_coverage could not merge the data")
        return None
    cmd = ["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)]
    if subprocess.run(cmd, stdout=subprocess.DEVNULL).returncode != 0:
        errors.append("verilator_coverage could not write the info file")
    return merged


def parse_points(path, errors):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            errors.append(f"{path}:{line_number}: unparsed coverage line")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span(point):
    text = point.get("S", "") or point.get("l", "")
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


# WAIVERS
# Each line is FILE:FIRST[-LAST] | TEXT | REASON, or cover:NAME | - | REASON.
# TEXT must occur on line FIRST, so a waiver that no longer points at its
# code stops the run instead of hiding another line.
def read_waivers(path, errors):
    waivers = []
    if not pathlib.Path(path).exists():
        errors.append(f"waiver file {path} is missing")
        return waivers
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 3 or not parts[2]:
            errors.append(f"{path}:{number}: needs FILE:LINES | TEXT | REASON")
            continue
        where, text, reason = parts
        if where.startswith("cover:"):
            waivers.append({"cover": where[6:], "reason": reason, "used": False, "at": number})
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?$", where)
        if not match:
            errors.append(f"{path}:{number}: cannot read {where}")
            continue
        file, first = match.group(1), int(match.group(2))
        last = int(match.group(3) or first)
        try:
            source = pathlib.Path(file).read_text().splitlines()
        except OSError:
            errors.append(f"{path}:{number}: {file} does not exist")
            continue
        if first > len(source) or text not in source[first - 1]:
            errors.append(f"{path}:{number}: '{text}' is not on {file}:{first}, the waiver is stale")
            continue
        waivers.append({"file": file, "lines": set(range(first, last + 1)), "reason": reason,
                        "used": False, "at": number})
    return waivers


def waived(waivers, file, lines):
    for waiver in waivers:
        if waiver.get("file") == file and lines & waiver["lines"]:
            waiver["used"] = True
            return True
    return False


def unit_of(file):
    return file.split("/")[1]


def ranges(numbers):
    out = []
    for n in sorted(numbers):
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return out


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    args = parse_args()
    errors = []
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    files = check_runs(args, errors)
    merged = merge(files, out, errors)
    points = parse_points(merged, errors) if merged else []
    waivers = read_waivers(args.waivers, errors)

    product = sorted(f for f in glob.glob(RTL_GLOB) if not CHECKER_RE.search(f))
    product_set = set(product)

    # LINES AND BRANCHES
    # A source line is hit when any line point spanning it was hit in any
    # instance. A branch is one arm of an if or a ?: at one source position.
    line_hits = collections.defaultdict(dict)
    branch_hits = {}
    cover_hits = {}
    for point in points:
        file = point.get("f", "")
        kind = point.get("t", "")
        if kind in ("user", "covergroup") and CHECKER_RE.search(file):
            name = point.get("h", "")
            if kind == "user":
                name = f"{pathlib.Path(file).stem}.{point.get('o', '')}"
            cover_hits[name] = cover_hits.get(name, 0) + point["count"]
            continue
        if file not in product_set:
            continue
        if kind == "line":
            for line in span(point):
                line_hits[file][line] = line_hits[file].get(line, 0) + point["count"]
        elif kind == "branch":
            key = (file, int(point["l"]), int(point.get("n", 0)), point.get("o", ""))
            branch_hits[key] = branch_hits.get(key, 0) + point["count"]

    units = collections.OrderedDict()
    missed_lines = collections.defaultdict(set)
    missed_branches = collections.defaultdict(list)
    waived_hit = []

    def tally(unit):
        return units.setdefault(unit, {"lines": 0, "lines_hit": 0, "lines_waived": 0,
                                       "branches": 0, "branches_hit": 0, "branches_waived": 0})

    for file in product:
        for line, count in line_hits.get(file, {}).items():
            row = tally(unit_of(file))
            if waived(waivers, file, {line}):
                row["lines_waived"] += 1
                if count:
                    waived_hit.append(f"{file}:{line} (line)")
                continue
            row["lines"] += 1
            if count:
                row["lines_hit"] += 1
            else:
                missed_lines[file].add(line)
    for (file, line, column, arm), count in sorted(branch_hits.items()):
        row = tally(unit_of(file))
        if waived(waivers, file, {line}):
            row["branches_waived"] += 1
            if count:
                waived_hit.append(f"{file}:{line} ({arm})")
            continue
        row["branches"] += 1
        if count:
            row["branches_hit"] += 1
        else:
            missed_branches[file].append(f"{line}:{column} {arm}")

    no_points = [f for f in product if f not in line_hits]

    # REPORT
    report = []
    report.append(f"{'unit':10} {'lines':>16} {'line %':>7} {'branches':>16} {'branch %':>8} "
                  f"{'waived':>7}")
    total = collections.Counter()
    for unit in sorted(units):
        row = units[unit]
        total.update(row)
        flag = "" if min(percent(row["lines_hit"], row["lines"]),
                         percent(row["branches_hit"], row["branches"])) >= args.target else "  below"
        report.append(f"{unit:10} {row['lines_hit']:>7}/{row['lines']:<8} "
                      f"{percent(row['lines_hit'], row['lines']):7.1f} "
                      f"{row['branches_hit']:>7}/{row['branches']:<8} "
                      f"{percent(row['branches_hit'], row['branches']):8.1f} "
                      f"{row['lines_waived'] + row['branches_waived']:>7}{flag}")
    line_total = percent(total["lines_hit"], total["lines"])
    branch_total = percent(total["branches_hit"], total["branches"])
    report.append(f"{'total':10} {total['lines_hit']:>7}/{total['lines']:<8} {line_total:7.1f} "
                  f"{total['branches_hit']:>7}/{total['branches']:<8} {branch_total:8.1f} "
                  f"{total['lines_waived'] + total['branches_waived']:>7}")

    detail = []
    detail.append("UNCOVERED LINES")
    for file in sorted(missed_lines, key=lambda f: -len(missed_lines[f])):
        text = ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges(missed_lines[file]))
        detail.append(f"{file} ({len(missed_lines[file])}): {text}")
    detail.append("")
    detail.append("UNCOVERED BRANCHES")
    for file in sorted(missed_branches, key=lambda f: -len(missed_branches[f])):
        detail.append(f"{file} ({len(missed_branches[file])}): {', '.join(missed_branches[file])}")
    detail.append("")

    # Source text of every missed line and branch, by unit
    detail.append("UNCOVERED BY UNIT")
    for unit in sorted({unit_of(f) for f in list(missed_lines) + list(missed_branches)}):
        detail.append(f"{unit}:")
        for file in sorted(f for f in set(missed_lines) | set(missed_branches) if unit_of(f) == unit):
            source = pathlib.Path(file).read_text().splitlines()
            numbers = set(missed_lines.get(file, set()))
            numbers |= {int(item.split(":", 1)[0]) for item in missed_branches.get(file, [])}
            for number in sorted(numbers):
                arms = [item.split(" ", 1)[1] for item in missed_branches.get(file, [])
                        if int(item.split(":", 1)[0]) == number]
                kind = "line" if number in missed_lines.get(file, set()) else "branch"
                note = f" [{', '.join(arms)}]" if arms else ""
                detail.append(f"  {file}:{number} {kind}{note}: {source[number - 1].strip()}")
    detail.append("")
    detail.append("PRODUCT FILES WITHOUT COVERAGE POINTS")
    detail += no_points
    detail.append("")
    detail.append("WAIVED BUT HIT")
    detail += waived_hit
    (out / "uncovered.txt").write_text("\n".join(detail) + "\n")

    # COVER POINTS
    covers = []
    cover_missed = []
    for name in sorted(cover_hits):
        count = cover_hits[name]
        note = ""
        if count == 0:
            waiver = next((w for w in waivers if w.get("cover") == name), None)
            if waiver:
                waiver["used"] = True
                note = f"  missed, waived: {waiver['reason']}"
            else:
                note = "  MISSED"
                cover_missed.append(name)
        covers.append(f"{name:60} {count:>12}{note}")

    for waiver in waivers:
        if not waiver["used"]:
            errors.append(f"{args.waivers}:{waiver['at']}: waiver matches no coverage point")

    print("\n".join(report))
    print(f"cover points: {len(cover_hits) - len(cover_missed)} of {len(cover_hits)} hit "
          f"or waived")
    print("\n".join(covers))
    print(f"uncovered lines and branches: {out / 'uncovered.txt'}")
    (out / "summary.txt").write_text("\n".join(report + [""] + covers) + "\n")

    if not cover_hits:
        errors.append("no cover points were found in the checkers")
    if line_total < args.target:
        errors.append(f"line coverage {line_total:.1f}% is below {args.target:g}%")
    if branch_total < args.target:
        errors.append(f"branch coverage {branch_total:.1f}% is below {args.target:g}%")
    for name in cover_missed:
        errors.append(f"cover point {name} was not hit")
    for error in errors:
        print(f"coverage: {error}")
    if errors:
        print("coverage FAILED")
        sys.exit(1)
    print(f"coverage passed: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"target {args.target:g}%")


if __name__ == "__main__":
    main()
