#!/usr/bin/env python3
import argparse
import json
import pathlib
import re
import sys

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"
MODULE = re.compile(r"^module\s+(" + NAME + r")\s*\(")
INSTANCE = re.compile(r"^  (" + NAME + r")\s+(" + NAME + r")\s*\($")


def fail(message):
    sys.exit(f"hier_split: {message}")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_netlist(path):
    # module name -> (text, [(type, instance)])
    modules = {}
    name = None
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = plain(match.group(1))
                    lines = [line]
                    cells = []
                elif line.strip() and not line.startswith(("/*", "(*", "//")):
                    fail(f"line outside a module in {path}: {line.rstrip()}")
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = ("".join(lines), cells)
                name = None
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("input", "output", "inout", "wire", "assign"):
                cells.append((plain(match.group(1)), plain(match.group(2))))
    if name is not None:
        fail(f"module {name} is not closed in {path}")
    if not modules:
        fail(f"no module in {path}")
    return modules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("out", type=pathlib.Path)
    args = parser.parse_args()

    modules = read_netlist(args.netlist)
    if args.top not in modules:
        fail(f"top module {args.top} is not in {args.netlist}")

    # instances of each module over the whole hierarchy, parents before children
    pending = {name: 0 for name in modules}
    for parent in modules:
        for kind, _ in modules[parent][1]:
            if kind in modules:
                pending[kind] += 1
    count = {name: 0 for name in modules}
    count[args.top] = 1
    ready = [name for name in modules if pending[name] == 0]
    visited = []
    while ready:
        parent = ready.pop()
        visited.append(parent)
        for kind, _ in modules[parent][1]:
            if kind in modules:
                count[kind] += count[parent]
                pending[kind] -= 1
                if pending[kind] == 0:
                    ready.append(kind)
    if len(visited) != len(modules):
        fail("the module hierarchy has a cycle")

    # leaf cells of each module, with its submodules expanded
    cells = {}
    for name in reversed(visited):
        total = 0
        for kind, _ in modules[name][1]:
            total += cells[kind] if kind in modules else 1
        cells[name] = total

    # A repeated block is the outermost module with more than one instance. The search stops at
    # it, so a block's own submodules are timed inside it.
    blocks = {}
    units = {}
    top_cells = 0
    top_modules = set()

    def clocked(module):
        return re.search(r"^\s*input\s+clk\s*;", modules[module][0], re.M) is not None

    def walk(module, path, unit):
        nonlocal top_cells
        top_modules.add(module)
        for kind, instance in modules[module][1]:
            here = f"{path}/{instance}" if path else instance
            owner = unit or here
            if kind not in modules:
                if unit is None:
                    top_cells += 1
                else:
                    units[unit]["cells"] += 1
                continue
            if unit is None:
                units[here] = {"module": kind, "cells": 0, "blocks": {}}
            # a wrapper around one library cell gains nothing from a model of its own, and a block
            # without a clock has no register-bounded path to time alone, so both stay in the parent
            if count[kind] > 1 and cells[kind] > 1 and clocked(kind):
                block = blocks.setdefault(kind, {"count": count[kind], "cells": cells[kind],
                                                 "instances": []})
                block["instances"].append(here)
                placed = units[owner]["blocks"]
                placed[kind] = placed.get(kind, 0) + 1
            else:
                walk(kind, here, owner)

    walk(args.top, "", None)
    for name, block in blocks.items():
        if len(block["instances"]) != block["count"]:
            fail(f"{name} has {block['count']} instances, {len(block['instances'])} found")

    # Blocks take plain names, because a model's cell name and a file name cannot hold the
    # escaped names the frontend gives to copies of one definition.
    renamed = {}
    for name in blocks:
        simple = re.sub(r"\W", "_", name)
        if simple != name and (simple in modules or simple in renamed.values()):
            fail(f"the plain name {simple} of {name} is taken")
        renamed[name] = simple

    def text_of(module):
        text = modules[module][0]
        for old, new in renamed.items():
            escaped = re.escape(old if re.fullmatch(r"[A-Za-z_][\w$]*", old) else "\\" + old)
            text = re.sub(r"^(module |  )" + escaped + r"(?=[\s(])", r"\g<1>" + new, text, flags=re.M)
        return text

    # netlists of the blocks, and of the top without them
    args.out.mkdir(parents=True, exist_ok=True)
    for name in blocks:
        keep = [name]
        for module in keep:
            for kind, _ in modules[module][1]:
                if kind in modules and kind not in keep:
                    keep.append(kind)
        with open(args.out / f"{renamed[name]}.v", "w") as netlist:
            for module in reversed(keep):
                netlist.write(text_of(module))
    with open(args.out / f"{args.top}.v", "w") as netlist:
        for module in visited[::-1]:
            if module in top_modules:
                netlist.write(text_of(module))

    total = top_cells + sum(unit["cells"] for unit in units.values()) \
        + sum(block["count"] * block["cells"] for block in blocks.values())
    if total != cells[args.top]:
        fail(f"cells do not add up: {total} against {cells[args.top]}")
    for name, block in blocks.items():
        block["module"] = name
    summary = {"top": args.top, "cells": cells[args.top], "top_cells": top_cells,
               "units": units, "blocks": {renamed[name]: block for name, block in blocks.items()}}
    for unit in units.values():
        unit["blocks"] = {renamed[name]: count for name, count in unit["blocks"].items()}
    with open(args.out / "hierarchy.json", "w") as out:
        json.dump(summary, out, indent=1, sort_keys=True)
    for name in sorted(blocks):
        block = blocks[name]
        print(f"hier_split: {renamed[name]}: {block['count']} instances of {block['cells']} cells")
    print(f"hier_split: {args.top}: {cells[args.top]} cells, "
          f"{cells[args.top] - sum(b['count'] * b['cells'] for b in blocks.values())} outside the blocks")


if __name__ == "__main__":
    main()
