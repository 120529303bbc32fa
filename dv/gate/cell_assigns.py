#!/usr/bin/env python3
import argparse
import re
import sys

# Cells built from gate primitives alone become one assign per output. The
# primitives and the bitwise operators share their four-state tables, so the
# assigns keep the X behaviour of the library models. Flops, macros and cells
# with a UDP stay instances, and module names become plain identifiers so that
# a Verilator configuration file can name them. With --always-flops every flop
# that has a behavioural model is written as a reg named after its instance,
# the always block of the model and an assign of the reg to the output net.
GATES = {"and": "&", "or": "|", "xor": "^", "nand": "&", "nor": "|", "xnor": "^"}
GATE_LINE = re.compile(r"^\s*(and|or|xor|nand|nor|xnor|not|buf)\s*(\w*)\s*\(([^;]*)\)\s*;")
CELL_START = re.compile(r"^\s*(\w+_ASAP7_75t_[RLS])\s+(\S+)\s*\(\s*$")
DECLARATION = re.compile(r"^\s*(?:wire|reg|input|output|inout)\b(?:\s*\[[^]]*\])?\s*(\\\S+|\w+)")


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


def read_flops(paths):
    """Returns {cell: (output, body)} for behavioural flops with one output reg."""
    flops = {}
    for path in paths:
        text = re.sub(r"//.*", "", open(path).read())
        for match in re.finditer(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M):
            outputs = re.findall(r"\boutput\s+reg\s+(\w+)", match.group(2))
            if len(outputs) == 1 and re.search(r"\balways\b", match.group(3)):
                lines = [line for line in match.group(3).splitlines() if line.strip()]
                flops[match.group(1)] = (outputs[0], "\n".join(lines) + "\n")
    return flops


def flop_always(kind, instance, pins, flops, declared):
    """Writes one flop as a reg, the always block of its model and an assign of its output."""
    output, body = flops[kind]
    state = instance.rstrip() + "." + output
    state = (state if state.startswith("\\") else "\\" + state) + " "
    if state.strip() in declared:
        sys.exit(f"cell_assigns: {state.strip()} is already a net of the netlist")
    names = {output: state}
    names.update({pin: "(" + connection + " )" for pin, connection in pins.items() if pin != output})
    body = re.sub(r"\b\w+\b", lambda m: names.get(m.group(0), m.group(0)), body)
    text = "  reg " + state + ";\n" + body
    if pins.get(output):
        text += "  assign " + pins[output] + " = " + state + ";\n"
    return text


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
    parser.add_argument("--always-flops", action="store_true",
                        help="write every flop with a behavioural model in --kept-models as its always block")
    args = parser.parse_args()
    models = read_models(args.models)
    flops = read_flops(args.kept_models.split(",")) if args.always_flops else {}

    names = {}
    with open(args.netlist) as source:
        for line in source:
            found = re.match(r"^module\s+(\\\S+)", line)
            if found:
                names[found.group(1)] = plain(found.group(1))

    rewritten = kept = always = 0
    kept_types = {}
    declared = set()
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
                if kind in flops:
                    out.write(flop_always(kind, instance, pins, flops, declared))
                    always += 1
                    continue
                for output, expression in models[kind].items():
                    target = pins.get(output, "")
                    if target:
                        body = re.sub(r"\{(\w+)\}", lambda m: "(" + pins[m.group(1)] + " )", expression)
                        out.write("  assign " + target + " = " + body + ";\n")
                rewritten += 1
                continue
            start = CELL_START.match(line)
            if start:
                if start.group(1) not in models:
                    kept += 1
                    kept_types[start.group(1)] = kept_types.get(start.group(1), 0) + 1
                if start.group(1) in models or start.group(1) in flops:
                    cell = (start.group(1), start.group(2), [line])
                    continue
            declaration = DECLARATION.match(line)
            if declaration:
                declared.add(declaration.group(1))
            elif line.startswith("module"):
                declared = set()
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
    written = f", {always} as always blocks" if args.always_flops else ""
    print(f"cells rewritten {rewritten}, kept {kept} ({kinds}){written}")


if __name__ == "__main__":
    main()
