#!/usr/bin/env python3
import sys


def fail(message):
    sys.exit(f"arc_compare: {message}")


def read(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(str(error))
    if not lines or lines[-1] != "end":
        fail(f"{path} has no end line")
    slacks = {}
    for line in lines[:-1]:
        fields = line.split()
        if len(fields) != 2:
            fail(f"{path}: cannot parse '{line}'")
        slacks[fields[0]] = float(fields[1])
    if not slacks:
        fail(f"{path} has no endpoint")
    return slacks


def main():
    flow, fast = read(sys.argv[1]), read(sys.argv[2])
    if set(flow) != set(fast):
        fail("the two runs time different endpoints")
    changed = [name for name in flow if abs(fast[name] - flow[name]) >= 0.001]
    rows = [
        ("endpoints", str(len(flow))),
        ("worst hold slack, ps (BC as the flow reads it)", f"{min(flow.values()):+.1f}"),
        ("worst hold slack, ps (fast-corner libraries alone)", f"{min(fast.values()):+.1f}"),
        ("endpoints whose slack changes", str(len(changed))),
    ]
    if changed:
        rows.append(("largest change, ps", f"{min(fast[name] - flow[name] for name in changed):+.1f}"))
        rows.append(("least slack of a changed endpoint, ps",
                     f"{min(fast[name] for name in changed):+.1f}"))
    width = max(len(label) for label, _ in rows)
    for label, value in rows:
        print(f"{label.ljust(width)}  {value}")

    # hold met only without the fast library's unconditional arcs
    failing = [name for name in changed if fast[name] < 0 <= flow[name]]
    if failing:
        fail(f"{len(failing)} endpoints fail hold only with the fast-corner libraries alone, "
             f"the first {failing[0]}")


if __name__ == "__main__":
    main()
