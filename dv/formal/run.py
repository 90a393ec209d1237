#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys
import time


def read_options(config_path):
    """Mode and depth from the task-resolved configuration sby writes."""
    options = {}
    section = None
    for line in config_path.read_text().splitlines():
        line = line.strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
            continue
        if section == "options" and line:
            key, _, value = line.partition(" ")
            options[key] = value.strip()
    return options


def describe(options):
    mode = options.get("mode")
    depth = options.get("depth")
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "cover":
        return f"every cover reached, depth {depth}"
    if mode == "prove":
        if depth is None:
            return "unbounded"
        return f"unbounded, induction depth {depth}"
    return f"mode {mode}"


def run_proof(spec, build, timeout):
    sby_file, _, task = spec.partition(":")
    name = pathlib.Path(sby_file).stem.removeprefix("lm_") + (f"_{task}" if task else "")
    workdir = (build / name).resolve()
    # sby takes the paths under [files] from its working directory, so it
    # runs next to the .sby file.
    sby_path = pathlib.Path(sby_file)
    command = ["sby", "-f", sby_path.name, "-d", str(workdir)]
    if task:
        command.append(task)
    start = time.monotonic()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                cwd=sby_path.parent, timeout=timeout, text=True)
        output = result.stdout
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        status = "TIMEOUT"
        result = None
    seconds = time.monotonic() - start
    build.mkdir(parents=True, exist_ok=True)
    (build / f"{name}.log").write_text(output)

    if result is not None:
        status_file = workdir / "status"
        if status_file.is_file() and status_file.read_text().split():
            status = status_file.read_text().split()[0]
        else:
            status = "ERROR"
    config = workdir / "config.sby"
    depth = describe(read_options(config)) if config.is_file() else "depth unknown"
    return name, status, depth, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=240)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("proofs", nargs="+", help="FILE.sby or FILE.sby:TASK")
    args = parser.parse_args()

    missing = [tool for tool in ("sby", "yosys", "yosys-smtbmc", "yosys-abc", "yices-smt2",
                                 "bitwuzla") if shutil.which(tool) is None]
    if missing:
        print(f"formal: missing tools: {' '.join(missing)}")
        return 1

    build = pathlib.Path(args.build)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(run_proof, spec, build, args.timeout) for spec in args.proofs]
        for run in concurrent.futures.as_completed(runs):
            name, status, depth, seconds = run.result()
            print(f"{status:7} {name:18} {depth:34} {seconds:6.0f} s", flush=True)
            if status != "PASS":
                failed.append(name)
    if failed:
        print(f"formal failed: {' '.join(failed)} (logs in {build})")
        return 1
    print(f"formal passed: {len(args.proofs)} proofs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
