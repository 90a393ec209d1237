#!/usr/bin/env python3

import argparse
import re
import sys


def fail(message):
    print(f"gate assemble: {message}")
    sys.exit(1)


def split_modules(text, path):
    """Module name to its text, from module to endmodule, in file order."""
    modules = {}
    for match in re.finditer(r"^module\s+(\\\S+|\w+)\s*\(.*?^endmodule\b", text,
                             re.MULTILINE | re.DOTALL):
        name = match.group(1).lstrip("\\")
        if name in modules:
            fail(f"{path}: module {name} appears twice")
        modules[name] = match.group(0)
    if not modules:
        fail(f"{path}: no module found")
    return modules


def port_list(module_text):
    """Name, direction and range of every port, in name order."""
    match = re.match(r"module\s+\S+\s*\((.*?)\);", module_text, re.DOTALL)
    names = sorted(port.strip() for port in match.group(1).split(","))
    declared = {}
    for direction, width, name in re.findall(
            r"^\s*(input|output|inout)\s+(\[[^\]]*\]\s*)?(\\?\S+?)\s*;", module_text, re.MULTILINE):
        declared[name] = (direction, width.replace(" ", ""))
    return [(name, declared.get(name)) for name in names]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", required=True, help="hierarchical netlist of lm_top")
    parser.add_argument("--unit", action="append", default=[],
                        help="MODULE=INSTANCE=NETLIST, a routed unit")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.synth) as handle:
        synth_text = handle.read()
    synth = split_modules(synth_text, args.synth)
    if "lm_top" not in synth:
        fail(f"{args.synth}: no module lm_top")

    # ROUTED UNITS
    # The synthesized block names each unit module after its instance. The
    # routed module takes that name and must keep the same ports, with the
    # same directions and ranges. The instances connect by name, so the
    # order of the ports may differ.
    for entry in args.unit:
        try:
            module, instance, path = entry.split("=", 2)
        except ValueError:
            fail(f"cannot parse --unit {entry}")
        name = f"{module}$lm_top.{instance}"
        if name not in synth:
            fail(f"{args.synth}: no module {name}")
        with open(path) as handle:
            routed = split_modules(handle.read(), path)
        if module not in routed:
            fail(f"{path}: no module {module}")
        extra = sorted(set(routed) - {module})
        if extra:
            fail(f"{path}: modules other than {module}: {' '.join(extra)}")
        routed_ports = port_list(routed[module])
        if any(declared is None for _, declared in routed_ports):
            fail(f"{path}: a port of {module} has no declaration")
        if routed_ports != port_list(synth[name]):
            fail(f"{path}: the ports of {module} differ from those of {name}")
        synth[name] = re.sub(r"^module\s+\S+", lambda _: f"module \\{name} ",
                             routed[module], count=1)

    with open(args.out, "w") as handle:
        for text in synth.values():
            handle.write(text + "\n\n")


if __name__ == "__main__":
    main()
