#!/usr/bin/env python3
"""Join the unit netlists and the top netlist of a bottom-up run into one netlist."""

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)")
PARAMETERS = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)\s+#\(\s*$")
PARAMETERS_END = re.compile(r"^\s*\)\s+(\\\S+|[A-Za-z_][\w$]*)(\s*\(.*)$")
INSTANCE = re.compile(r"^(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s+(?:\\\S+|[A-Za-z_][\w$]*)\s*\(\s*)$")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def escaped(name):
    """Return a name as a Verilog identifier, followed by a space."""
    if re.fullmatch(r"[A-Za-z_][\w$]*", name):
        return name + " "
    return "\\" + name + " "


def read_modules(path):
    """Return the lines of a netlist and {module name: module text}."""
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as err:
        raise SystemExit(f"netlist: {path}: {err.strerror}") from err
    modules = {}
    name = None
    body = []
    for line in lines:
        match = MODULE.match(line)
        if match:
            name = plain(match.group(1))
            body = [line]
            continue
        if name is not None:
            body.append(line)
            if line.startswith("endmodule"):
                modules[name] = "\n".join(body[1:])
                name = None
    if name is not None:
        raise SystemExit(f"netlist: {path}: module {name} has no endmodule")
    return lines, modules


def rename(lines, names, prefix):
    """Prefix every module in names, at its declaration and at every instance."""
    out = []
    for line in lines:
        match = MODULE.match(line)
        if match and plain(match.group(1)) in names:
            line = "module " + escaped(prefix + plain(match.group(1))) + line[match.end():].lstrip()
        else:
            match = INSTANCE.match(line)
            if match and plain(match.group(2)) in names:
                line = match.group(1) + escaped(prefix + plain(match.group(2))) + match.group(3).lstrip()
        out.append(line)
    return out


def drop_parameters(lines, defined):
    """Drop the parameter values that the top netlist gives its black boxes.

    A black box keeps the unit's own parameter values, which the unit run used
    as well, and the timing tool reads no parameters on an instance.
    """
    out = []
    inside = None
    for line in lines:
        if inside is None:
            match = PARAMETERS.match(line)
            if match and plain(match.group(2)) not in defined:
                inside = match.group(1) + match.group(2) + " "
                continue
            out.append(line)
        else:
            match = PARAMETERS_END.match(line)
            if match:
                out.append(inside + match.group(1) + match.group(2))
                inside = None
    if inside is not None:
        raise SystemExit("netlist: unterminated parameter list in the top netlist")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, help="netlist of the top with the units as black boxes")
    parser.add_argument("--top-name", default="qlb_top")
    parser.add_argument("--unit", action="append", default=[], metavar="MODULE=NETLIST")
    parser.add_argument("--output", required=True)
    parser.add_argument("--modules", required=True, help="list of the modules shared by units")
    args = parser.parse_args()

    units = []
    for item in args.unit:
        unit, _, path = item.partition("=")
        if not unit or not path:
            raise SystemExit(f"netlist: bad --unit '{item}'")
        units.append((unit, path))
    unit_names = {unit for unit, _ in units}

    top_lines, top_modules = read_modules(args.top)
    if args.top_name not in top_modules:
        raise SystemExit(f"netlist: {args.top} does not define {args.top_name}")
    defined = unit_names & set(top_modules)
    if defined:
        raise SystemExit(f"netlist: {args.top} defines units {sorted(defined)}, which must be black boxes")

    # Every unit keeps its own name, and every module below it gets the unit's
    # name as a prefix, so a module name made in two unit runs (a RAM wrapper
    # of the same geometry, a FIFO) cannot bind to the other unit's netlist.
    joined = []
    owners = {}
    for unit, path in units:
        lines, modules = read_modules(path)
        if unit not in modules:
            raise SystemExit(f"netlist: {path} does not define {unit}")
        clash = (unit_names - {unit}) & set(modules)
        if clash:
            raise SystemExit(f"netlist: {path} defines other units {sorted(clash)}")
        below = set(modules) - {unit}
        for name in below:
            owners.setdefault(name, []).append((unit, modules[name]))
        joined += rename(lines, below, unit + "__")
        joined.append("")
    top_below = set(top_modules) - {args.top_name}
    top_lines = drop_parameters(top_lines, set(top_modules))
    joined += rename(top_lines, top_below, args.top_name + "__")

    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(joined) + "\n")

    shared = {name: found for name, found in owners.items() if len(found) > 1}
    with open(args.modules, "w", encoding="utf-8") as handle:
        handle.write(f"{'module':<60} {'same text':>9}  units\n")
        for name in sorted(shared):
            found = shared[name]
            same = "yes" if len({text for _, text in found}) == 1 else "no"
            handle.write(f"{name:<60} {same:>9}  {' '.join(unit for unit, _ in found)}\n")
    print(f"netlist: {len(units)} units joined, {len(shared)} module names shared by units, "
          f"each renamed per unit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
