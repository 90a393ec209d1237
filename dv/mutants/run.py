#!/usr/bin/env python3
# Apply each mutant of the table to its own copy of the repository and run its catching test.

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

sys.dont_write_bytecode = True

import equiv
import mutation

# A build error in the log means the mutant did not compile, which is never a kill.
BUILD_ERROR = re.compile(r"^%Error: Exiting due to|^%Error: Internal Error|^\S+:\d+:\d+: error: |"
                         r"^make(\[\d+\])?: \*\*\* .*(\.o|\.a|Makefile\S*)\]",
                         re.MULTILINE)
MIN_TIMEOUT = 120
TIMEOUT_FACTOR = 5
BASELINE_TIMEOUT = 1800


def child_environment():
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def copy_tree(root, destination, build):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    command = ["rsync", "-a", "--exclude=/build/", "--exclude=/.git/"]
    try:
        inside = build.resolve().relative_to(root)
        command.append(f"--exclude=/{inside.as_posix()}/")
    except ValueError:
        pass
    subprocess.run(command + [f"{root}/", f"{destination}/"], check=True)


def test_binary(root, build_name, test):
    """Binary of a test under the build folder, or None.

    make is asked in question mode for its rule database, and the first
    prerequisite of the test's result file is the binary.
    """
    target = f"{build_name}/results/{test}.res"
    database = subprocess.run(["make", "--no-print-directory", "-C", str(root), "-pq",
                               f"BUILD={build_name}", target],
                              capture_output=True, text=True, env=child_environment())
    for line in database.stdout.splitlines():
        if line.startswith(target + ":"):
            prerequisites = line.split(":", 1)[1].split()
            if prerequisites and prerequisites[0].startswith(build_name + "/"):
                return pathlib.PurePosixPath(prerequisites[0])
    return None


def seed_build(source_build, copy, binary):
    """Copy a finished test build into a copy, times kept, so make reuses it."""
    if binary is None:
        return
    folder = binary.parent.relative_to("build")
    if not (source_build / folder).is_dir():
        return
    destination = copy / "build" / folder
    destination.mkdir(parents=True, exist_ok=True)
    subprocess.run(["rsync", "-a", f"{source_build / folder}/", f"{destination}/"], check=True)


def make_target(copy, target, timeout):
    """Make one target in a copy. Return (exit status or None on time-out, output)."""
    command = ["make", "--no-print-directory", "-C", str(copy), "BUILD=build", "JOBS=1", target]
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=child_environment(), start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=10)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
        return None, output
    return process.returncode, output


def run_test(copy, test, timeout, binary=None):
    """Build and run one test in a copy. Return (result, seconds, log text).

    The binary is built first with the baseline limit, and the time limit and
    the seconds returned cover the test run alone.
    """
    result_file = copy / "build" / "results" / f"{test}.res"
    test_log = copy / "build" / "logs" / f"{test}.log"
    build_output = ""
    if binary is not None:
        status, build_output = make_target(copy, str(binary), BASELINE_TIMEOUT)
        if status != 0:
            return "no-build", 0.0, build_output
    command = ["make", "--no-print-directory", "-C", str(copy), "BUILD=build", "JOBS=1",
               f"build/results/{test}.res"]
    start = time.monotonic()
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=child_environment(), start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=10)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
        return "timeout", time.monotonic() - start, build_output + output
    seconds = time.monotonic() - start
    log = build_output + output + (test_log.read_text(errors="replace") if test_log.exists() else "")
    if not result_file.exists():
        return "no-build", seconds, log
    verdict = result_file.read_text().strip()
    if verdict == "PASS":
        return "pass", seconds, log
    if BUILD_ERROR.search(log):
        return "no-build", seconds, log
    return "fail", seconds, log


def baseline(root, work, build, test, seed):
    copy = work / f"baseline_{test}"
    copy_tree(root, copy, build)
    binary = test_binary(copy, "build", test)
    seed_build(seed, copy, binary)
    result, seconds, log = run_test(copy, test, BASELINE_TIMEOUT, binary)
    return test, result, seconds, log, binary


