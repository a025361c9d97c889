#!/usr/bin/env python3
# ============================================================================
# split_netlist.py : unit netlists from the hierarchical netlist
# ============================================================================

import argparse
import re
import sys

CELL_PREFIX = b"sg13g2_"
MACRO_PREFIX = b"RM_IHPSG13_"
INSTANCE = re.compile(rb"^  (\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
KEYWORDS = {b"input", b"output", b"inout", b"wire", b"reg", b"assign", b"always"}


class Module:
    def __init__(self, start):
        self.start = start
        self.end = None
        self.instances = []


def read_modules(path):
    modules = {}
    current = None
    offset = 0
    with open(path, "rb") as netlist:
        for line in netlist:
            if line.startswith(b"module "):
                name = line[7:].split(None, 1)[0].split(b"(", 1)[0]
                current = Module(offset)
                modules[name] = current
            elif line.startswith(b"endmodule"):
                current.end = offset + len(line)
                current = None
            elif current is not None and line.startswith(b"  ") and line[2:3] not in b" (":
                match = INSTANCE.match(line.rstrip(b"\r\n"))
                if match and match.group(1) not in KEYWORDS:
                    current.instances.append((match.group(1), match.group(2)))
            offset += len(line)
    return modules


def unit_instance(modules, top, unit):
    """Instances of UNIT in TOP, only chain 0 where there are two."""
    name = unit.encode()
    found = [(instance, kind) for kind, instance in modules[top].instances
             if kind == name or kind.startswith(b"\\" + name + b"$")]
    if len(found) > 1:
        found = [(instance, kind) for instance, kind in found if b"g_chain[0]." in instance]
    return found


def closure(modules, root, errors):
    """Modules under ROOT in file order, and its cells and macros."""
    seen = set()
    order = [root]
    cells = {}

    def visit(name):
        seen.add(name)
        for kind, _ in modules[name].instances:
            if kind in modules:
                if kind not in seen:
                    order.append(kind)
                    visit(kind)
            elif not kind.startswith((CELL_PREFIX, MACRO_PREFIX)):
                errors.append("%s: no module %s" % (name.decode(), kind.decode()))

    visit(root)

    def count(name):
        if name not in cells:
            total = [0, 0]
            for kind, _ in modules[name].instances:
                if kind in modules:
                    below = count(kind)
                    total = [total[0] + below[0], total[1] + below[1]]
                else:
                    total[kind.startswith(MACRO_PREFIX)] += 1
            cells[name] = total
        return cells[name]

    return sorted(order, key=lambda name: modules[name].start), count(root)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--top", default="nvu_top")
    args = parser.parse_args()

    modules = read_modules(args.netlist)
    top = args.top.encode()
    unfinished = [name.decode() for name, module in modules.items() if module.end is None]
    if unfinished:
        print("no endmodule for %s in %s" % (unfinished[0], args.netlist))
        return 1
    if top not in modules:
        print("no module %s in %s" % (args.top, args.netlist))
        return 1

    failed = False
    with open(args.netlist, "rb") as netlist:
        for unit in args.units:
            found = unit_instance(modules, top, unit)
            if len(found) != 1 or found[0][1] not in modules:
                print("%-10s %d instances in %s, or no module" % (unit, len(found), args.top))
                failed = True
                continue
            instance, root = found[0]

            errors = []
            order, (cells, macros) = closure(modules, root, errors)
            if errors:
                print("\n".join(errors))
                failed = True
                continue

            # Unit module under its plain name
            with open("%s/%s.v" % (args.out, unit), "wb") as out:
                for name in order:
                    netlist.seek(modules[name].start)
                    text = netlist.read(modules[name].end - modules[name].start)
                    if name == root:
                        text = b"module " + unit.encode() + text[7 + len(root):]
                    out.write(text + b"\n")
            print("%-10s %s, %d modules, %d cells, %d macros"
                  % (unit, instance.decode().lstrip("\\"), len(order), cells, macros))

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
