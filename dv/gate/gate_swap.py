#!/usr/bin/env python3
# ============================================================================
# gate_swap.py : sources of the block with one unit as netlist
# ============================================================================
"""Write the Verilator sources of the full block with one unit's layout netlist
in place of that unit's RTL.

The netlist replaces the module of the same name, so every instance of the
unit takes it. A netlist has no parameters, so the unit's RTL parameters are
declared on it with their default values, and an instance that overrides one
to another value stops the build. Instances inside the modules named by
--keep-rtl stay RTL, through renamed copies in the output folder. Bound
checkers that target the swapped module are left out (or bound to the RTL
copy only), and those whose module is no longer instantiated are listed.
"""

import argparse
import collections
import pathlib
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\w+)", re.M)
INCLUDE_RE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)
PARAMETER_RE = re.compile(r"\bparameter\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*")
INSTANCE_RE = re.compile(r"^\s*(asl_\w+)\s*(?:#|[A-Za-z_]\w*\s*\()", re.M)
BIND_RE = re.compile(r"^bind\s+(\w+)\s+(\w+)", re.M)
NETLIST_CELL_RE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)
HEADER_END_RE = re.compile(r"\);\s*\n")

PHYSICAL_PREFIXES = ("TAPCELL_", "FILLER", "DECAP")


class SwapError(Exception):
    pass


