#!/usr/bin/env python3
# ============================================================================
# port_budget.py : unit port classes and delay budgets
# ============================================================================
"""Classify every unit port from the RTL and write syn/port_budget.tcl.

Yosys elaborates the full build with its hierarchy kept. Each unit instance
is then flattened on its own, with enables and synchronous resets unmapped
into multiplexers, and each port is classed:

  reg    output driven straight by a flop Q
  flop   input that reaches flop D pins only
  reset  rst_n, the output of the unit's reset stage in asl_top
  logic  anything else (gates, macro pins, clock gate enables)

The connections of asl_top pair every output with its receiving inputs, and
the delays follow from the classes and the values in syn/constraints.sdc.
A connection with logic on both sides must be listed in port_splits there,
and a path from an input through gates to an output of the same unit must
keep unit_through inside the unit. The rst_n of every unit, and of every
part and parent laid out on its own (PNR_UNITS and PNR_PARENTS in the
Makefile), takes the reset budget of constraints.sdc. Exit status 1 means a connection is not
listed, a split does not add up or a path through a unit has too little
time, and the budget file is then not written.
"""

import argparse
import collections
import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
SDC = ROOT / "syn" / "constraints.sdc"
MAKEFILE = ROOT / "Makefile"
CONFIG = ROOT / "syn" / "config.mk"
OUTPUT = ROOT / "syn" / "port_budget.tcl"
FLOPS = {"$dff", "$adff"}
SKIPPED_PORTS = {"clk"}
RESET_PORT = "rst_n"
SYNCHRONIZER = "asl_rst_sync"
RESET_STAGE = "asl_rst_pipe"
NOT_UNITS = {SYNCHRONIZER, RESET_STAGE}


# ---------------------------------------------------------------- tool runs
def git(*args):
    return subprocess.run(["git", *args], cwd=ROOT, capture_output=True,
                          text=True).stdout.strip()


def run_yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script],
                            cwd=ROOT, stdout=subprocess.DEVNULL,
                            stderr=subprocess.PIPE, text=True)
    if result.returncode != 0:
        sys.exit(f"port_budget: yosys failed, see {log}\n{result.stderr}")


def elaborate(work, build):
    run_yosys(
        f"read_slang -DASL_MACROS --keep-hierarchy -f rtl/asl_{build}.f "
        f"syn/asl_macros_bb.v --top asl_top; "
        f"hierarchy -top asl_top; proc; opt_clean; "
        f"write_rtlil {work}/design.il; "
        f"select asl_top; write_json -noscopeinfo -selected {work}/asl_top.json",
        work / "elaborate.log")
    return json.loads((work / "asl_top.json").read_text())["modules"]["asl_top"]


def flatten_instances(work, modules):
    steps = [f"read_rtlil {work}/design.il", "design -save base"]
    for index, module in enumerate(modules):
        steps += ["design -load base",
                  f"hierarchy -top {module}",
                  "flatten", "memory", "opt_dff -nodffe -nosdff", "dffunmap",
                  "opt_expr", "opt_clean",
                  f"write_json -noscopeinfo {work}/instance{index}.json"]
    run_yosys("; ".join(steps), work / "flatten.log")
    netlists = {}
    for index, module in enumerate(modules):
        data = json.loads((work / f"instance{index}.json").read_text())
        netlists[module] = data["modules"][module]
    return netlists


