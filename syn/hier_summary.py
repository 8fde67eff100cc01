#!/usr/bin/env python3
import json
import pathlib
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?"


def fail(message):
    sys.exit(f"hier_summary: {message}")


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def head(path):
    # the tab-separated lines a timing script writes ahead of its path reports
    lines = read(path).split("\n")
    if "end" not in lines:
        fail(f"{path} has no end line, so its run did not finish")
    return lines[:lines.index("end")]


def field(lines, label, path, pattern=NUMBER):
    for line in lines:
        fields = line.split("\t")
        if fields[0] == label:
            if len(fields) != 2 or not re.fullmatch(pattern, fields[1]):
                fail(f"line of {path} not understood: {line}")
            return fields[1]
    fail(f"no '{label}' line in {path}")


def table(lines, title, columns, path):
    # a header line, a ---- line, rows and a closing ---- line
    try:
        start = lines.index("\t".join(title))
    except ValueError:
        fail(f"no '{title[0]}' table in {path}")
    if start + 1 >= len(lines) or lines[start + 1] != "----":
        fail(f"table '{title[0]}' of {path} is not opened")
    rows = []
    for line in lines[start + 2:]:
        if line == "----":
            return rows
        fields = line.split("\t")
        if len(fields) != len(columns):
            fail(f"line of {path} not understood: {line}")
        for value, pattern in zip(fields, columns):
            if pattern and not re.fullmatch(pattern, value):
                fail(f"line of {path} not understood: {line}")
        rows.append(fields)
    fail(f"table '{title[0]}' of {path} is not closed")


def path_line(lines, label, path):
    for line in lines:
        fields = line.split("\t")
        if fields[0] == label:
            if len(fields) != 4 or not (fields[1] == "-" or re.fullmatch(NUMBER, fields[1])):
                fail(f"line of {path} not understood: {line}")
            return None if fields[1] == "-" else float(fields[1]), fields[2], fields[3]
    fail(f"no '{label}' line in {path}")


def ps(value):
    return "-" if value is None else f"{value:+,.0f}"


def print_table(header, rows):
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(f"{row[column]:{widths[column]}}" if column == 0 else
                        f"{row[column]:>{widths[column]}}" for column in range(len(header))).rstrip())


