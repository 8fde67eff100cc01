#!/usr/bin/env python3
import pathlib
import re
import sys


def fail(message):
    sys.exit(f"synth_summary: {message}")


def section(text, title):
    match = re.search(r"Post synthesis " + re.escape(title) + r"\n-+\n(.*?)(?:\n=====|\Z)", text, re.S)
    if not match:
        fail(f"no '{title}' section in the timing report")
    return match.group(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def unit_rows(text):
    match = re.search(r"^unit\tcells\tendpoints\tfailing\tworst setup slack\tstartpoint\tendpoint\n"
                      r"----\n(.*?)^----$", text, re.S | re.M)
    if not match:
        fail("no unit table in the unit timing report")
    rows = []
    for line in match.group(1).splitlines():
        fields = line.split("\t")
        if len(fields) != 7 or not fields[1].isdigit() or not fields[2].isdigit() \
                or not fields[3].isdigit():
            fail(f"unit timing line not understood: {line}")
        if fields[4] != "-" and not re.fullmatch(r"-?\d+(\.\d+)?", fields[4]):
            fail(f"unit timing line not understood: {line}")
        rows.append(fields)
    if not rows:
        fail("the unit table is empty")
    return rows


def main():
    work, name = pathlib.Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / name / "base"
    timing = read(reports / "1_Post_synthesis.rpt")
    stat = read(reports / "synth_stat.txt")
    units = unit_rows(read(reports / "synth_units.rpt"))

    # the hierarchy total comes last when modules are kept
    cells = re.findall(r"^\s+(\d+)\s+[\d.Ee+-]+\s+cells$", stat, re.M)
    areas = re.findall(r"Chip area for (?:top )?module '\\?([^']+)': ([\d.]+)", stat)
    if not cells or not areas:
        fail("no cell count in the statistics report")

    setup = re.search(r"worst slack max (-?[\d.]+)", timing)
    period = re.search(r"rx_clk period_min = ([\d.]+)", timing)
    path = section(timing, "report_checks -path_delay max")
    hold = section(timing, "report_checks -path_delay min")
    start = re.search(r"Startpoint: (\S+)", path)
    end = re.search(r"Endpoint: (\S+)", path)
    arrival = re.search(r"([\d.]+)\s+data arrival time", path)
    hold_slack = re.search(r"(-?[\d.]+)\s+slack", hold)
    if not (setup and period and start and end and arrival and hold_slack):
        fail("timing report not understood")
    depth = len(re.findall(r"^\s+\d+\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+[\d.]+ [\^v] \S+/\S+ \(", path, re.M))

    # the units must account for every cell and for the worst endpoint
    unit_cells = sum(int(row[1]) for row in units)
    if unit_cells != int(cells[-1]):
        fail(f"units hold {unit_cells} cells, the statistics report {cells[-1]}")
    slacks = [float(row[4]) for row in units if row[4] != "-"]
    if not slacks or abs(min(slacks) - float(setup.group(1))) > 0.1:
        fail("the worst unit slack differs from the worst setup slack of the design")

    rows = [
        ("design", name),
        ("cells", cells[-1]),
        ("area, um^2", areas[-1][1]),
        ("worst setup slack, ps (WC)", setup.group(1)),
        ("worst hold slack, ps (BC)", hold_slack.group(1)),
        ("minimum rx_clk period, ps", period.group(1)),
        ("critical path", f"{start.group(1)} -> {end.group(1)}"),
        ("critical path arrival, ps", arrival.group(1)),
        ("critical path cells", str(depth)),
    ]
    for label, value in rows:
        print(f"{label:28} {value}")

    print()
    header = ("unit", "cells", "endpoints", "failing", "worst setup, ps", "worst path")
    table = [(row[0], row[1], row[2], row[3], row[4], f"{row[5]} -> {row[6]}") for row in units]
    widths = [max(len(str(line[column])) for line in [header] + table) for column in range(5)]
    for line in [header] + table:
        print("  ".join(f"{line[column]:>{widths[column]}}" if column else
                        f"{line[column]:{widths[column]}}" for column in range(5)) + "  " + line[5])


if __name__ == "__main__":
    main()