# ---------------------------------------------------------------- classes
def classify(netlist):
    drivers = {}
    readers = collections.defaultdict(list)
    for cell in netlist["cells"].values():
        directions = cell.get("port_directions", {})
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if directions.get(pin) == "output":
                    drivers[bit] = (cell["type"], pin)
                else:
                    readers[bit].append((cell["type"], pin))

    port_bits = {}
    for name, port in netlist["ports"].items():
        for bit in port["bits"]:
            if not isinstance(bit, str):
                port_bits.setdefault(bit, set()).add((name, port["direction"]))

    classes = {}
    for name, port in netlist["ports"].items():
        if name in SKIPPED_PORTS:
            continue
        if name == RESET_PORT and port["direction"] == "input":
            classes[name] = "reset"
            continue
        bits = [bit for bit in port["bits"] if not isinstance(bit, str)]
        if port["direction"] == "input":
            used = [bit for bit in bits if readers[bit] or
                    any(direction == "output" for _, direction in port_bits[bit])]
            if not used:
                classes[name] = "unused"
            elif all(not any(direction == "output" for _, direction in port_bits[bit])
                     and all(kind in FLOPS and pin == "D" for kind, pin in readers[bit])
                     for bit in used):
                classes[name] = "flop"
            else:
                classes[name] = "logic"
        else:
            if not bits:
                classes[name] = "const"
            elif all(drivers.get(bit, ("", ""))[0] in FLOPS and
                     drivers[bit][1] == "Q" for bit in bits):
                classes[name] = "reg"
            else:
                classes[name] = "logic"
    return classes


def feedthroughs(netlist):
    """Pairs of ports joined by a path through gates only."""
    fanout = collections.defaultdict(set)
    for cell in netlist["cells"].values():
        if cell["type"] in FLOPS or not cell["type"].startswith("$"):
            continue
        directions = cell["port_directions"]
        outputs = [bit for pin, bits in cell["connections"].items()
                   if directions[pin] == "output" for bit in bits if not isinstance(bit, str)]
        for pin, bits in cell["connections"].items():
            if directions[pin] != "output":
                for bit in bits:
                    if not isinstance(bit, str):
                        fanout[bit].update(outputs)

    output_of = {}
    for name, port in netlist["ports"].items():
        if port["direction"] == "output" and name not in SKIPPED_PORTS:
            for bit in port["bits"]:
                if not isinstance(bit, str):
                    output_of.setdefault(bit, set()).add(name)

    pairs = set()
    for name, port in netlist["ports"].items():
        if port["direction"] != "input" or name in SKIPPED_PORTS:
            continue
        seen = set()
        pending = [bit for bit in port["bits"] if not isinstance(bit, str)]
        while pending:
            bit = pending.pop()
            if bit in seen:
                continue
            seen.add(bit)
            pending.extend(fanout[bit] - seen)
        for bit in seen:
            for output in output_of.get(bit, ()):
                pairs.add((name, output))
    return pairs


def merge_class(old, new):
    if old is None or old == new:
        return new
    order = ["unused", "const", "flop", "reg", "reset", "logic"]
    return max(old, new, key=order.index)


# ---------------------------------------------------------------- connections
def unit_of(cell_type):
    return cell_type.split("$", 1)[0]


def connections(top):
    driver_of = {}
    receivers = collections.defaultdict(set)
    for name, port in top["ports"].items():
        if name in SKIPPED_PORTS:
            continue
        for bit in port["bits"]:
            if port["direction"] == "input":
                driver_of[bit] = ("chip", name)
            else:
                receivers[bit].add(("chip", name))

    glue = []
    stage_outputs = []
    for cell_name, cell in top["cells"].items():
        unit = unit_of(cell["type"])
        if unit == SYNCHRONIZER:
            for pin, bits in cell["connections"].items():
                if cell["port_directions"][pin] == "output":
                    for bit in bits:
                        driver_of[bit] = ("sync", pin)
            continue
        if unit == RESET_STAGE:
            for pin, bits in cell["connections"].items():
                if pin in SKIPPED_PORTS:
                    continue
                for bit in bits:
                    if isinstance(bit, str):
                        continue
                    if cell["port_directions"][pin] == "output":
                        driver_of[bit] = ("stage", pin)
                        stage_outputs.append((cell_name, bit))
                    else:
                        receivers[bit].add(("stage", pin))
            continue
        if unit in NOT_UNITS:
            continue
        if cell["type"].startswith("$"):
            glue.append(cell)
            continue
        directions = cell["port_directions"]
        for pin, bits in cell["connections"].items():
            if pin in SKIPPED_PORTS:
                continue
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if directions[pin] == "output":
                    driver_of[bit] = (unit, pin)
                else:
                    receivers[bit].add((unit, pin))

    # Glue cells in asl_top only fold unused nets of the reduced builds.
    for cell in glue:
        for pin, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(pin) == "output" and \
                    any(receivers.get(bit) for bit in bits if not isinstance(bit, str)):
                sys.exit(f"port_budget: logic between units in asl_top ({cell['type']})")

    pairs = set()
    for bit, sinks in receivers.items():
        if bit in driver_of:
            for sink in sinks:
                pairs.add((driver_of[bit], sink))

    # The chip's reset pin is false-pathed, which holds only while the
    # synchronizer is its one load.
    for sender, receiver in pairs:
        if sender == ("chip", RESET_PORT):
            sys.exit(f"port_budget: chip {RESET_PORT} reaches {receiver[0]}.{receiver[1]} "
                     f"without the synchronizer")

    # The reset budget assumes one stage flop beside each unit.
    for cell_name, bit in stage_outputs:
        if len(receivers.get(bit, ())) != 1:
            sys.exit(f"port_budget: reset stage {cell_name} drives "
                     f"{len(receivers.get(bit, ()))} inputs, not one unit {RESET_PORT}")
    return pairs


