#!/usr/bin/env python3
# Prove a unit equal at its ports before and after a commit that moves flops behind clock gates.

import argparse
import json
import pathlib
import re
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True

import equiv
import mutation

ONE = "1".zfill(32)
ZERO = "0".zfill(32)
PLAIN_FLOPS = ("$dff", "$adff", "$aldff", "$dffsr", "$sdff")
ENABLED_FLOPS = tuple(kind + "e" for kind in PLAIN_FLOPS)

SBY_CONFIG = """[options]
mode prove
depth {depth}
timeout {timeout}

[engines]
{engine}

[script]
read_rtlil miter.il
read_verilog -formal -sv top.sv
prep -top top

[files]
miter.il
top.sv
"""


# CLOCK GATES TO ENABLES
def logic_cell(kind, a, b, y):
    return {"hide_name": 1, "type": kind, "attributes": {},
            "parameters": {"A_SIGNED": ZERO, "B_SIGNED": ZERO,
                           "A_WIDTH": ONE, "B_WIDTH": ONE, "Y_WIDTH": ONE},
            "port_directions": {"A": "input", "B": "input", "Y": "output"},
            "connections": {"A": a, "B": b, "Y": y}}


def ungate(design):
    """Clock each flop behind a black-box gate from the gate's own clock, enabled by its enable.

    A gate clocked by another gate takes the AND of both enables. Any other use
    of a gated clock is refused, so no gate can be lost on the way.
    """
    counter = [1 + max(bit for module in design["modules"].values()
                       for net in module.get("netnames", {}).values()
                       for bit in net["bits"] if isinstance(bit, int))]

    def new_bit():
        counter[0] += 1
        return [counter[0] - 1]

    moved = 0
    for name, module in design["modules"].items():
        cells = module.get("cells", {})
        gates = {key: cell for key, cell in cells.items() if cell["type"] == "lm_clk_gate"}
        by_output = {cell["connections"]["clk_gated"][0]: key for key, cell in gates.items()}
        added = {}
        effective = {}

        def resolve(key):
            if key not in effective:
                ports = gates[key]["connections"]
                local = new_bit()
                added[key + "$enable"] = logic_cell("$or", ports["en"], ports["test_mode"], local)
                clock = ports["clk"][0]
                if clock in by_output:
                    outer_clock, outer_enable = resolve(by_output[clock])
                    both = new_bit()
                    added[key + "$chain"] = logic_cell("$and", local, outer_enable, both)
                    effective[key] = (outer_clock, both)
                else:
                    effective[key] = (clock, local)
            return effective[key]

        for key, cell in list(cells.items()):
            if cell["type"] == "lm_clk_gate":
                resolve(key)
                continue
            for port, bits in cell["connections"].items():
                if port != "CLK" and any(bit in by_output for bit in bits):
                    raise SystemExit(f"{name}: gated clock on {key}.{port}")
            clock = cell["connections"].get("CLK")
            if not clock or clock[0] not in by_output:
                continue
            gate_clock, gate_enable = resolve(by_output[clock[0]])
            if cell["type"] in PLAIN_FLOPS:
                cell["type"] += "e"
                cell["parameters"]["EN_POLARITY"] = ONE
                cell["port_directions"]["EN"] = "input"
                cell["connections"]["EN"] = gate_enable
            elif cell["type"] in ENABLED_FLOPS:
                if int(str(cell["parameters"].get("EN_POLARITY", ONE)), 2) != 1:
                    raise SystemExit(f"{name}: {key} has a low enable behind a gate")
                both = new_bit()
                added[key + "$gated"] = logic_cell("$and", cell["connections"]["EN"], gate_enable, both)
                cell["connections"]["EN"] = both
            else:
                raise SystemExit(f"{name}: {cell['type']} {key} behind a gate")
            cell["connections"]["CLK"] = [gate_clock]
            moved += 1
        for key in gates:
            del cells[key]
        cells.update(added)
    design["modules"].pop("lm_clk_gate", None)
    return moved


def start_in_reset(module):
    """Give every flop with a constant reset on rst_n its reset value as its initial value.

    The wrapper holds reset in the first cycle, so this removes no trace, and
    abc scorr can then match the flops of the two sides from the first frame.
    Flops without a reset keep a free initial value. Returns their number.
    """
    reset = module["ports"]["rst_n"]["bits"]
    free = 0
    for key, cell in module["cells"].items():
        kind = cell["type"]
        if kind not in PLAIN_FLOPS + ENABLED_FLOPS:
            continue
        ports = cell["connections"]
        if kind in ("$adff", "$adffe") and ports["ARST"] == reset:
            value = str(cell["parameters"]["ARST_VALUE"])
        elif kind in ("$aldff", "$aldffe") and ports["ALOAD"] == reset and set(ports["AD"]) <= {"0", "1"}:
            value = "".join(reversed(ports["AD"]))
        else:
            free += 1
            continue
        module["netnames"][key + "$reset"] = {"hide_name": 1, "bits": ports["Q"], "attributes": {"init": value}}
    return free


