#!/usr/bin/env python3
import pathlib
import re
import sys

# The cell models take their inputs through the delayed nets of the timing
# checks. Verilator ignores specify blocks and leaves those nets undriven, so
# each one is assigned its own input.
DELAYED = re.compile(r"^(\s*)wire\s+(delayed_\w+(?:\s*,\s*delayed_\w+)*)\s*;", re.MULTILINE)


def drive_delayed(match):
    indent = match.group(1).lstrip("\n")
    names = [name.strip() for name in match.group(2).split(",")]
    lines = [match.group(0)]
    for name in names:
        lines.append(f"{indent}assign {name} = {name[len('delayed_'):]};")
    return "\n".join(lines)


def main():
    if len(sys.argv) < 3:
        print("usage: cell_models.py OUTPUT MODEL...")
        return 1
    output = pathlib.Path(sys.argv[1])
    parts = []
    patched = 0
    for name in sys.argv[2:]:
        path = pathlib.Path(name)
        if not path.is_file():
            print(f"cell_models: {path} is missing")
            return 1
        text, count = DELAYED.subn(drive_delayed, path.read_text())
        patched += count
        parts.append(f"// {path.name}\n{text}")
    if patched == 0:
        print("cell_models: no delayed nets found, the models are not the expected ones")
        return 1
    output.write_text("\n".join(parts))
    print(f"cell_models: {len(sys.argv) - 2} files, {patched} cells with delayed inputs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