# ---------------------------------------------------------------- parts
def layout_modules():
    """Modules of the unit, part and parent layout runs."""
    text = MAKEFILE.read_text().replace("\\\n", " ")
    names = []
    for variable in ("PNR_UNITS", "PNR_PARENTS"):
        match = re.search(rf"^{variable}\s*:=(.*)$", text, re.M)
        if not match:
            sys.exit(f"port_budget: no {variable} in {MAKEFILE}")
        names += match.group(1).split()
    tops = dict(re.findall(r"^ASL_TOP_(\w+)\s*=\s*(\w+)\s*$", CONFIG.read_text(), re.M))
    return sorted({tops.get(f"asl_{name}", f"asl_{name}") for name in names})


def read_rtlil(path):
    """Input ports and instance rst_n connections of every module."""
    inputs = {}
    instances = collections.defaultdict(list)
    module = cell = None
    for line in path.read_text().splitlines():
        words = line.split()
        if line.startswith("module "):
            module = words[1].lstrip("\\")
            inputs[module] = set()
        elif line.startswith("  wire ") and "input" in words:
            inputs[module].add(words[-1].lstrip("\\"))
        elif line.startswith("  cell "):
            cell = [words[1].lstrip("\\"), None]
            instances[unit_of(cell[0])].append((module, cell))
        elif line.startswith("    connect ") and cell and words[1] == "\\" + RESET_PORT:
            cell[1] = " ".join(words[2:])
        elif line == "  end":
            cell = None
    return inputs, instances


def part_resets(rtlil, units, modules):
    """Parts and parents whose rst_n is wired from their unit's rst_n."""
    inputs, instances = read_rtlil(rtlil)
    errors = []
    wired = {}

    def wired_to_unit(module):
        name = unit_of(module)
        if name in units:
            return True
        if name not in wired:
            wired[name] = False
            holders = instances.get(name, [])
            wired[name] = bool(holders) and all(
                connection == "\\" + RESET_PORT and RESET_PORT in inputs[holder]
                and wired_to_unit(holder) for holder, (_, connection) in holders)
        return wired[name]

    parts = []
    for module in modules:
        if module in units:
            continue
        variants = [name for name in inputs if unit_of(name) == module]
        if not variants:
            errors.append(f"layout module {module} is not in the build")
        elif any(RESET_PORT in inputs[name] for name in variants):
            if wired_to_unit(module):
                parts.append(module)
            else:
                errors.append(f"{module}.{RESET_PORT} is not wired from its unit's {RESET_PORT}")
    return parts, errors