def main():
    hier, stat_path = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2])
    layout = json.loads(read(hier / "netlists" / "hierarchy.json"))
    top = layout["top"]
    failures = []

    # cells against the synthesis statistics
    stat = read(stat_path)
    totals = re.findall(r"^\s+(\d+)\s+[\d.Ee+-]+\s+cells$", stat, re.M)
    if not totals:
        fail(f"no cell count in {stat_path}")
    if int(totals[-1]) != layout["cells"]:
        fail(f"the netlist holds {layout['cells']} cells, {stat_path} {totals[-1]}")

    # every repeated block alone
    blocks = {}
    for name, block in sorted(layout["blocks"].items()):
        path = hier / "blocks" / f"{name}.rpt"
        lines = head(path)
        if field(lines, "block", path, r"\S+") != name:
            fail(f"{path} is not the report of {name}")
        blocks[name] = {
            "slew": float(field(lines, "input slew", path)),
            "internal": path_line(lines, "internal", path),
            "inputs": path_line(lines, "inputs", path),
            "outputs": path_line(lines, "outputs", path),
        }
        internal = blocks[name]["internal"][0]
        if internal is not None and internal < 0:
            failures.append(f"block {name} fails setup inside by {-internal:.1f} ps")

    # the top with the models in place of the blocks
    path = hier / "top.rpt"
    lines = head(path)
    if field(lines, "top", path, r"\S+") != top:
        fail(f"{path} is not the report of {top}")
    below = int(field(lines, "models below the top slew", path, r"\d+"))
    if below:
        failures.append(f"{below} model inputs see a slower slew at the top than at extraction")
    units = table(lines, ("unit", "endpoints", "failing", "worst setup slack", "startpoint", "endpoint"),
                  (r"\S+", r"\d+", r"\d+", NUMBER, r"\S+", r"\S+"), path)
    boundary = table(lines, ("boundary", "module", "pin", "direction", "slack"),
                     ("boundary", r"\S+", r"\S+", "input|output", NUMBER), path)
    budgets = table(lines, ("budget", "module", "latest input arrival", "longest output delay"),
                    ("budget", r"\S+", NUMBER, NUMBER), path)
    budgets = {row[1]: (float(row[2]), float(row[3])) for row in budgets}
    if set(budgets) != set(blocks):
        fail(f"the budget table of {path} does not list every block")
    limits = table(lines, ("limit", "kind", "pin", "value", "limit", "net"),
                   ("limit", "(?:reset-)?(?:slew|capacitance)", r"\S+", NUMBER, NUMBER, r"\S+"), path)
    slew_count = int(field(lines, "model pins over the slew limit", path, r"\d+"))
    cap_count = int(field(lines, "drivers of model pins over the capacitance limit", path, r"\d+"))
    reset_slew_count = int(field(lines, "model pins of reset nets over the slew limit", path, r"\d+"))
    reset_cap_count = int(field(lines, "drivers of reset nets over the capacitance limit", path, r"\d+"))
    counted = slew_count + cap_count + reset_slew_count + reset_cap_count
    if counted != len(limits):
        fail(f"{path} counts {counted} limit failures and lists {len(limits)}")
    top_worst = {row[0]: (float(row[3]), row[4], row[5]) for row in units}
    for row in units:
        if int(row[2]) > 0:
            failures.append(f"{row[2]} top-level endpoints of {row[0]} fail setup, worst {row[3]} ps")

    # steps, in the order they ran
    steps = []
    for line in read(hier / "steps.tsv").splitlines():
        fields = line.split("\t")
        if len(fields) != 5 or not re.fullmatch(r"\d+", fields[1]) \
                or not re.fullmatch(NUMBER, fields[2]) or not re.fullmatch(NUMBER + "|-", fields[3]) \
                or not re.fullmatch(r"-?\d+", fields[4]):
            fail(f"line of {hier / 'steps.tsv'} not understood: {line}")
        if fields[4] != "0":
            failures.append(f"step {fields[0]} ended with status {fields[4]}")
        steps.append(fields)
    names = [step[0] for step in steps]
    for needed in ["netlist", "split", "top-first", "top"] + [f"blocks {name}" for name in blocks]:
        if needed not in names:
            fail(f"no step '{needed}' in {hier / 'steps.tsv'}")

    # figures
    top_level = min(value[0] for value in top_worst.values())
    internals = [block["internal"][0] for block in blocks.values() if block["internal"][0] is not None]
    worst = min([top_level] + internals)
    print(f"{'design':34} {top}")
    print(f"{'cells':34} {layout['cells']:,}")
    print(f"{'cells outside the repeated blocks':34} "
          f"{layout['cells'] - sum(b['count'] * b['cells'] for b in layout['blocks'].values()):,}")
    print(f"{'worst setup slack, top-level paths':34} {ps(top_level)} ps")
    print(f"{'worst setup slack inside a block':34} {ps(min(internals) if internals else None)} ps")
    print(f"{'worst setup slack':34} {ps(worst)} ps")
    print()

    rows = []
    for unit, entry in sorted(layout["units"].items()):
        cells = entry["cells"] + sum(layout["blocks"][name]["cells"] * count
                                     for name, count in entry["blocks"].items())
        inside = [blocks[name]["internal"][0] for name in entry["blocks"]
                  if blocks[name]["internal"][0] is not None]
        here = top_worst.get(unit, (None,))[0]
        figures = [value for value in [here] + inside if value is not None]
        rows.append((unit, entry["module"], f"{cells:,}", ps(here), ps(min(inside) if inside else None),
                     ps(min(figures) if figures else None)))
    rows.append((top, "top-level cells", f"{layout['top_cells']:,}", ps(top_worst.get(top, (None,))[0]),
                 "-", ps(top_worst.get(top, (None,))[0])))
    print_table(("unit", "module", "cells", "top-level, ps", "in blocks, ps", "worst, ps"), rows)
    print()

    rows = []
    for name, block in blocks.items():
        entry = layout["blocks"][name]
        rows.append((name, entry["count"], f"{entry['cells']:,}", f"{block['slew']:.1f}",
                     ps(block["internal"][0]), ps(block["inputs"][0]), ps(block["outputs"][0]),
                     f"{budgets[name][0]:.0f}", f"{budgets[name][1]:.0f}"))
    print_table(("repeated block", "instances", "cells each", "input slew, ps", "internal, ps",
                 "inputs at budget, ps", "outputs at budget, ps", "top arrival at inputs, ps",
                 "top delay after outputs, ps"), rows)
    print()

    for unit, (slack, start, end) in sorted(top_worst.items()):
        print(f"worst top-level path of {unit}: {start} -> {end}, {ps(slack)} ps")
    for name, block in blocks.items():
        slack, start, end = block["internal"]
        if slack is not None:
            print(f"worst path inside {name}: {start} -> {end}, {ps(slack)} ps")
    print()

    print_table(("boundary pin", "direction", "slack at the top, ps"),
                [(row[2], row[3], ps(float(row[4]))) for row in boundary])
    print()

    # limit failures by block, with the nets that carry them
    print(f"model pins over the slew limit: {slew_count}")
    print(f"drivers of model pins over the capacitance limit: {cap_count}")
    print(f"model pins of reset nets over the slew limit, left to layout: {reset_slew_count}")
    print(f"drivers of reset nets over the capacitance limit, left to layout: {reset_cap_count}")
    instances = {path: name for name, block in layout["blocks"].items() for path in block["instances"]}
    groups = {}
    for _, kind, pin, value, limit, net in limits:
        owner = instances.get(pin.rsplit("/", 1)[0], "driver") if kind.endswith("slew") else "driver"
        group = groups.setdefault((kind, owner), {"pins": 0, "worst": 0.0, "limit": limit, "nets": {}})
        group["pins"] += 1
        group["worst"] = max(group["worst"], float(value))
        group["nets"][net] = max(group["nets"].get(net, 0.0), float(value))
    for (kind, owner), group in sorted(groups.items()):
        nets = sorted(group["nets"], key=lambda net: -group["nets"][net])
        reset = "reset nets, " if kind.startswith("reset-") else ""
        if kind.endswith("slew"):
            where = f"{reset}slew over {group['limit']} ps: {group['pins']} pins of {owner}"
        else:
            where = f"{reset}capacitance over the driver's limit: {group['pins']} drivers of model inputs"
        print(f"  {where}, worst {group['worst']:.1f}, on {len(nets)} nets, "
              f"the worst {', '.join(nets[:6])}")
    if limits:
        print(f"  every pin and net is listed in {path}")
    print()

    print_table(("step", "seconds", "peak RSS, GB", "cgroup peak, GB"),
                [(step[0], step[1], step[2], step[3]) for step in steps])

    if failures:
        print()
        for failure in failures:
            print(f"FAIL: {failure}")
        sys.exit(1)


if __name__ == "__main__":
    main()
