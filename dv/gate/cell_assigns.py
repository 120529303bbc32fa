#!/usr/bin/env python3
import argparse
import re
import sys

# Cells built from gate primitives alone become one assign per output. The
# primitives and the bitwise operators share their four-state tables, so the
# assigns keep the X behaviour of the library models. Flops, macros and cells
# with a UDP stay instances, and module names become plain identifiers so that
# a Verilator configuration file can name them.
GATES = {"and": "&", "or": "|", "xor": "^", "nand": "&", "nor": "|", "xnor": "^"}
GATE_LINE = re.compile(r"^\s*(and|or|xor|nand|nor|xnor|not|buf)\s*(\w*)\s*\(([^;]*)\)\s*;")
CELL_START = re.compile(r"^\s*(\w+_ASAP7_75t_[RLS])\s+(\S+)\s*\(\s*$")


def read_models(paths):
    """Returns {cell: {output: expression over input names}} for primitive-only cells."""
    models = {}
    for path in paths:
        text = open(path).read()
        text = re.sub(r"^primitive.*?^endprimitive", "", text, flags=re.S | re.M)
        text = re.sub(r"\bspecify\b.*?\bendspecify\b", "", text, flags=re.S)
        for match in re.finditer(r"^module\s+(\w+)\s*\(([^)]*)\);(.*?)^endmodule", text, re.S | re.M):
            name, body = match.group(1), match.group(3)
            outputs, inputs, drivers, usable = [], [], {}, True
            for line in body.splitlines():
                line = re.sub(r"//.*", "", line).strip()
                if not line:
                    continue
                head = line.split()[0]
                if head in ("output", "input"):
                    names = [n.strip() for n in line[len(head):].rstrip(";").split(",")]
                    (outputs if head == "output" else inputs).extend(names)
                elif head == "wire":
                    continue
                else:
                    gate = GATE_LINE.match(line)
                    if not gate:
                        usable = False
                        break
                    kind, terms = gate.group(1), [t.strip() for t in gate.group(3).split(",")]
                    drivers[terms[0]] = (kind, terms[1:])
            if usable and outputs and all(o in drivers for o in outputs):
                models[name] = {o: expand(o, drivers, inputs) for o in outputs}
    return models


def expand(net, drivers, inputs):
    if net in inputs:
        return "{" + net + "}"
    if re.fullmatch(r"1'b[01]", net):
        return net
    kind, terms = drivers[net]
    args = [expand(t, drivers, inputs) for t in terms]
    # A buf turns z into x, which a bare assign would pass through
    if kind == "buf":
        return "(" + args[0] + " | 1'b0)"
    if kind == "not":
        return "(~" + args[0] + ")"
    inner = "(" + (" " + GATES[kind] + " ").join(args) + ")"
    return "(~" + inner + ")" if kind in ("nand", "nor", "xnor") else inner


def plain(name):
    return re.sub(r"\W", "_", name.lstrip("\\"))


def parse_pins(text):
    """Splits '.A(x), .B(\\y [3] )' into {pin: connection}."""
    pins, position = {}, 0
    while True:
        start = text.find(".", position)
        if start < 0:
            return pins
        open_at = text.index("(", start)
        pin = text[start + 1:open_at].strip()
        depth, index, escaped = 1, open_at + 1, False
        while depth:
            char = text[index]
            if escaped:
                escaped = not char.isspace()
            elif char == "\\":
                escaped = True
            elif char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            index += 1
        pins[pin] = text[open_at + 1:index - 1].strip()
        position = index


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("models", nargs="+")
    parser.add_argument("--kept-models", required=True,
                        help="files that must model every cell left as an instance")
    args = parser.parse_args()
    models = read_models(args.models)

    names = {}
    with open(args.netlist) as source:
        for line in source:
            found = re.match(r"^module\s+(\\\S+)", line)
            if found:
                names[found.group(1)] = plain(found.group(1))

    rewritten = kept = 0
    kept_types = {}
    with open(args.netlist) as source, open(args.output, "w") as out:
        cell = None
        for line in source:
            if cell is not None:
                cell[2].append(line)
                if line.strip() != ");":
                    continue
                kind, instance, lines = cell
                cell = None
                pins = parse_pins("".join(lines[1:-1]))
                for output, expression in models[kind].items():
                    target = pins.get(output, "")
                    if target:
                        body = re.sub(r"\{(\w+)\}", lambda m: "(" + pins[m.group(1)] + " )", expression)
                        out.write("  assign " + target + " = " + body + ";\n")
                rewritten += 1
                continue
            start = CELL_START.match(line)
            if start and start.group(1) in models:
                cell = (start.group(1), start.group(2), [line])
                continue
            if start:
                kept += 1
                kept_types[start.group(1)] = kept_types.get(start.group(1), 0) + 1
            if line.lstrip().startswith("(*"):
                continue
            head = line.split(None, 1)
            if head and head[0] in names:
                line = line.replace(head[0], names[head[0]], 1)
            elif head and head[0] == "module":
                name = line.split()[1]
                if name in names:
                    line = line.replace(name, names[name], 1)
            out.write(line)
    if cell is not None:
        sys.exit("cell_assigns: netlist ends inside a cell instance")
    modelled = set()
    for path in args.kept_models.split(","):
        modelled.update(re.findall(r"^module\s+(\w+)", open(path).read(), re.M))
    missing = sorted(set(kept_types) - modelled)
    if missing:
        sys.exit("cell_assigns: no model for " + ", ".join(missing))
    kinds = ", ".join(f"{kind} {count}" for kind, count in sorted(kept_types.items()))
    print(f"cells rewritten {rewritten}, kept {kept} ({kinds})")


if __name__ == "__main__":
    main()