# ---------------------------------------------------------------- budgets
def read_sdc():
    text = SDC.read_text()
    values = {name: float(value) for name, value in
              re.findall(r"^set\s+(\w+)\s+(-?\d+(?:\.\d+)?)\s*$", text, re.M)}
    block = re.search(r"^set port_splits \{\n(.*?)^\}", text, re.M | re.S)
    if not block:
        sys.exit(f"port_budget: no port_splits list in {SDC}")
    splits = {}
    for line in block.group(1).splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"\{(\w+)\.(\w+)\s+(\w+)\.(\w+)\s+(\d+)\s+(\d+)\}", line)
        if not match:
            sys.exit(f"port_budget: cannot read split line: {line}")
        sender, out_port, receiver, in_port, out_max, in_max = match.groups()
        splits[((sender, out_port), (receiver, in_port))] = (int(out_max), int(in_max))
    return values, splits


def budgets(classes, pairs, values, splits):
    period = values["clk_period"] - values["clk_uncertainty"]
    wire = values["unit_wire"]
    launch = values["reg_launch"]
    capture = values["flop_capture"]
    errors = []
    used_splits = set()

    # output delays from the receivers, input delays from the driver
    out_max = collections.defaultdict(list)
    in_max = collections.defaultdict(list)
    for sender, receiver in pairs:
        if sender[0] == "sync":
            if receiver[0] != "stage":
                errors.append(f"synchronizer output reaches {receiver[0]}.{receiver[1]}, "
                              f"not a reset stage")
            continue
        if receiver[0] == "stage":
            errors.append(f"reset stage input {receiver[1]} is driven by "
                          f"{sender[0]}.{sender[1]}, not the synchronizer")
            continue
        if sender[0] == "stage":
            if receiver[0] == "chip" or receiver[1] != RESET_PORT:
                errors.append(f"reset stage output reaches {receiver[0]}.{receiver[1]}, "
                              f"not a unit {RESET_PORT}")
            else:
                in_max[receiver].append(("stage", launch + values["reset_tree"]))
            continue
        if sender[0] == "chip" or receiver[0] == "chip":
            if sender[0] != "chip":
                out_max[sender].append(("chip", values["out_max"]))
            if receiver[0] != "chip":
                in_max[receiver].append(("chip", values["in_max"]))
            continue
        out_class = classes[sender]
        in_class = classes[receiver]
        if out_class == "const" or in_class == "unused":
            continue
        if out_class == "reg":
            out_max[sender].append(("reg", period - launch))
            in_max[receiver].append(("reg", launch + wire))
        elif in_class == "flop":
            out_max[sender].append(("flop", wire + capture))
            in_max[receiver].append(("flop", period - capture))
        elif (sender, receiver) in splits:
            split = splits[(sender, receiver)]
            used_splits.add((sender, receiver))
            if split[0] + split[1] < period + wire:
                errors.append(f"split {sender[0]}.{sender[1]} to {receiver[0]}.{receiver[1]} "
                              f"adds up to {split[0] + split[1]} ps, under {period + wire:g}")
            out_max[sender].append(("split", split[0]))
            in_max[receiver].append(("split", split[1]))
        else:
            errors.append(f"not listed: {sender[0]}.{sender[1]} to {receiver[0]}.{receiver[1]} "
                          f"(logic on both sides)")
    for key in sorted(set(splits) - used_splits):
        errors.append(f"listed split has no logic-to-logic connection: "
                      f"{key[0][0]}.{key[0][1]} to {key[1][0]}.{key[1][1]}")
    return out_max, in_max, errors


def check_feedthroughs(through, out_max, in_max, values):
    period = values["clk_period"] - values["clk_uncertainty"]
    errors = []
    for unit, in_port, out_port in sorted(through):
        arrival = max((delay for _, delay in in_max.get((unit, in_port), [])), default=None)
        required = max((delay for _, delay in out_max.get((unit, out_port), [])), default=None)
        if arrival is None or required is None:
            continue
        inside = period - arrival - required
        if inside < values["unit_through"]:
            errors.append(f"{unit} {in_port} to {out_port} passes through the unit "
                          f"with {inside:g} ps inside, under {values['unit_through']:g}")
    return errors


