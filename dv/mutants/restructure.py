#!/usr/bin/env python3
# Prove a unit equal at its ports before and after a commit that moves flops behind clock gates.

import argparse
import json
import pathlib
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


def wrapper(ports):
    """Top that starts in reset, holds test_mode low and checks the miter's trigger."""
    inputs = [(name, width) for name, width in ports if name not in ("in_clk", "in_rst_n", "in_test_mode")]
    lines = ["module top (", "    input logic clk,", "    input logic rst_n,"]
    lines += [f"    input logic [{width - 1}:0] {name[3:]}_i," for name, width in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", "", "  logic trigger;", "  logic started = 1'b0;", "", "  miter u_miter (",
              "      .in_clk(clk),", "      .in_rst_n(rst_n),", "      .in_test_mode(1'b0),"]
    lines += [f"      .{name}({name[3:]}_i)," for name, _ in inputs]
    lines += ["      .trigger(trigger)", "  );", "",
              "  always @(posedge clk) started <= 1'b1;", "",
              "  always @* begin",
              "    if (!started) assume (!rst_n);",
              "    if (started) assert (!trigger);",
              "  end", "", "endmodule", ""]
    return "\n".join(lines)


def prove(root, commit, unit, defs, work, timeout=3600, top=None, engine="abc pdr", depth=20,
          reset_start=False):
    """Return (proved, log text) for the unit, or one module of it, before and after the commit."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    top = top or f"lm_{unit}"
    gold, moved_gold, free_gold = elaborate(root, f"{commit}^", unit, top, defs, work, "gold", reset_start)
    gate, moved_gate, free_gate = elaborate(root, commit, unit, top, defs, work, "gate", reset_start)
    miter = work / "miter.il"
    subprocess.run(["yosys", "-q", "-p",
                    f"read_json {gold}; read_json {gate}; "
                    f"miter -equiv -flatten -make_outputs gold gate miter; hierarchy -top miter; "
                    f"write_rtlil {miter}; write_json {work / 'miter.json'}"], check=True)
    module = json.loads((work / "miter.json").read_text())["modules"]["miter"]
    ports = [(name, len(port["bits"])) for name, port in module["ports"].items()
             if port["direction"] == "input"]
    (work / "top.sv").write_text(wrapper(ports))
    (work / "restructure.sby").write_text(SBY_CONFIG.format(timeout=timeout, engine=engine, depth=depth))
    result = subprocess.run(["sby", "-f", "restructure.sby"], cwd=work,
                            capture_output=True, text=True, check=False)
    free = "" if free_gold is None else f", {free_gold} and {free_gate} flops without reset start free"
    log = (f"# {moved_gold} flops behind gates before, {moved_gate} after{free}\n"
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
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    name = args.top or args.unit
    work = pathlib.Path(args.build).resolve() / f"{name}_{args.commit}"
    proved, log = prove(root, args.commit, args.unit, args.defs, work, args.timeout, args.top,
                        args.engine, args.depth, args.reset_start)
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
