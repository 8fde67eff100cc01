#!/usr/bin/env python3
import argparse
import re
import sys

WIRE = re.compile(r"^\s*wire\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;")
BIT = re.compile(r"^\\(.+)\[(\d+)\]$")
MODULE = re.compile(r"^\s*module\s+(\S+?)\s*\(")

# Synthesis splits internal buses into single-bit wires, and the harness reads each observation
# point as one vector, so every point is gathered from its bits at the end of the top module. The
# logic of the netlist is left as it is, and a point with a bit missing fails the copy.


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--top", default="arx_top")
    parser.add_argument("points", nargs="+", help="NAME:WIDTH")
    args = parser.parse_args()

    wanted = {}
    for point in args.points:
        name, width = point.split(":")
        wanted[name] = int(width)

    vectors = {}
    bits = {name: set() for name in wanted}
    module = None
    top_end = None
    with open(args.netlist) as netlist:
        for number, line in enumerate(netlist):
            match = MODULE.match(line)
            if match:
                module = match.group(1)
                continue
            if module != args.top:
                continue
            if line.strip() == "endmodule":
                top_end = number
                module = None
                continue
            match = WIRE.match(line)
            if not match:
                continue
            name = match.group(3)
            if name in wanted:
                high = int(match.group(1)) if match.group(1) else 0
                low = int(match.group(2)) if match.group(2) else 0
                vectors[name] = (high, low)
                continue
            split = BIT.match(name)
            if split and split.group(1) in wanted:
                bits[split.group(1)].add(int(split.group(2)))

    if top_end is None:
        sys.exit(f"observe: no module {args.top} in {args.netlist}")

    added = []
    failed = False
    for name, width in wanted.items():
        if name in vectors:
            high, low = vectors[name]
            if high - low + 1 != width or low != 0:
                print(f"observe: {name} is [{high}:{low}] in the netlist, expected {width} bits", file=sys.stderr)
                failed = True
            continue
        missing = [index for index in range(width) if index not in bits[name]]
        if missing:
            shown = ", ".join(str(index) for index in missing[:16])
            print(f"observe: {name} lacks {len(missing)} of {width} bits in the netlist ({shown})", file=sys.stderr)
            failed = True
            continue
        parts = ", ".join(f"\\{name}[{index}] " for index in reversed(range(width)))
        added.append(f"  wire [{width - 1}:0] {name};\n")
        added.append(f"  assign {name} = {{{parts}}};\n")
    if failed:
        sys.exit(1)

    with open(args.netlist) as netlist, open(args.out, "w") as out:
        for number, line in enumerate(netlist):
            if number == top_end:
                out.writelines(added)
            out.write(line)
    print(f"observe: {len(wanted)} points in {args.out}")


if __name__ == "__main__":
    main()
