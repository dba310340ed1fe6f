#!/usr/bin/env python3
# ============================================================================
# gate_swap.py : sources of the block with one unit as netlist
# ============================================================================
"""Write the Verilator sources of the full block with one unit's layout netlist
in place of that unit's RTL.

The netlist replaces the module of the same name, so every instance of the
unit takes it. A netlist has no parameters, so the unit's RTL parameters are
declared on it with their default values, and an instance that overrides one
to another value stops the build. A run built with other values names them
with --params. Instances inside the modules named by --keep-rtl stay RTL, or
only those inside the modules named by --only-in take the netlist, through
renamed copies in the output folder. Bound checkers that target the swapped
module are left out (or stay on its RTL instances only), and those whose
module is no longer instantiated are listed.
"""

import argparse
import collections
import hashlib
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


# ---------------------------------------------------------------- output
# Files are rewritten only when their text changes, so an unchanged swap
# leaves swap.sum, and with it the Verilator build, as it was.
WRITTEN = {}


def write(path, text):
    WRITTEN[path.name] = hashlib.sha256(text.encode()).hexdigest()[:16]
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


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


def parameter_block(module, includes, parameters, built):
    names = [name for name, _ in parameters]

    def as_default(expression):
        for name in names:
            expression = re.sub(rf"\b{name}\b", f"GATE_{name}", expression)
        return expression

    lines = ["", "  // ---------------------------------------------------------------- parameters"]
    lines.append("  // The netlist was built with the GATE_ values. An instance that overrides")
    lines.append("  // a parameter to another value names a module that does not exist, which")
    lines.append("  // stops the build.")
    lines += [f'  `include "{name}"' for name in includes]
    lines += [f"  parameter {name} = {value};" for name, value in parameters]
    lines += [f"  localparam GATE_{name} = {built.get(name, as_default(value))};" for name, value in parameters]
    lines.append("  generate")
    for name, _ in parameters:
        lines.append(f"    if ({name} != GATE_{name}) begin : g_check_{name.lower()}")
        lines.append(f"      {module}_netlist_was_built_with_another_{name} u_stop ();")
        lines.append("    end")
    lines.append("  endgenerate")
    return "\n".join(lines) + "\n"


# ---------------------------------------------------------------- netlist
def prepare_netlist(netlist_text, module, new_name, includes, parameters, built):
    names = MODULE_RE.findall(netlist_text)
    if module not in names:
        raise SwapError(f"netlist has no module {module}")

    # Submodules of a hierarchical netlist take the unit's name as prefix so
    # they cannot collide with RTL modules of the same name.
    renames = {name: f"{new_name}__{name}" for name in names if name != module}
    renames[module] = new_name
    for name, renamed in renames.items():
        if name == renamed:
            continue
        netlist_text = re.sub(rf"^(\s*module\s+){re.escape(name)}\b", rf"\g<1>{renamed}", netlist_text, flags=re.M)
        netlist_text = re.sub(rf"^(\s*){re.escape(name)}(\s+\S+\s*\()", rf"\g<1>{renamed}\g<2>", netlist_text, flags=re.M)

    # Each instance names itself in the test log, which shows where the
    # netlist took the place of the RTL.
    match = re.search(rf"^\s*module\s+{new_name}\b", netlist_text, flags=re.M)
    end = HEADER_END_RE.search(netlist_text, match.end())
    if not end:
        raise SwapError(f"cannot find the end of the port list of {module} in the netlist")
    block = parameter_block(new_name, includes, parameters, built) if parameters else ""
    block += '\n  initial $display("gate netlist %m");\n'
    netlist_text = netlist_text[:end.end()] + block + netlist_text[end.end():]
    return netlist_text, list(renames.values())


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


