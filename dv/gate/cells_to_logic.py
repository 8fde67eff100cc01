#!/usr/bin/env python3
import argparse
import gzip
import re
import sys

# Verilator runs out of memory on the cell instances of the small build, so each instance is
# replaced by its Liberty function, written as a continuous assignment, or by a register for a
# flip-flop. Units keep their module boundaries, so repeated units stay shared.

CELL_START = re.compile(r"^\s+(\w+_ASAP7_75t_\w+)\s+(\S+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")
LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")
LIB_PIN = re.compile(r"^\s*pin\s*\(\s*\"?(\w+)\"?\s*\)")
LIB_FUNCTION = re.compile(r"^\s*function\s*:\s*\"([^\"]*)\"")
NAME = re.compile(r"[A-Za-z_]\w*")

TIES = {"TIEHI": ("H", "1'b1"), "TIELO": ("L", "1'b0")}
FLOP = re.compile(r"^DFFHQx\d+_")


def read_functions(paths):
    functions = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        pin = None
        with opener(path, "rt") as library:
            for line in library:
                match = LIB_CELL.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = LIB_PIN.match(line)
                if match:
                    pin = match.group(1)
                    continue
                match = LIB_FUNCTION.match(line)
                if match and cell and pin:
                    functions.setdefault(cell, {})[pin] = match.group(1)
    return functions


def net(text):
    text = text.strip()
    return f"{text} " if text.startswith("\\") else text


def verilog_of(function, pins, where):
    def substitute(match):
        name = match.group(0)
        if name not in pins:
            sys.exit(f"cells_to_logic: {where} has no connection for input {name}")
        return f"({net(pins[name])})"

    text = NAME.sub(substitute, function)
    return text.replace("!", "~").replace("*", "&").replace("+", "|")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--liberty", nargs="+", required=True)
    args = parser.parse_args()

    functions = read_functions(args.liberty)
    flops = 0
    gates = 0
    with open(args.netlist) as netlist, open(args.out, "w") as out:
        lines = iter(netlist)
        for line in lines:
            if ATTRIBUTE.match(line):
                continue
            start = CELL_START.match(line)
            if not start:
                out.write(line)
                continue
            cell, instance = start.groups()
            pins = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                match = PIN.match(pin_line)
                if not match:
                    sys.exit(f"cells_to_logic: cannot read the pin line {pin_line.strip()!r} of {instance}")
                if match.group(2).strip():
                    pins[match.group(1)] = match.group(2)
            where = f"{cell} {instance}"

            tie = TIES.get(cell.split("x")[0])
            if tie:
                pin, value = tie
                if pin in pins:
                    out.write(f"  assign {net(pins[pin])} = {value};\n")
                gates += 1
                continue

            if FLOP.match(cell):
                for name in ("CLK", "D"):
                    if name not in pins:
                        sys.exit(f"cells_to_logic: {where} has no connection for {name}")
                flops += 1
                state = f"arx_gate_state_{flops}"
                out.write(f"  reg {state};\n")
                out.write(f"  always @(posedge {net(pins['CLK'])}) {state} <= {net(pins['D'])};\n")
                if "Q" in pins:
                    out.write(f"  assign {net(pins['Q'])} = {state};\n")
                continue

            if cell not in functions:
                sys.exit(f"cells_to_logic: no Liberty function for {cell}")
            for pin, function in functions[cell].items():
                if pin in pins:
                    out.write(f"  assign {net(pins[pin])} = {verilog_of(function, pins, where)};\n")
            gates += 1

    print(f"cells_to_logic: {gates} gates and {flops} flip-flops written to {args.out}")


if __name__ == "__main__":
    main()
