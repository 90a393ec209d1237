#!/usr/bin/env python3
import pathlib
import re
import sys

# Register addresses of the C header at one size point, one hex word a line,
# for $readmemh. A name is a register when the header gives its access type,
# or when it is a status address or an indexed address whose group gives the
# access type (the energy and droop counters). Every configuration address is
# listed again at its active copy.
# Usage: register_list.py HEADER OUTPUT CORES RAILS EVENTS

SCALAR = re.compile(r"^#define (LM_\w+) (0x[0-9A-Fa-f]+)u\s*$", re.MULTILINE)
INDEXED = re.compile(r"^#define (LM_\w+)\((\w+)(?:, (\w+))?\) \((.*)\)\s*$", re.MULTILINE)
ACCESS = re.compile(r"^#define (LM_\w+)_ACCESS LM_ACC_\w+\s*$", re.MULTILINE)
ACTIVE_OFFSET = 0x4000
STATUS_BASE = 0x8000


def evaluate(expression, values):
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", expression)
    for name, value in values.items():
        text = re.sub(rf"\b{name}\b", str(value), text)
    if not re.fullmatch(r"[0-9A-Fa-fx+*() ]+", text):
        raise ValueError(expression)
    return eval(text)  # only numbers and + * ( ) are left


def main():
    if len(sys.argv) != 6:
        print("usage: register_list.py HEADER OUTPUT CORES RAILS EVENTS")
        return 1
    header = pathlib.Path(sys.argv[1]).read_text()
    cores, rails, events = (int(value) for value in sys.argv[3:6])
    counts = {"c": cores, "r": rails, "e": events, "p": 32, "i": 64, "w": 2, "u": 4}

    registers = set(ACCESS.findall(header))
    addresses = set()
    for name, value in SCALAR.findall(header):
        in_status = STATUS_BASE <= int(value, 16) < 0x10000 and not name.endswith(("_RESET", "_MASK"))
        if name in registers or in_status:
            addresses.add(int(value, 16))
    for name, first, second, expression in INDEXED.findall(header):
        if name not in registers and not re.match(r"0x[0-9A-Fa-f]+u \+", expression):
            continue
        if first not in counts or (second and second not in counts):
            print(f"register_list: no count for the index of {name}")
            return 1
        for a in range(counts[first]):
            for b in range(counts[second] if second else 1):
                values = {first: a}
                if second:
                    values[second] = b
                addresses.add(evaluate(expression, values))
    if len(addresses) < len(registers) or any(address % 4 for address in addresses):
        print("register_list: a register has no address or a misaligned one")
        return 1
    addresses |= {address + ACTIVE_OFFSET for address in addresses if address < ACTIVE_OFFSET}
    config = sum(1 for address in addresses if address < ACTIVE_OFFSET)
    status = sum(1 for address in addresses if address >= STATUS_BASE)
    pathlib.Path(sys.argv[2]).write_text("".join(f"{address:04x}\n" for address in sorted(addresses)))
    print(f"register_list: {len(addresses)} addresses, {config} configuration, {config} active "
          f"copies, {status} status")
    return 0


if __name__ == "__main__":
    sys.exit(main())
