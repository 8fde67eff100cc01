#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNER_KEYS = {
    "design": str,
    "cells": int,
    "macros": int,
    "area": float,
    "routed_nets": int,
    "unrouted_nets": int,
    "input_ports": int,
    "output_ports": int,
    "ports_missing_delay": int,
    "setup_WC": float,
    "hold_WC": float,
    "setup_BC": float,
    "hold_BC": float,
}
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .*Peak memory: (\d+)KB\.")
READ_LIBERTY = re.compile(r"^read_liberty -corner (\S+) ")
UNMATCHED_ARC = re.compile(r"^\[WARNING STA-1111\] cell (\S+)/\S+ \S+ -> \S+ timing group \S+ "
                           r"not found in cell (\S+)/\S+\.$")


def read_corners(path):
    values = {}
    finished = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if finished:
            raise ValueError(f"{path}:{number}: text after the end line")
        if line == "end":
            finished = True
            continue
        fields = line.split()
        if len(fields) != 2 or fields[0] not in CORNER_KEYS:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        values[fields[0]] = CORNER_KEYS[fields[0]](fields[1])
    if not finished:
        raise ValueError(f"{path}: no end line, the report is incomplete")
    missing = sorted(set(CORNER_KEYS) - set(values))
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return values


def read_drc(path):
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ValueError(f"{path}: no {key}")
    return int(metrics[key])


def read_runs(log_dir):
    seconds = 0.0
    peak = 0
    for log in sorted(log_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = ELAPSED.match(line)
            if not match:
                raise ValueError(f"{log}: cannot parse '{line}'")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
    if seconds == 0:
        raise ValueError(f"{log_dir}: no step times")
    return seconds, peak


def read_arcs(path):
    # STA builds its timing graph from the cells of the first corner read, and times a graph arc
    # that the fast-corner library lacks with its slow-corner tables at BC, which hides hold
    # failures. Arcs found only in the fast-corner library never enter the graph.
    corners = []
    slow_only = 0
    for line in path.read_text(errors="replace").splitlines():
        read = READ_LIBERTY.match(line)
        if read:
            corners.append(read.group(1))
            continue
        if "STA-1111" not in line:
            continue
        match = UNMATCHED_ARC.match(line)
        if not match:
            raise ValueError(f"{path}: cannot parse '{line}'")
        if "_SS_" in match.group(1) and "_FF_" in match.group(2):
            slow_only += 1
        elif not ("_FF_" in match.group(1) and "_SS_" in match.group(2)):
            raise ValueError(f"{path}: unmatched arc between libraries of no known corner: '{line}'")
    if "BC" not in corners or "WC" not in corners:
        raise ValueError(f"{path}: the log does not read the libraries of both corners")
    if corners[0] != "WC":
        raise ValueError(f"{path}: the fast-corner libraries are read first")
    return slow_only


def check_unit(work, unit, name):
    reports = work / "reports" / "asap7" / name / "base"
    logs = work / "logs" / "asap7" / name / "base"
    corners = reports / "7_corners.rpt"
    final = work / "results" / "asap7" / name / "base" / "6_final.odb"
    if not final.exists() or corners.stat().st_mtime < final.stat().st_mtime:
        raise ValueError(f"{corners}: older than the final database or no final database")
    values = read_corners(corners)
    if values["design"] != unit:
        raise ValueError(f"{reports}: design {values['design']}, expected {unit}")
    values["drc"] = read_drc(logs / "5_2_route.json")
    values["seconds"], values["peak_kb"] = read_runs(logs)
    values["slow_only_arcs"] = read_arcs(logs / "7_corners.log")
    misses = []
    if values["unrouted_nets"] != 0:
        misses.append(f"{values['unrouted_nets']} unrouted nets")
    if values["routed_nets"] == 0:
        misses.append("no routed net")
    if values["drc"] != 0:
        misses.append(f"{values['drc']} router DRC violations")
    if values["slow_only_arcs"] != 0:
        misses.append(f"{values['slow_only_arcs']} slow-corner arcs without a fast-corner arc")
    if values["ports_missing_delay"] != 0:
        misses.append(f"{values['ports_missing_delay']} port delays missing")
    for key in ("setup_WC", "hold_WC", "setup_BC", "hold_BC"):
        if values[key] < 0:
            misses.append(f"{key} {values[key]:+.1f} ps")
    return values, misses


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check_layout.py WORK_HOME UNIT=NAME:SIZE...")
    work = Path(sys.argv[1])
    failed = False
    header = ("unit", "size", "cells", "area um2", "setup WC", "hold WC", "setup BC", "hold BC",
              "routed", "unrouted", "DRC", "run min", "peak GB", "result")
    rows = [header]
    for argument in sys.argv[2:]:
        unit, _, rest = argument.partition("=")
        name, _, size = rest.partition(":")
        size = size or "whole"
        try:
            values, misses = check_unit(work, unit, name)
        except (OSError, ValueError) as error:
            failed = True
            rows.append((unit, size) + ("-",) * 11 + ("no result",))
            print(f"check_layout: {unit}: {error}", file=sys.stderr)
            continue
        if misses:
            failed = True
            print(f"check_layout: {unit}: {'; '.join(misses)}", file=sys.stderr)
        rows.append((unit, size, str(values["cells"]), f"{values['area']:.1f}",
                     f"{values['setup_WC']:+.1f}", f"{values['hold_WC']:+.1f}",
                     f"{values['setup_BC']:+.1f}", f"{values['hold_BC']:+.1f}",
                     str(values["routed_nets"]), str(values["unrouted_nets"]), str(values["drc"]),
                     f"{values['seconds'] / 60:.0f}", f"{values['peak_kb'] / 1024 / 1024:.1f}",
                     "miss" if misses else "pass"))
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
