"""Count test results and fail on any failure that is not a listed known issue."""

import pathlib
import sys


def main():
    results = pathlib.Path(sys.argv[1])
    known_file = pathlib.Path(sys.argv[2])
    tests = sys.argv[3:]
    known = set()
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line)

    passed, failed, known_failed, missing = [], [], [], []
    for name in tests:
        res = results / f"{name}.res"
        if not res.exists():
            missing.append(name)
            continue
        verdict = res.read_text().strip()
        if verdict == "PASS":
            passed.append(name)
        elif name in known:
            known_failed.append(name)
        else:
            failed.append(name)

    for name in known_failed:
        print(f"known failing, listed in the known issues: {name}")
    for name in failed:
        print(f"failed: {name}")
    for name in missing:
        print(f"no result (build or run did not finish): {name}")
    if not tests:
        print("no tests were listed")
    bad = len(failed) + len(missing)
    if known_failed:
        print(f"{len(known_failed)} known failing tests are not counted below")
    print(f"{len(passed)} passed, {bad} failed")
    if bad or not tests:
        sys.exit(1)


if __name__ == "__main__":
    main()
