#!/usr/bin/env python3
import argparse
import re
import sys

from cell_assigns import plain

# Copies one module of a hierarchical netlist and every module below it, so
# that a unit of the full design can be checked without reading the rest.
MODULE = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^\s+(\\\S+|\w+)\s+\S+\s*\(\s*$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top", help="module name as the netlist spells it, without the escape")
    parser.add_argument("output")
    args = parser.parse_args()

    modules, children, name = {}, {}, None
    with open(args.netlist) as source:
        for line in source:
            found = MODULE.match(line)
            if found:
                name = found.group(1).lstrip("\\")
                modules[name], children[name] = [], set()
            if name is None:
                continue
            modules[name].append(line)
            instance = INSTANCE.match(line)
            if instance:
                children[name].add(instance.group(1).lstrip("\\"))
            if line.startswith("endmodule"):
                name = None

    if args.top not in modules:
        sys.exit(f"netlist_subtree: no module {args.top} in {args.netlist}")
    kept, pending = [], [args.top]
    while pending:
        module = pending.pop()
        if module in kept:
            continue
        kept.append(module)
        pending.extend(child for child in children[module] if child in modules)
    with open(args.output, "w") as out:
        for module in kept:
            out.writelines(modules[module])
    print(plain(args.top), f"{len(kept)} modules")


if __name__ == "__main__":
    main()