# ---------------------------------------------------------------- output
def write_budget(path, revision, classes, directions, out_max, in_max, values, parts):
    rows = []
    reset_max = values["reg_launch"] + values["reset_tree"]
    for part in parts:
        classes[(part, RESET_PORT)] = "reset"
        directions[(part, RESET_PORT)] = "input"
        in_max[(part, RESET_PORT)] = [("stage", reset_max)]
    for unit, port in sorted(classes):
        if directions[(unit, port)] == "input":
            needs = in_max.get((unit, port))
            delay_min = values["unit_in_min"]
        else:
            needs = out_max.get((unit, port))
            delay_min = values["unit_out_min"]
        # no connection in the block, so the block's own delays stand
        if not needs:
            source = "none"
            delay_max = values["in_max" if directions[(unit, port)] == "input" else "out_max"]
        else:
            source, delay_max = max(needs, key=lambda need: need[1])
            if any(kind == "chip" for kind, _ in needs):
                delay_min = values["in_min" if directions[(unit, port)] == "input" else "out_min"]
        rows.append((unit, port, directions[(unit, port)], classes[(unit, port)],
                     source, f"{delay_max:g}", f"{delay_min:g}"))

    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    lines = ["# " + "=" * 76,
             "# port_budget.tcl : unit port classes and delays",
             "# " + "=" * 76,
             f"# Generated by syn/port_budget.py from the RTL of commit {revision}.",
             "# Do not edit. Rerun the script after an RTL change.",
             "",
             "# unit port direction class driver-or-receiver max_ps min_ps",
             "set port_budget {"]
    for row in rows:
        lines.append("  {" + " ".join(value.ljust(width) for value, width in
                                      zip(row, widths)).rstrip() + "}")
    lines.append("}")
    staging = path.with_suffix(".tmp")
    staging.write_text("\n".join(lines) + "\n")
    staging.replace(path)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="full")
    parser.add_argument("--work", default="build/port_budget")
    parser.add_argument("--output", default=str(OUTPUT))
    args = parser.parse_args()

    work = (ROOT / args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    values, splits = read_sdc()

    top = elaborate(work, args.build)
    instances = {name: cell["type"] for name, cell in top["cells"].items()
                 if not cell["type"].startswith("$") and unit_of(cell["type"]) not in NOT_UNITS}
    netlists = flatten_instances(work, sorted(set(instances.values())))

    classes = {}
    directions = {}
    through = set()
    for module, netlist in netlists.items():
        unit = unit_of(module)
        through.update((unit, in_port, out_port) for in_port, out_port in feedthroughs(netlist))
        for port, port_class in classify(netlist).items():
            classes[(unit, port)] = merge_class(classes.get((unit, port)), port_class)
            directions[(unit, port)] = netlist["ports"][port]["direction"]

    pairs = connections(top)
    out_max, in_max, errors = budgets(classes, pairs, values, splits)
    errors += check_feedthroughs(through, out_max, in_max, values)
    units = {unit for unit, _ in classes}
    for unit in sorted(units):
        if directions.get((unit, RESET_PORT)) == "input" and \
                not any(kind == "stage" for kind, _ in in_max.get((unit, RESET_PORT), [])):
            errors.append(f"{unit}.{RESET_PORT} is not driven by a reset stage")
    parts, part_errors = part_resets(work / "design.il", units, layout_modules())
    errors += part_errors

    revision = git("log", "-1", "--format=%h", "--", "rtl") or "unknown"
    if git("status", "--porcelain", "--", "rtl"):
        revision += " with uncommitted changes"
    for (unit, port), port_class in sorted(classes.items()):
        print(f"{unit:14} {port:22} {directions[(unit, port)]:6} {port_class}")
    for unit, in_port, out_port in sorted(through):
        print(f"{unit:14} {in_port:22} through to {out_port}")
    if errors:
        print("\n".join(errors), file=sys.stderr)
        sys.exit(1)
    for part in parts:
        print(f"{part:14} {RESET_PORT:22} input  reset (part or parent)")
    write_budget(pathlib.Path(args.output), revision, classes, directions,
                 out_max, in_max, values, parts)


if __name__ == "__main__":
    main()
