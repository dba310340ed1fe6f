#!/usr/bin/env python3
# ============================================================================
# liberty_models.py : Verilog cell models from Liberty functions
# ============================================================================
"""Write zero-delay Verilog models of standard cells from Liberty files.

The platform's own Verilog models are built on UDP tables, which Verilator
does not take, so the functions, flip-flop, latch and clock-gate groups of
the Liberty views are turned into plain assignments and always blocks. A
cell whose view holds anything else stops the script. Cells of the LEF files
whose pins are all supplies (tap, fill, decap) get empty models.
"""

import argparse
import gzip
import pathlib
import re
import sys

TOKEN_RE = re.compile(r'\s*(?:(/\*.*?\*/)|("(?:\\.|[^"\\])*")|([{}();:,])|([^\s{}();:,"]+))', re.S)
EXPR_TOKEN_RE = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_]*)|([01])|([!'*&+|^()]))")

# The clock gate latches enable or test enable while the clock is low.
ICG_TABLE = "L L L : - : L , L L H : - : H , L H L : - : H , L H H : - : H , H - - : - : N"


class LibertyError(Exception):
    pass


# ---------------------------------------------------------------- Liberty reader
class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []

    def children(self, kind):
        return [g for g in self.groups if g.kind == kind]


def tokens(text):
    text = text.replace("\\\n", " ")
    position = 0
    while position < len(text):
        match = TOKEN_RE.match(text, position)
        if not match or match.end() == position:
            if text[position:].strip() == "":
                return
            raise LibertyError(f"cannot read Liberty text near: {text[position:position + 40]!r}")
        position = match.end()
        comment, string, punct, word = match.groups()
        if comment:
            continue
        if string is not None:
            yield ("str", string[1:-1])
        elif punct:
            yield ("punct", punct)
        elif word:
            yield ("word", word)


def parse(text):
    stream = list(tokens(text))
    index = 0

    def take():
        nonlocal index
        token = stream[index]
        index += 1
        return token

    def peek():
        return stream[index] if index < len(stream) else (None, None)

    def parse_body(group):
        while True:
            kind, value = take()
            if (kind, value) == ("punct", "}"):
                return
            name = value
            kind, value = take()
            if value == ":":
                # A simple attribute holds one value, and some views end it
                # at the line break instead of a semicolon.
                group.attrs[name] = take()[1]
                if peek() == ("punct", ";"):
                    take()
            elif value == "(":
                args = []
                while peek() != ("punct", ")"):
                    token = take()
                    if token != ("punct", ","):
                        args.append(token[1])
                take()
                if peek() == ("punct", "{"):
                    take()
                    child = Group(name, args)
                    parse_body(child)
                    group.groups.append(child)
                elif peek() == ("punct", ";"):
                    take()
                    group.attrs.setdefault(name, args)
                else:
                    group.attrs.setdefault(name, args)
            else:
                raise LibertyError(f"unexpected {value!r} after {name!r}")

    kind, name = take()
    if name != "library":
        raise LibertyError("no library group")
    take()
    args = []
    while peek() != ("punct", ")"):
        args.append(take()[1])
    take()
    take()
    library = Group("library", args)
    parse_body(library)
    return library


# ---------------------------------------------------------------- expressions
def expression(text, names):
    """Turn a Liberty boolean function into a Verilog expression."""
    out = []
    position = 0
    previous = None
    while position < len(text):
        match = EXPR_TOKEN_RE.match(text, position)
        if not match:
            if text[position:].strip() == "":
                break
            raise LibertyError(f"cannot read function {text!r}")
        position = match.end()
        name, constant, operator = match.groups()
        operand = name or constant
        if operand and previous in ("operand", ")"):
            out.append("&")
        if name:
            if name not in names:
                raise LibertyError(f"function {text!r} names unknown pin {name}")
            out.append(name)
            previous = "operand"
        elif constant:
            out.append("1'b" + constant)
            previous = "operand"
        elif operator == "'":
            raise LibertyError(f"postfix negation in {text!r} is not handled")
        else:
            out.append({"!": "~", "*": "&", "&": "&", "+": "|", "|": "|", "^": "^"}.get(operator, operator))
            previous = ")" if operator == ")" else "operator"
    return " ".join(out).replace("( ", "(").replace(" )", ")").replace("~ ", "~")


# ---------------------------------------------------------------- cell models
def cell_model(cell):
    name = cell.args[0]
    pins = {}
    for pin in cell.children("pin"):
        for pin_name in pin.args:
            pins[pin_name] = pin
    inputs = [p for p, g in pins.items() if g.attrs.get("direction") == "input"]
    outputs = [p for p, g in pins.items() if g.attrs.get("direction") == "output"]
    internal = [p for p, g in pins.items() if g.attrs.get("direction") == "internal"]
    body = []
    state_names = set()

    for ff in cell.children("ff"):
        state, state_bar = ff.args
        state_names |= {state, state_bar}
        known = set(inputs)
        clock = expression(ff.attrs["clocked_on"], known)
        data = expression(ff.attrs["next_state"], known)
        body.append(f"  reg {state};")
        body.append(f"  wire {state}_clock = {clock};")
        events = [f"posedge {state}_clock"]
        clear = preset = None
        if "clear" in ff.attrs:
            clear = expression(ff.attrs["clear"], known)
            body.append(f"  wire {state}_clear = {clear};")
            events.append(f"posedge {state}_clear")
        if "preset" in ff.attrs:
            preset = expression(ff.attrs["preset"], known)
            body.append(f"  wire {state}_preset = {preset};")
            events.append(f"posedge {state}_preset")
        body.append(f"  always @({' or '.join(events)}) begin")
        if clear and preset:
            both = {"L": "1'b0", "H": "1'b1"}.get(ff.attrs.get("clear_preset_var1"))
            if both is None:
                raise LibertyError(f"{name}: clear and preset together need clear_preset_var1 L or H")
            body.append(f"    if ({state}_clear && {state}_preset) {state} <= {both};")
            body.append(f"    else if ({state}_clear) {state} <= 1'b0;")
            body.append(f"    else if ({state}_preset) {state} <= 1'b1;")
            body.append(f"    else {state} <= {data};")
        elif clear:
            body.append(f"    if ({state}_clear) {state} <= 1'b0;")
            body.append(f"    else {state} <= {data};")
        elif preset:
            body.append(f"    if ({state}_preset) {state} <= 1'b1;")
            body.append(f"    else {state} <= {data};")
        else:
            body.append(f"    {state} <= {data};")
        body.append("  end")
        body.append(f"  wire {state_bar} = ~{state};")

    for latch in cell.children("latch"):
        state, state_bar = latch.args
        state_names |= {state, state_bar}
        if "clear" in latch.attrs or "preset" in latch.attrs:
            raise LibertyError(f"{name}: latch with clear or preset is not handled")
        known = set(inputs)
        enable = expression(latch.attrs["enable"], known)
        data = expression(latch.attrs["data_in"], known)
        body.append(f"  reg {state};")
        body.append("  always @* begin")
        body.append(f"    if ({enable}) {state} = {data};")
        body.append("  end")
        body.append(f"  wire {state_bar} = ~{state};")

    tables = cell.children("statetable")
    if tables:
        kind = cell.attrs.get("clock_gating_integrated_cell", "")
        table = " ".join(tables[0].attrs.get("table", "").replace(",", " , ").split())
        if kind != "latch_posedge_precontrol" or table != " ".join(ICG_TABLE.replace(",", " , ").split()):
            raise LibertyError(f"{name}: state table of kind {kind!r} is not handled")
        clock = next(p for p in inputs if pins[p].attrs.get("clock_gate_clock_pin") == "true")
        enable = next(p for p in inputs if pins[p].attrs.get("clock_gate_enable_pin") == "true")
        test = next(p for p in inputs if pins[p].attrs.get("clock_gate_test_pin") == "true")
        state = tables[0].args[1]
        state_names.add(state)
        body.append(f"  reg {state};")
        body.append("  always @* begin")
        body.append(f"    if (!{clock}) {state} = {enable} | {test};")
        body.append("  end")

    for other in ("ff_bank", "latch_bank", "test_cell"):
        if cell.children(other):
            raise LibertyError(f"{name}: {other} group is not handled")

    names = set(inputs) | state_names | set(internal)
    for pin in outputs:
        function = pins[pin].attrs.get("function") or pins[pin].attrs.get("state_function")
        if function is None:
            raise LibertyError(f"{name}: output {pin} has no function")
        body.append(f"  assign {pin} = {expression(function, names)};")

    ports = ", ".join(outputs + inputs)
    lines = [f"module {name} ({ports});"]
    lines += [f"  output {p};" for p in outputs]
    lines += [f"  input {p};" for p in inputs]
    lines += body
    lines.append("endmodule")
    return "\n".join(lines)


def physical_model(name):
    return f"module {name};\nendmodule"


# ---------------------------------------------------------------- physical cells
MACRO_RE = re.compile(r"^MACRO\s+(\S+)\s*$(.*?)^END\s+\1\s*$", re.M | re.S)
PIN_RE = re.compile(r"^\s*PIN\s+(\S+)\s*$(.*?)^\s*END\s+\1\s*$", re.M | re.S)


def physical_cells(path):
    """Names of LEF macros whose every pin is a supply (tap, fill, decap)."""
    names = []
    for match in MACRO_RE.finditer(path.read_text()):
        uses = [re.search(r"\bUSE\s+(\w+)", body) for _, body in PIN_RE.findall(match.group(2))]
        if all(use and use.group(1) in ("POWER", "GROUND") for use in uses):
            names.append(match.group(1))
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", type=pathlib.Path, required=True)
    parser.add_argument("--lef", action="append", default=[], type=pathlib.Path,
                        help="cell LEF file, for empty models of tap, fill and decap cells")
    parser.add_argument("liberty", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    models = []
    seen = set()
    for path in args.liberty:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt") as handle:
            library = parse(handle.read())
        for cell in library.children("cell"):
            name = cell.args[0]
            if name in seen:
                continue
            seen.add(name)
            has_signal_pins = any(p.attrs.get("direction") in ("input", "output") for p in cell.children("pin"))
            models.append(cell_model(cell) if has_signal_pins else physical_model(name))

    for path in args.lef:
        for name in physical_cells(path):
            if name not in seen:
                seen.add(name)
                models.append(physical_model(name))

    header = [
        "// " + "=" * 76,
        f"// {args.output.name} : cell models written by dv/gate/liberty_models.py",
        "// " + "=" * 76,
        "// Generated from " + ", ".join(p.name for p in args.liberty + args.lef) + ".",
        "",
    ]
    args.output.write_text("\n".join(header) + "\n\n".join(models) + "\n")
    print(f"liberty_models: {len(models)} cells to {args.output}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except LibertyError as error:
        print(f"liberty_models: {error}", file=sys.stderr)
        sys.exit(1)