def copy_with_instances_renamed(root, path, old, new, out):
    text = (root / path).read_text()
    renamed = rename_instances(text, old, new)
    if renamed == text:
        raise SwapError(f"{path} has no instance of {old}")
    copy = out / pathlib.Path(path).name
    write(copy, f"// Copy of {path} with {old} renamed {new}, by dv/gate/gate_swap.py\n" + renamed)
    return copy, renamed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="layout run name, for example asl_hash")
    parser.add_argument("--module", help="RTL module the netlist stands for, by default the unit")
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--params", nargs="*", default=[],
                        help="NAME=VALUE of the layout run, where it differs from the RTL default")
    parser.add_argument("--file-list", default="rtl/asl_full.f")
    parser.add_argument("--sva", nargs="*", default=[])
    scope = parser.add_mutually_exclusive_group()
    scope.add_argument("--keep-rtl", nargs="*", default=[],
                       help="modules whose instances of the module stay RTL")
    scope.add_argument("--only-in", nargs="*", default=[],
                       help="modules whose instances alone take the netlist")
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()
    module = args.module or args.unit
    built = dict(item.split("=", 1) for item in args.params)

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
    for name in [module] + args.keep_rtl + args.only_in:
        if name not in defined:
            raise SwapError(f"no RTL module {name} in {args.file_list}")
        if len(MODULE_RE.findall(texts[defined[name]])) != 1:
            raise SwapError(f"{defined[name]} holds more than one module")
    module_path = defined[module]
    module_text = texts[module_path]
    parameters = module_parameters(module_text)
    unknown = set(built) - {name for name, _ in parameters}
    if unknown:
        raise SwapError(f"{module} has no parameter " + ", ".join(sorted(unknown)))

    # Scoped swaps work on renamed copies in the output folder, and the
    # sources are not touched. With --keep-rtl the RTL module is renamed in
    # the kept parents, and with --only-in the netlist takes the run's name
    # in the chosen parents.
    replaced = {}
    rtl_name = f"{module}_rtl"
    netlist_name = module
    if args.keep_rtl:
        for parent in args.keep_rtl:
            copy, renamed = copy_with_instances_renamed(root, defined[parent], module, rtl_name, args.out)
            replaced[defined[parent]] = [str(copy.resolve())]
            texts[defined[parent]] = strip_comments(renamed)
        copy = args.out / f"{rtl_name}.v"
        write(copy, f"// Copy of {module_path} renamed {rtl_name}, by dv/gate/gate_swap.py\n" +
              re.sub(rf"^(\s*module\s+){module}\b", rf"\g<1>{rtl_name}",
                     (root / module_path).read_text(), flags=re.M))
        replaced[module_path] = [str(copy.resolve())]
        texts[module_path] = strip_comments(copy.read_text())
    elif args.only_in:
        netlist_name = args.unit if args.unit != module else f"{module}_netlist"
        for parent in args.only_in:
            copy, renamed = copy_with_instances_renamed(root, defined[parent], module, netlist_name, args.out)
            replaced[defined[parent]] = [str(copy.resolve())]
            texts[defined[parent]] = strip_comments(renamed)
    else:
        replaced[module_path] = []
        del texts[module_path]

    # Instances in the RTL that remains.
    graph = collections.defaultdict(set)
    for path, text in texts.items():
        modules = list(MODULE_RE.finditer(text))
        for index, match in enumerate(modules):
            end = modules[index + 1].start() if index + 1 < len(modules) else len(text)
            for child in INSTANCE_RE.findall(text[match.end():end]):
                graph[match.group(1)].add(child)
    live = reachable(graph, "asl_top")
    if netlist_name not in live:
        raise SwapError(f"{netlist_name} is not instantiated in the block")

    netlist_text, netlist_modules = prepare_netlist(
        args.netlist.read_text(), module, netlist_name, INCLUDE_RE.findall(module_text), parameters, built)
    netlist_out = args.out / f"{args.unit}_netlist.v"
    write(netlist_out, f"// Written by dv/gate/gate_swap.py from {args.netlist}\n" + netlist_text)

    # Checkers: binds to the swapped module are cut out of a copy of the file,
    # or moved to the renamed RTL copy where one is kept. With --only-in they
    # stay on the module's RTL instances.
    sva_out = []
    left_out = []
    moved = []
    idle = []
    for sva in args.sva:
        text = (root / sva).read_text()
        kept = []
        for bind, piece in split_binds(text):
            if bind and bind[0] == module and args.keep_rtl:
                moved.append(f"{bind[1]} (bound to {rtl_name} only)")
                kept.append(f"// {bind[1]} is bound to the RTL copy only\n" +
                            re.sub(rf"^bind\s+{module}\b", f"bind {rtl_name}", piece))
                continue
            if bind and bind[0] == module and args.only_in:
                moved.append(f"{bind[1]} (bound to the RTL instances of {module} only)")
            elif bind and bind[0] == module:
                left_out.append(f"{bind[1]} (bound to {bind[0]})")
                kept.append(f"// {bind[1]} left out: it names signals inside the swapped {bind[0]}\n")
                continue
            elif bind and bind[0] not in live:
                idle.append(f"{bind[1]} (bound to {bind[0]}, no instance left)")
            kept.append(piece)
        path = args.out / "sva" / pathlib.Path(sva).name
        path.parent.mkdir(parents=True, exist_ok=True)
        write(path, "".join(kept))
        sva_out.append(path)

    sources = [line for line in options]
    for path in files:
        sources += replaced.get(path, [path])
    sources.append(str(netlist_out.resolve()))
    sources += [str(path.resolve()) for path in sva_out]
    write(args.out / "sources.f", "\n".join(sources) + "\n")

    counts = cell_counts(netlist_text, set(netlist_modules))
    physical = sum(n for cell, n in counts.items() if cell.startswith(PHYSICAL_PREFIXES))
    macros = sum(n for cell, n in counts.items() if cell.startswith("fake"))
    total = sum(counts.values())
    if args.keep_rtl:
        scope_text = f"every instance of {module} except those in " + ", ".join(args.keep_rtl)
    elif args.only_in:
        scope_text = f"instances of {module} in " + ", ".join(args.only_in) + " only"
    else:
        scope_text = f"every instance of {module}"

    summary = [
        f"unit            {args.unit}",
        f"netlist         {args.netlist}",
        f"swapped         {scope_text}",
        f"cells           {total} ({macros} macros, {physical} tap, fill or decap)",
        f"parameters      " + (", ".join(f"{n} = {built.get(n, v)}" for n, v in parameters) or "none"),
        f"checkers out    " + (", ".join(left_out) or "none"),
        f"checkers moved  " + (", ".join(moved) or "none"),
        f"checkers idle   " + (", ".join(idle) or "none"),
    ]
    write(args.out / "swap.txt", "\n".join(summary) + "\n")
    write(args.out / "swap.sum", "\n".join(f"{digest} {name}" for name, digest in sorted(WRITTEN.items())) + "\n")
    print("\n".join(summary))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (SwapError, OSError) as error:
        print(f"gate_swap: {error}", file=sys.stderr)
        sys.exit(1)