# FLOP CORRESPONDENCE
REFERENCE = re.compile(r"\b(gold|gate)\.([A-Za-z_][\w$]*(?:\.[A-Za-z_][\w$]*)*)(\[msb\])?")


def read_lemmas(path):
    """Directives of a lemma file, one per line, as (word, net, expression)."""
    lemmas = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#")[0].strip()
        if not line:
            continue
        word, _, rest = line.partition(" ")
        if word == "guard":
            net, _, rest = rest.strip().partition(" ")
            lemmas.append((word, net, rest.strip()))
        elif word in ("match", "reset", "assert"):
            lemmas.append((word, None, rest.strip()))
        else:
            raise SystemExit(f"{path}: unknown directive {word}")
    return lemmas


def probe(module, lemmas):
    """Route the nets the lemmas name out of the miter. Return (ports, assertion texts).

    Every lemma becomes an assertion of its own, so a lemma that does not hold
    fails the proof as the ports would. A lemma names a net as gold.NAME or
    gate.NAME, and NAME[msb] is its top bit (the valid flag of a tag).
    """
    nets = module["netnames"]
    flop_bits = set()
    resets = []
    reset = module["ports"]["in_rst_n"]["bits"]
    for cell in module["cells"].values():
        if cell["type"] not in PLAIN_FLOPS + ENABLED_FLOPS:
            continue
        ports = cell["connections"]
        flop_bits.update(ports["Q"])
        if cell["type"] in ("$adff", "$adffe") and ports["ARST"] == reset:
            resets.append((ports["Q"], str(cell["parameters"]["ARST_VALUE"])[::-1]))
        elif (cell["type"] in ("$aldff", "$aldffe") and ports["ALOAD"] == reset
              and set(ports["AD"]) <= {"0", "1"}):
            resets.append((ports["Q"], "".join(ports["AD"])))
    probes = {}

    def port(bits, key):
        if key not in probes:
            name = f"probe_{len(probes)}"
            probes[key] = (name, len(bits))
            nets[name] = {"hide_name": 0, "bits": bits, "attributes": {}}
            module["ports"][name] = {"direction": "output", "bits": bits}
        return probes[key][0]

    def expression(text):
        def replace(found):
            key = f"{found.group(1)}.{found.group(2)}"
            if key not in nets:
                raise SystemExit(f"lemma names {key}, which the miter does not hold")
            bits = nets[key]["bits"]
            return port(bits, key) + (f"[{len(bits) - 1}]" if found.group(3) else "")
        return REFERENCE.sub(replace, text)

    guards = {net: text for word, net, text in lemmas if word == "guard"}
    checks = []
    for word, net, text in lemmas:
        if word == "match":
            seen = set()
            for key in sorted(nets):
                bits = nets[key]["bits"]
                name = key[len("gold."):]
                other = nets.get("gate." + name)
                if (not key.startswith("gold.") or tuple(bits) in seen
                        or not set(bits) <= flop_bits or other is None
                        or len(other["bits"]) != len(bits)):
                    continue
                seen.add(tuple(bits))
                pair = expression(f"gold.{name} == gate.{name}")
                guard = guards.get(name)
                checks.append((f"!({expression(guard)}) || " if guard else "") + pair)
        elif word == "reset":
            bits = [bit for q, _ in resets for bit in q]
            value = "".join(value for _, value in resets)
            state = port(bits, "reset state")
            checks.append(f"!({expression(text)}) || {state} == {len(bits)}'b{value[::-1]}")
        elif word == "assert":
            checks.append(expression(text))
    return list(probes.values()), checks


