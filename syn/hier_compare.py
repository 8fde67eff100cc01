#!/usr/bin/env python3
import pathlib
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?"
# A block timed alone sees no constant at its inputs and takes the slowest slew of all its
# instances, so a model-based figure may sit below the flat one, but never above it.
ROUNDING = 0.05


def fail(message):
    sys.exit(f"hier_compare: {message}")


def main():
    hier = pathlib.Path(sys.argv[1])
    path = hier / "flat.rpt"
    if not path.is_file():
        fail(f"{path} is missing")
    lines = path.read_text().split("\n")
    if "end" not in lines:
        fail(f"{path} has no end line, so its run did not finish")
    lines = lines[:lines.index("end")]
    if lines[:2] != ["compare\tmodule\tpin\tdirection\thierarchical slack\tflat slack", "----"]:
        fail(f"{path} does not open with the comparison table")
    rows = []
    worst = None
    closed = False
    for line in lines[2:]:
        fields = line.split("\t")
        if line == "----":
            closed = True
        elif not closed and len(fields) == 6 and re.fullmatch(NUMBER, fields[4]) \
                and re.fullmatch(NUMBER, fields[5]):
            rows.append(fields)
        elif closed and fields[0] == "worst" and len(fields) == 4 and re.fullmatch(NUMBER, fields[1]):
            worst = float(fields[1])
        else:
            fail(f"line of {path} not understood: {line}")
    if not rows or worst is None:
        fail(f"{path} lacks the comparison or the flat worst slack")

    print(f"{'pin':60} {'direction':9} {'models, ps':>10} {'flat, ps':>10} {'difference':>10}")
    optimistic = 0
    equal = 0
    for _, module, pin, direction, model, flat in rows:
        difference = float(model) - float(flat)
        if difference > ROUNDING:
            optimistic += 1
        elif difference > -0.5:
            equal += 1
        print(f"{pin:60} {direction:9} {float(model):10.1f} {float(flat):10.1f} {difference:+10.1f}")
    print(f"flat worst setup slack of the whole design: {worst:.1f} ps")
    print(f"{equal} of {len(rows)} boundary pins agree within 0.5 ps, "
          f"{len(rows) - equal - optimistic} are pessimistic and {optimistic} optimistic")
    if optimistic:
        fail(f"{optimistic} boundary pins are timed optimistically by the models")


if __name__ == "__main__":
    main()