def run_mutant(root, work, build, row, timeout, keep, binary):
    copy = work / row["id"]
    copy_tree(root, copy, build)
    # The test's unchanged build is copied in, so only the verilated model of
    # the changed file is compiled again and the rest comes from ccache.
    seed_build(work / f"baseline_{row['test']}" / "build", copy, binary)
    path = copy / row["file"]
    if not path.exists():
        return "line-gone", 0.0, f"{row['file']} no longer exists\n", ""
    text = path.read_text()
    lines = text.splitlines()
    index = mutation.locate(lines, row)
    if index is None:
        return "line-gone", 0.0, f"{row['file']}:{row['line']} no longer reads the old text\n", ""
    moved = "" if index + 1 == int(row["line"]) else f"now line {index + 1}"
    lines[index] = mutation.apply_row(lines[index], row)
    path.write_text("\n".join(lines) + ("\n" if text.endswith("\n") else ""))

    result, seconds, log = run_test(copy, row["test"], timeout, binary)
    if not keep:
        shutil.rmtree(copy, ignore_errors=True)
    verdict = {"fail": "killed", "pass": "survived"}.get(result, result)
    return verdict, seconds, log, moved


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table.")
    parser.add_argument("--units", default="", help="space-separated units, all rows if empty")
    parser.add_argument("--ids", default="", help="space-separated row ids")
    parser.add_argument("--root", default=str(mutation.ROOT))
    parser.add_argument("--table", default=str(mutation.TABLE))
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--seed", default="",
                        help="build folder of a finished test run whose test builds are reused")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=0,
                        help="seconds per mutant, by default five times its baseline run")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    work = pathlib.Path(args.build).resolve()
    jobs = max(1, min(args.jobs, 2))

    # The product table must be committed before any of its rows run.
    table = pathlib.Path(args.table).resolve()
    if table == mutation.TABLE and (root / ".git").exists():
        status = subprocess.run(["git", "-C", str(root), "status", "--porcelain", "--", str(table)],
                                capture_output=True, text=True, check=False)
        if status.returncode != 0 or status.stdout.strip():
            print(f"mutants: {table.name} has changes that are not committed")
            sys.exit(1)

    # SELECTION
    rows = mutation.read_rows(args.table)
    units = args.units.split()
    ids = args.ids.split()
    selected = [row for row in rows
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    unknown = sorted(set(units) - {row["unit"] for row in rows})
    if unknown:
        print(f"mutants: no rows for {' '.join(unknown)}")
        sys.exit(1)
    if not selected:
        print("mutants: nothing selected")
        sys.exit(1)
    waived = [row for row in rows
              if row["waiver"].strip() and not row["waiver"].startswith("equivalent")]
    if len(waived) > mutation.MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers in the table, at most {mutation.MAX_WAIVERS} allowed")
        sys.exit(1)

    if work.exists():
        shutil.rmtree(work)
    (work / "logs").mkdir(parents=True)

    # BASELINE
    # A kill only counts when the catching test passes on the unchanged RTL.
    # The baseline copies are kept until the mutants are done, because each
    # mutant starts from its test's baseline build.
    tests = sorted({row["test"] for row in selected})
    seed = pathlib.Path(args.seed).resolve() if args.seed else work / "no-seed"
    base = {}
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = [pool.submit(baseline, root, work, work, test, seed) for test in tests]
        for future in futures:
            test, result, seconds, log, binary = future.result()
            base[test] = (result, seconds)
            binaries[test] = binary
            (work / "logs" / f"baseline_{test}.log").write_text(log)
            print(f"baseline {test}: {result} in {seconds:.0f} s")

    # MUTANTS
    # The equivalence proofs are queued ahead of the mutants, because one
    # proof takes longer than many mutants. A proof counts only when its
    # mutant survives.
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        proofs = {}
        for row in selected:
            if base[row["test"]][0] == "pass" and row["waiver"].startswith("equivalent"):
                depth, defs, nomatch = equiv.parse_waiver(row["waiver"])
                proofs[row["id"]] = pool.submit(equiv.prove, root, row, work / "equiv" / row["id"],
                                                defs, depth, nomatch)
        futures = {}
        for row in selected:
            result, seconds = base[row["test"]]
            if result != "pass":
                outcome[row["id"]] = ("baseline-fails", 0.0, "", "")
                continue
            timeout = args.timeout or max(MIN_TIMEOUT, TIMEOUT_FACTOR * seconds)
            futures[row["id"]] = pool.submit(run_mutant, root, work, work, row, timeout, args.keep,
                                             binaries[row["test"]])
        for row in selected:
            if row["id"] in futures:
                outcome[row["id"]] = futures[row["id"]].result()
                (work / "logs" / f"{row['id']}.log").write_text(outcome[row["id"]][2])
            verdict, seconds, _, moved = outcome[row["id"]]
            if verdict == "survived" and row["waiver"].startswith("equivalent"):
                # The proof is run again, so a stale claim cannot hide a survivor.
                proved, log = proofs[row["id"]].result()
                (work / "logs" / f"{row['id']}_eqy.log").write_text(log)
                verdict = "equivalent" if proved else "survived"
                outcome[row["id"]] = (verdict, seconds, "", moved)
            elif verdict == "survived" and row["waiver"].strip():
                verdict = "waived"
                outcome[row["id"]] = (verdict, seconds, "", moved)
            line = (f"{row['id']} {verdict} {row['unit']} {row['class']} "
                    f"{row['file']}:{row['line']} {row['operator']} {row['test']} {seconds:.0f} s")
            if moved:
                line += f" ({moved})"
            if verdict in ("waived", "equivalent"):
                line += f" ({row['waiver'].strip()})"
            print(line, flush=True)
            with open(work / "report.txt", "a") as report:
                report.write(line + "\n")

    for test in tests:
        shutil.rmtree(work / f"baseline_{test}", ignore_errors=True)

    # SUMMARY
    counts = {}
    for verdict, _, _, _ in outcome.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    order = ["killed", "survived", "equivalent", "waived", "no-build", "timeout", "line-gone",
             "baseline-fails"]
    summary = ", ".join(f"{counts.get(name, 0)} {name}" for name in order)
    closing = f"mutants: {len(selected)} run, {summary}"
    print(closing)
    with open(work / "report.txt", "a") as report:
        report.write(closing + "\n")
    good = counts.get("killed", 0) + counts.get("equivalent", 0) + counts.get("waived", 0)
    sys.exit(0 if good == len(selected) else 1)


if __name__ == "__main__":
    main()