def abstract_products(module, probes):
    """Replace every multiplier by a free product, zero for a zero operand and equal for two
    multipliers of one shape with equal operands.

    The real product meets both, so the free one over-approximates it and a
    proof holds for the real multipliers. The solver then needs no bit-level
    multiplier to see two copies agree.
    """
    shapes = {}
    for key, cell in list(module["cells"].items()):
        if cell["type"] != "$mul":
            continue
        index = sum(len(group) for group in shapes.values())
        ports = cell["connections"]
        names = []
        for port in ("A", "B"):
            name = f"probe_{port.lower()}{index}"
            module["ports"][name] = {"direction": "output", "bits": ports[port]}
            probes.append((name, len(ports[port])))
            names.append(name)
        product = f"in_product{index}"
        module["ports"][product] = {"direction": "input", "bits": ports["Y"]}
        module["netnames"][product] = {"hide_name": 0, "bits": ports["Y"], "attributes": {}}
        del module["cells"][key]
        shape = tuple(str(cell["parameters"][name])
                      for name in ("A_SIGNED", "B_SIGNED", "A_WIDTH", "B_WIDTH", "Y_WIDTH"))
        shapes.setdefault(shape, []).append((*names, f"product{index}_i"))
    assumes = [f"({left} != 0 && {right} != 0) || {result} == 0"
               for group in shapes.values() for left, right, result in group]
    for group in shapes.values():
        for number, (left, right, result) in enumerate(group):
            for other_left, other_right, other_result in group[number + 1:]:
                assumes.append(f"!({left} == {other_left} && {right} == {other_right})"
                               f" || {result} == {other_result}")
    return assumes


# MITER
def elaborate(root, commit, unit, top, defs, work, side, reset_start=False):
    """Unit RTL of one commit, flattened, with its clock gates turned into enables."""
    tree = work / side
    tree.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(root), "archive", commit, "rtl", "syn"],
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(tree)], input=archive, check=True)
    files = " ".join(str(path) for path in equiv.unit_sources(tree, unit))
    netlist = work / f"{side}.json"
    subprocess.run(["yosys", "-q", "-l", str(work / f"{side}.log"), "-p",
                    f"read_slang {defs} --top {top} {files}; prep -flatten -top {top}; opt_clean; "
                    f"write_json {netlist}"], check=True)
    design = json.loads(netlist.read_text())
    moved = ungate(design)
    free = start_in_reset(design["modules"][top]) if reset_start else None
    design["modules"][side] = design["modules"].pop(top)
    ungated = work / f"{side}_ungated.json"
    ungated.write_text(json.dumps(design))
    return ungated, moved, free


def add_inputs(gold, gate):
    """Give the earlier version the inputs that the commit added, unconnected inside."""
    designs = [json.loads(path.read_text()) for path in (gold, gate)]
    old, new = (design["modules"][side] for design, side in zip(designs, ("gold", "gate")))
    bit = 1 + max(bit for net in old["netnames"].values() for bit in net["bits"] if isinstance(bit, int))
    added = []
    for name, port in new["ports"].items():
        if port["direction"] == "input" and name not in old["ports"]:
            bits = list(range(bit, bit + len(port["bits"])))
            bit += len(bits)
            old["ports"][name] = {"direction": "input", "bits": bits}
            old["netnames"][name] = {"hide_name": 0, "bits": bits, "attributes": {}}
            added.append(name)
    gold.write_text(json.dumps(designs[0]))
    return added


