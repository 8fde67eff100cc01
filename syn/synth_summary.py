#!/usr/bin/env python3
import pathlib
import re
import sys


def section(text, title):
    match = re.search(r"Post synthesis " + re.escape(title) + r"\n-+\n(.*?)(?:\n=====|\Z)", text, re.S)
    if not match:
        sys.exit(f"synth_summary: no '{title}' section in the timing report")
    return match.group(1)


def main():
    work, name = pathlib.Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / name / "base"
    timing = (reports / "1_Post_synthesis.rpt").read_text()
    stat = (reports / "synth_stat.txt").read_text()

    # the hierarchy total comes last when modules are kept
    cells = re.findall(r"^\s+(\d+)\s+[\d.Ee+-]+\s+cells$", stat, re.M)
    areas = re.findall(r"Chip area for (?:top )?module '\\?([^']+)': ([\d.]+)", stat)
    if not cells or not areas:
        sys.exit("synth_summary: no cell count in the statistics report")

    setup = re.search(r"worst slack max (-?[\d.]+)", timing)
    period = re.search(r"period_min = ([\d.]+)", timing)
    path = section(timing, "report_checks -path_delay max")
    hold = section(timing, "report_checks -path_delay min")
    start = re.search(r"Startpoint: (\S+)", path)
    end = re.search(r"Endpoint: (\S+)", path)
    arrival = re.search(r"([\d.]+)\s+data arrival time", path)
    hold_slack = re.search(r"(-?[\d.]+)\s+slack", hold)
    if not (setup and period and start and end and arrival and hold_slack):
        sys.exit("synth_summary: timing report not understood")
    depth = len(re.findall(r"^\s+\d+\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+[\d.]+ [\^v] \S+/\S+ \(", path, re.M))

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


if __name__ == "__main__":
    main()
