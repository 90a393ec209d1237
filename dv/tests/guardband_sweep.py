import collections
import pathlib
import sys

RESPONSES = ("product", "edge1", "edge0")


def fields(line):
    words = line.split()
    return dict(zip(words[1::2], words[2::2]))


def span(values, scale=1.0, digits=1):
    low, high = min(values) * scale, max(values) * scale
    if f"{low:.{digits}f}" == f"{high:.{digits}f}":
        return f"{low:.{digits}f}"
    return f"{low:.{digits}f}-{high:.{digits}f}"


def main():
    folder = pathlib.Path(sys.argv[1])
    baseline = {}
    for path in sorted(folder.glob("baseline_*.txt")):
        for line in path.read_text().splitlines():
            if line.startswith("baseline "):
                f = fields(line)
                baseline[(f["die"], f["mhz"], f["rail"])] = (int(f["codes"]), float(f["mean_mv"]))

    runs = collections.defaultdict(list)
    for path in sorted(folder.glob("run_*.txt")):
        for line in path.read_text().splitlines():
            if not line.startswith("sweep "):
                continue
            f = fields(line)
            key = (f["die"], f["mhz"], f["rail"])
            if key not in baseline:
                continue
            f["saved"] = baseline[key][1] - float(f["mean_mv"])
            runs[(f["l2"], int(f["ramp"]), int(f["mhz"]), f["response"])].append(f)

    print("Placement sweep on dies " + ", ".join(sorted({k[0] for k in baseline})) + ", four rails each")
    print("Failures are timing failures over both dies while adapting and measuring (in the measurement),")
    print("saved is the die mean below the die's fixed baseline in mV, the shares are of core cycles")
    print("(throttled, stretched) and of quiet rail cycles (a core stretched or throttled), ranges over rails")
    print()
    print("level 2  ramp  MHz  response  failures (measured)  rails failing  saved mV     offset"
          "   throttled %  stretched %  quiet %")
    for key in sorted(runs, key=lambda k: (k[0], -k[1], k[2], RESPONSES.index(k[3]))):
        rows = runs[key]
        failures = sum(int(r["failures"]) for r in rows)
        measured = sum(int(r["measured"]) for r in rows)
        failing = sum(1 for r in rows if int(r["failures"]) != 0)
        print(f"{key[0]:>7}  {key[1]:>4}  {key[2]:>3}  {key[3]:>8}  {failures:>8} ({measured:>6})"
              f"  {failing:>6} of {len(rows):<3}  {span([r['saved'] for r in rows]):>11}"
              f"  {span([int(r['offset']) for r in rows], digits=0):>7}"
              f"  {span([float(r['throttled']) for r in rows], 100.0):>11}"
              f"  {span([float(r['stretched']) for r in rows], 100.0):>11}"
              f"  {span([float(r['quiet']) for r in rows], 100.0):>9}")
    missing = sorted(path.name for path in folder.glob("*.txt.part"))
    if missing:
        print()
        print("Runs that did not finish: " + ", ".join(missing))
        sys.exit(1)


if __name__ == "__main__":
    main()
