#!/usr/bin/env python3
import argparse
import re

from cell_assigns import read_flops, read_models

# One instance of every cell that cell_assigns.py rewrites, each pin on its
# own port, in the layout of a Yosys netlist so that the rewrite reads it as
# it reads the flow's output.


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("models", nargs="+")
    parser.add_argument("--flops", help="behavioural flop models, whose flops are sampled instead")
    args = parser.parse_args()
    paths = [args.flops] if args.flops else args.models
    if args.flops:
        models = {cell: [output] for cell, (output, body) in read_flops(paths).items()}
    else:
        models = read_models(paths)

    text = "".join(open(path).read() for path in paths)
    ports, body = [], []
    for cell in sorted(models):
        header = re.search(r"^module\s+" + cell + r"\s*\(([^)]*)\);", text, re.M)
        pins = [pin.split()[-1] for pin in header.group(1).split(",")]
        connections = []
        for pin in pins:
            net = f"{cell}_{pin}"
            direction = "output" if pin in models[cell] else "input"
            ports.append(f"  {direction} {net};")
            connections.append(f"    .{pin}({net})")
        body.append(f"  {cell} u_{cell} (\n" + ",\n".join(connections) + "\n  );")

    names = [line.split()[-1].rstrip(";") for line in ports]
    with open(args.output, "w") as out:
        out.write("module hrt_cell_sample(" + ", ".join(names) + ");\n")
        out.write("\n".join(ports) + "\n")
        out.write("\n".join(body) + "\n")
        out.write("endmodule\n")
    print(f"cell_sample: {len(models)} cells")


if __name__ == "__main__":
    main()