# ---------------------------------------------------------------- file lists
def read_file_list(path, root, files, options):
    for raw in (root / path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            read_file_list(line[3:].strip(), root, files, options)
        elif line.startswith(("+", "-")):
            options.append(line)
        else:
            files.append(line)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


# ---------------------------------------------------------------- parameters
def default_expression(text, start):
    depth = 0
    position = start
    while position < len(text):
        char = text[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif char in ",;" and depth == 0:
            break
        position += 1
    return " ".join(text[start:position].split())


def module_parameters(text):
    parameters = []
    for match in PARAMETER_RE.finditer(text):
        parameters.append((match.group(1), default_expression(text, match.end())))
    return parameters


def parameter_block(module, includes, parameters):
    names = [name for name, _ in parameters]

    def as_default(expression):
        for name in names:
            expression = re.sub(rf"\b{name}\b", f"GATE_{name}", expression)
        return expression

    lines = ["", "  // ---------------------------------------------------------------- parameters"]
    lines.append("  // The netlist was built with these defaults. An instance that overrides")
    lines.append("  // one to another value names a module that does not exist, which stops")
    lines.append("  // the build.")
    lines += [f'  `include "{name}"' for name in includes]
    lines += [f"  parameter {name} = {value};" for name, value in parameters]
    lines += [f"  localparam GATE_{name} = {as_default(value)};" for name, value in parameters]
    lines.append("  generate")
    for name, _ in parameters:
        lines.append(f"    if ({name} != GATE_{name}) begin : g_check_{name.lower()}")
        lines.append(f"      {module}_netlist_has_default_{name}_only u_stop ();")
        lines.append("    end")
    lines.append("  endgenerate")
    return "\n".join(lines) + "\n"


# ---------------------------------------------------------------- netlist
def prepare_netlist(netlist_text, module, rtl_modules, includes, parameters):
    names = MODULE_RE.findall(netlist_text)
    if module not in names:
        raise SwapError(f"netlist has no module {module}")

    # Submodules of a hierarchical netlist take the unit's name as prefix so
    # they cannot collide with RTL modules of the same name.
    for name in names:
        if name == module:
            continue
        new_name = f"{module}__{name}"
        netlist_text = re.sub(rf"^(\s*module\s+){re.escape(name)}\b", rf"\g<1>{new_name}", netlist_text, flags=re.M)
        netlist_text = re.sub(rf"^(\s*){re.escape(name)}(\s+\S+\s*\()", rf"\g<1>{new_name}\g<2>", netlist_text, flags=re.M)

    # Each instance names itself in the test log, which shows where the
    # netlist took the place of the RTL.
    match = re.search(rf"^\s*module\s+{module}\b", netlist_text, flags=re.M)
    end = HEADER_END_RE.search(netlist_text, match.end())
    if not end:
        raise SwapError(f"cannot find the end of the port list of {module} in the netlist")
    block = parameter_block(module, includes, parameters) if parameters else ""
    block += '\n  initial $display("gate netlist %m");\n'
    netlist_text = netlist_text[:end.end()] + block + netlist_text[end.end():]
    return netlist_text, names


def cell_counts(netlist_text, module_names):
    counts = collections.Counter()
    for cell, _ in NETLIST_CELL_RE.findall(netlist_text):
        if cell in ("module", "input", "output", "inout", "wire", "assign") or cell in module_names:
            continue
        counts[cell] += 1
    return counts


# ---------------------------------------------------------------- bound checkers
def split_binds(text):
    """Return the checker file text cut into (bind target or None, piece)."""
    pieces = []
    position = 0
    for match in BIND_RE.finditer(text):
        end = text.find(");", match.end())
        if end < 0:
            raise SwapError(f"bind of {match.group(1)} has no end")
        pieces.append((None, text[position:match.start()]))
        pieces.append(((match.group(1), match.group(2)), text[match.start():end + 2]))
        position = end + 2
    pieces.append((None, text[position:]))
    return pieces


def reachable(graph, top):
    seen = set()
    stack = [top]
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        seen.add(name)
        stack.extend(graph.get(name, ()))
    return seen


# ---------------------------------------------------------------- main
def rename_instances(text, old, new):
    return re.sub(rf"^(\s*){old}(\s*(?:#|[A-Za-z_]\w*\s*\())", rf"\g<1>{new}\g<2>", text, flags=re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="module name, for example asl_hash")
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--file-list", default="rtl/asl_full.f")
    parser.add_argument("--sva", nargs="*", default=[])
    parser.add_argument("--keep-rtl", nargs="*", default=[],
                        help="modules whose instances of the unit stay RTL")
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    files = []
    options = []
    read_file_list(args.file_list, root, files, options)
    args.out.mkdir(parents=True, exist_ok=True)

    texts = {path: strip_comments((root / path).read_text()) for path in files}
    defined = {}
    for path, text in texts.items():
        for name in MODULE_RE.findall(text):
            defined[name] = path
    if args.unit not in defined:
        raise SwapError(f"no RTL module {args.unit} in {args.file_list}")
    unit_path = defined[args.unit]
    unit_text = texts[unit_path]
    if len(MODULE_RE.findall(unit_text)) != 1:
        raise SwapError(f"{unit_path} holds more than one module")

    # Instances inside the kept modules take a renamed copy of the unit's RTL.
    # Both copies are written to the output folder, and the sources are not
    # touched.
    rtl_name = f"{args.unit}_rtl"
    replaced = {unit_path: []}
    for parent in args.keep_rtl:
        if parent not in defined:
            raise SwapError(f"no RTL module {parent} to keep")
        path = defined[parent]
        if len(MODULE_RE.findall(texts[path])) != 1:
            raise SwapError(f"{path} holds more than one module")
        text = (root / path).read_text()
        renamed = rename_instances(text, args.unit, rtl_name)
        if renamed == text:
            raise SwapError(f"{parent} has no instance of {args.unit}")
        copy = args.out / pathlib.Path(path).name
        copy.write_text(f"// Copy of {path} with {args.unit} renamed {rtl_name}, by dv/gate/gate_swap.py\n" + renamed)
        replaced[path] = [str(copy.resolve())]
        texts[path] = strip_comments(renamed)
    if args.keep_rtl:
        copy = args.out / f"{rtl_name}.v"
        copy.write_text(f"// Copy of {unit_path} renamed {rtl_name}, by dv/gate/gate_swap.py\n" +
                        re.sub(rf"^(\s*module\s+){args.unit}\b", rf"\g<1>{rtl_name}",
                               (root / unit_path).read_text(), flags=re.M))
        replaced[unit_path] = [str(copy.resolve())]
        texts[unit_path] = strip_comments(copy.read_text())
    else:
        del texts[unit_path]

    # Instances in the RTL that remains.
    graph = collections.defaultdict(set)
    for path, text in texts.items():
        modules = list(MODULE_RE.finditer(text))
        for index, match in enumerate(modules):
            end = modules[index + 1].start() if index + 1 < len(modules) else len(text)
            for child in INSTANCE_RE.findall(text[match.end():end]):
                graph[match.group(1)].add(child)
    live = reachable(graph, "asl_top")
    if args.unit not in live:
        raise SwapError(f"{args.unit} is not instantiated in the block outside the kept modules")

    includes = INCLUDE_RE.findall(unit_text)
    parameters = module_parameters(unit_text)
    netlist_text, netlist_modules = prepare_netlist(
        args.netlist.read_text(), args.unit, set(defined), includes, parameters)

    netlist_out = args.out / f"{args.unit}_netlist.v"
    netlist_out.write_text(f"// Written by dv/gate/gate_swap.py from {args.netlist}\n" + netlist_text)

    # Checkers: binds to the swapped module are cut out of a copy of the file,
    # or moved to the renamed RTL copy where one is kept.
    sva_out = []
    left_out = []
    moved = []
    idle = []
    for sva in args.sva:
        text = (root / sva).read_text()
        kept = []
        for bind, piece in split_binds(text):
            if bind and bind[0] == args.unit and args.keep_rtl:
                moved.append(f"{bind[1]} (bound to {rtl_name} only)")
                kept.append(f"// {bind[1]} is bound to the RTL copy only\n" +
                            re.sub(rf"^bind\s+{args.unit}\b", f"bind {rtl_name}", piece))
                continue
            if bind and bind[0] == args.unit:
                left_out.append(f"{bind[1]} (bound to {bind[0]})")
                kept.append(f"// {bind[1]} left out: it names signals inside the swapped {bind[0]}\n")
                continue
            if bind and bind[0] not in live:
                idle.append(f"{bind[1]} (bound to {bind[0]}, no instance left)")
            kept.append(piece)
        path = args.out / "sva" / pathlib.Path(sva).name
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text("".join(kept))
        sva_out.append(path)

    sources = [line for line in options]
    for path in files:
        sources += replaced.get(path, [path])
    sources.append(str(netlist_out.resolve()))
    sources += [str(path.resolve()) for path in sva_out]
    (args.out / "sources.f").write_text("\n".join(sources) + "\n")

    counts = cell_counts(netlist_text, set(netlist_modules))
    physical = sum(n for cell, n in counts.items() if cell.startswith(PHYSICAL_PREFIXES))
    macros = sum(n for cell, n in counts.items() if cell.startswith("fake"))
    total = sum(counts.values())

    summary = [
        f"unit            {args.unit}",
        f"netlist         {args.netlist}",
        f"rtl left out    {unit_path}",
        f"rtl kept in     " + (", ".join(args.keep_rtl) or "none"),
        f"cells           {total} ({macros} macros, {physical} tap, fill or decap)",
        f"parameters      " + (", ".join(f"{n} = {v}" for n, v in parameters) or "none"),
        f"checkers out    " + (", ".join(left_out) or "none"),
        f"checkers moved  " + (", ".join(moved) or "none"),
        f"checkers idle   " + (", ".join(idle) or "none"),
    ]
    (args.out / "swap.txt").write_text("\n".join(summary) + "\n")
    print("\n".join(summary))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (SwapError, OSError) as error:
        print(f"gate_swap: {error}", file=sys.stderr)
        sys.exit(1)