def wrapper(ports, probes=(), checks=(), drivers=(), assumes=()):
    """Top that starts in reset, holds test_mode low where the module has it and checks the miter's
    trigger and lemmas.

    Each driver (port, reset value, next value) feeds a port from a flop, as
    the parent of a module does, and the next value names other ports with
    the suffix _i.
    """
    driven = {f"in_{port}" for port, _, _ in drivers}
    inputs = [(name, width) for name, width in ports
              if name not in ("in_clk", "in_rst_n", "in_test_mode") and name not in driven]
    lines = ["module top (", "    input logic clk,", "    input logic rst_n,"]
    lines += [f"    input logic [{width - 1}:0] {name[3:]}_i," for name, width in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", "", "  logic trigger;", "  logic started = 1'b0;"]
    lines += [f"  logic [{width - 1}:0] {name};" for name, width in probes]
    widths = dict(ports)
    for port, reset, value in drivers:
        lines += [f"  logic [{widths['in_' + port] - 1}:0] {port}_q;",
                  "  always @(posedge clk or negedge rst_n)",
                  f"    if (!rst_n) {port}_q <= {reset}; else {port}_q <= {value};"]
    lines += ["", "  miter u_miter (", "      .in_clk(clk),", "      .in_rst_n(rst_n),"]
    if "in_test_mode" in widths:
        lines += ["      .in_test_mode(1'b0),"]
    lines += [f"      .in_{port}({port}_q)," for port, _, _ in drivers]
    lines += [f"      .{name}({name[3:]}_i)," for name, _ in inputs]
    lines += [f"      .{name}({name})," for name, _ in probes]
    lines += ["      .trigger(trigger)", "  );", "",
              "  always @(posedge clk) started <= 1'b1;", "",
              "  always @* begin",
              "    if (!started) assume (!rst_n);"]
    lines += [f"    assume ({assume});" for assume in assumes]
    lines += ["    if (started) assert (!trigger);"]
    lines += [f"    if (started) assert ({check});" for check in checks]
    lines += ["  end", "", "endmodule", ""]
    return "\n".join(lines)


def prove(root, commit, unit, defs, work, timeout=3600, top=None, engine="abc pdr", depth=20,
          reset_start=False, lemmas=(), drivers=(), mul_function=False):
    """Return (proved, log text) for the unit, or one module of it, before and after the commit."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    top = top or f"lm_{unit}"
    gold, moved_gold, free_gold = elaborate(root, f"{commit}^", unit, top, defs, work, "gold", reset_start)
    gate, moved_gate, free_gate = elaborate(root, commit, unit, top, defs, work, "gate", reset_start)
    added = add_inputs(gold, gate)
    miter = work / "miter.il"
    subprocess.run(["yosys", "-q", "-p",
                    f"read_json {gold}; read_json {gate}; "
                    f"miter -equiv -flatten -make_outputs gold gate miter; hierarchy -top miter; "
                    f"write_rtlil {miter}; write_json {work / 'miter.json'}"], check=True)
    design = json.loads((work / "miter.json").read_text())
    module = design["modules"]["miter"]
    probes, checks = probe(module, lemmas)
    assumes = abstract_products(module, probes) if mul_function else []
    ports = [(name, len(port["bits"])) for name, port in module["ports"].items()
             if port["direction"] == "input"]
    if lemmas or mul_function:
        (work / "miter_probed.json").write_text(json.dumps(design))
        subprocess.run(["yosys", "-q", "-p", f"read_json {work / 'miter_probed.json'}; write_rtlil {miter}"],
                       check=True)
    (work / "top.sv").write_text(wrapper(ports, probes, checks, drivers, assumes))
    (work / "restructure.sby").write_text(SBY_CONFIG.format(timeout=timeout, engine=engine, depth=depth))
    result = subprocess.run(["sby", "-f", "restructure.sby"], cwd=work,
                            capture_output=True, text=True, check=False)
    free = "" if free_gold is None else f", {free_gold} and {free_gate} flops without reset start free"
    held = f", {len(checks)} lemmas" if lemmas else ""
    held += f", inputs added before: {' '.join(added)}" if added else ""
    log = (f"# {moved_gold} flops behind gates before, {moved_gate} after{free}{held}\n"
           + result.stdout + result.stderr)
    (work / "restructure.log").write_text(log)
    return result.returncode == 0 and "DONE (PASS" in result.stdout, log


def main():
    parser = argparse.ArgumentParser(description="Prove a clock-gate restructure with SymbiYosys.")
    parser.add_argument("commit", help="the commit that added the gates")
    parser.add_argument("unit", help="unit folder under rtl, for example therm")
    parser.add_argument("--root", default=str(mutation.ROOT))
    parser.add_argument("--build", default="build/restructure")
    parser.add_argument("--defs", default="", help="size macros, for example -DLM_NUM_CORES=4")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds, after which the proof fails")
    parser.add_argument("--top", help="module of the unit to compare instead of the unit top")
    parser.add_argument("--engine", default="abc pdr", help="SymbiYosys engine line")
    parser.add_argument("--depth", type=int, default=20, help="induction depth of the smtbmc engine")
    parser.add_argument("--reset-start", action="store_true",
                        help="start every flop at its reset value, for abc scorr")
    parser.add_argument("--lemmas", help="file of flop pairs and invariants to prove with the ports")
    parser.add_argument("--mul-function", action="store_true",
                        help="treat each product as a free function of its operands")
    parser.add_argument("--flop", nargs=3, action="append", default=[],
                        metavar=("PORT", "RESET", "NEXT"),
                        help="drive an input from a flop as the parent does, for example gate_reset 1 0")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    name = args.top or args.unit
    work = pathlib.Path(args.build).resolve() / f"{name}_{args.commit}"
    lemmas = read_lemmas(args.lemmas) if args.lemmas else ()
    proved, log = prove(root, args.commit, args.unit, args.defs, work, args.timeout, args.top,
                        args.engine, args.depth, args.reset_start, lemmas, args.flop,
                        args.mul_function)
    print(log.splitlines()[0])
    if proved:
        method = args.engine if args.engine.startswith("abc") else f"{args.engine}, induction depth {args.depth}"
        print(f"{name} {args.commit}: equal at the ports from reset, {method}, "
              f"{args.defs or 'default sizes'}")
        return
    print(f"{name} {args.commit}: not proved, log in {work / 'restructure.log'}")
    sys.exit(1)


if __name__ == "__main__":
    main()
