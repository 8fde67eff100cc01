#!/usr/bin/env python3
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "build", "test", "ci", "waiver", "note"]

HEADER = """\
# Deliberate one-line faults for mutation testing. Each row is applied to a copy of rtl/ under
# build/mutants/ and never to the product. Rows are drawn by scripts/draw_mutants.py and leave the
# table only when they do not build or their line is gone. Later draws append rows.
"""

SKIP_UNITS = {"include", "common", "top", "sva"}

# a statement in control logic mentions state, a flag, a counter or a branch
CONTROL = re.compile(
    r"^(if|else|case)\b|state|valid|count|timer|enable|\ben_|commit|lock|restart|hold|track"
    r"|timeout|link_up|sig_det|trans|done|start|wrap|freeze"
)

DECLARATION = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|integer|genvar|function|endfunction|for\b"
    r"|generate|endgenerate|endcase|(begin|end)\s*$|default:?\s*$|`|\)|\.|//)"
)

SIZED = re.compile(r"\b(\d+)'([sS]?)([dDbBhH])([0-9a-fA-F_]+)\b")


def expression_start(text):
    if re.match(r"(if|else if|case)\b", text):
        return 0
    match = re.match(r"(assign\s+|(wire|reg)\b[^=;]*?)?[\w\[\]\s+:*\-{},.`()]+?\s(<=|=)\s", text)
    if match:
        return match.end()
    return 0


# binary operators are matched with a space on each side, as the formatter writes them
def op_swap(old, new):
    def apply(text, start):
        at = text.find(f" {old} ", start)
        if at < 0:
            return None
        return text[:at] + f" {new} " + text[at + len(old) + 2:]

    return apply


def op_drop_not(text, start):
    for at in range(start, len(text)):
        if text[at] == "~" and text[at + 1:at + 2] not in ("^", "&", "|"):
            return text[:at] + text[at + 1:]
        if text[at] == "!" and text[at + 1:at + 2] != "=":
            return text[:at] + text[at + 1:]
    return None


def op_constant(text, start):
    for match in SIZED.finditer(text, start):
        width, signed, base, digits = match.groups()
        radix = {"d": 10, "b": 2, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        changed = value ^ 1 if radix == 2 else value + 1
        if changed >= 1 << int(width):
            changed = value - 1
        if changed < 0:
            continue
        digits_new = format(changed, {2: "b", 10: "d", 16: "x"}[radix])
        return text[:match.start()] + f"{width}'{signed}{base}{digits_new}" + text[match.end():]
    return None


def op_swap_mux(text, start):
    body = text[start:]
    if body.count("?") != 1:
        return None
    flat = re.sub(r"\[[^\[\]]*\]", lambda m: "#" * len(m.group(0)), body)
    flat = re.sub(r"\{[^{}]*\}", lambda m: "#" * len(m.group(0)), flat)
    question = flat.find("?")
    colon = flat.find(":", question)
    if colon < 0 or flat.count(":") != 1:
        return None
    end = flat.find(";", colon)
    if end < 0:
        return None
    first = body[question + 1:colon].strip()
    second = body[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return text[:start] + body[:question + 1] + f" {second} : {first}" + body[end:]


OPERATORS = [
    ("eq-to-ne", op_swap("==", "!=")),
    ("ne-to-eq", op_swap("!=", "==")),
    ("land-to-lor", op_swap("&&", "||")),
    ("lor-to-land", op_swap("||", "&&")),
    ("and-to-or", op_swap("&", "|")),
    ("or-to-and", op_swap("|", "&")),
    ("add-to-sub", op_swap("+", "-")),
    ("sub-to-add", op_swap("-", "+")),
    ("lt-to-le", op_swap("<", "<=")),
    ("gt-to-ge", op_swap(">", ">=")),
    ("ge-to-gt", op_swap(">=", ">")),
    ("le-to-lt", op_swap("<=", "<")),
    ("drop-not", op_drop_not),
    ("constant-off-by-one", op_constant),
    ("swap-mux", op_swap_mux),
    ("ashr-to-lshr", op_swap(">>>", ">>")),
    ("xor-to-xnor", op_swap("^", "~^")),
]


def unit_files(root, file_list):
    files = []
    for entry in (root / file_list).read_text().split():
        if entry.startswith("+"):
            continue
        parts = pathlib.PurePosixPath(entry).parts
        if len(parts) >= 3 and parts[0] == "rtl" and parts[1] not in SKIP_UNITS:
            files.append(entry)
    return files


def candidates(root, files):
    found = []
    for path in files:
        lines = (root / path).read_text().splitlines()
        for number, line in enumerate(lines, 1):
            text = line.strip()
            if not text or DECLARATION.match(text):
                continue
            if re.match(r"(wire|reg)\b", text) and " = " not in text:
                continue
            start = expression_start(text)
            if not any(apply(text, start) for _, apply in OPERATORS):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            found.append((path, number, kind))
    return found


def shuffle(keys, count, seed):
    if not keys or count <= 0:
        return []
    source = tempfile.NamedTemporaryFile(prefix="arx_shuf_", dir="/tmp", delete=False)
    with source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    result = subprocess.run(
        ["shuf", f"--random-source={source.name}", "-n", str(count)],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    pathlib.Path(source.name).unlink()
    return result.stdout.split()


def lint(root, unit, files, replace=None):
    with tempfile.TemporaryDirectory(prefix="arx_mutant_lint_", dir="/tmp") as scratch:
        copies = []
        for path in files:
            target = pathlib.Path(scratch) / path
            target.parent.mkdir(parents=True, exist_ok=True)
            lines = (root / path).read_text().splitlines(keepends=True)
            if replace and replace[0] == path:
                line = lines[replace[1] - 1]
                indent = line[:len(line) - len(line.lstrip())]
                lines[replace[1] - 1] = indent + replace[2] + "\n"
            target.write_text("".join(lines))
            copies.append(str(target))
        # the smallest lane count keeps the wide units quick to lint
        top = (root / f"rtl/{unit}/arx_{unit}.v").read_text()
        size = ["-GLANES=36"] if re.search(r"parameter\s+integer\s+LANES\b", top) else []
        command = [
            "verilator", "--lint-only", "-Wall", "--assert", f"-I{root / 'rtl/include'}",
            "--top-module", f"arx_{unit}", *size, *copies,
        ]
        result = subprocess.run(command, capture_output=True, text=True)
        messages = set()
        for message in result.stderr.splitlines():
            if message.startswith("%"):
                messages.add(re.sub(r"/tmp/arx_mutant_lint_\w+/", "", message))
        return result.returncode, messages


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="draw one-line RTL faults into the mutant table")
    parser.add_argument("--root", default=".")
    parser.add_argument("--files", default="rtl/arx_rx.f")
    parser.add_argument("--checkers", default="rtl/arx_sva.f")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, help="rows in control logic, half of --count by default")
    parser.add_argument("--seed", default="argali-rx")
    parser.add_argument("--ci-units", default="", help="units whose own tests pass, comma separated")
    parser.add_argument("--test", action="append", default=[],
                        help="UNIT=BUILD_TARGET=COMMAND, the test that judges a unit's mutants")
    arguments = parser.parse_args()

    root = pathlib.Path(arguments.root).resolve()
    table = root / arguments.table
    tests = {}
    for entry in arguments.test:
        unit, build, command = entry.split("=", 2)
        tests[unit] = (build, command)
    ci_units = {unit for unit in arguments.ci_units.split(",") if unit}

    rows = read_table(table)
    used = {(row["file"], int(row["line"])) for row in rows}
    files = unit_files(root, arguments.files)
    pool = [entry for entry in candidates(root, files) if (entry[0], entry[1]) not in used]

    # half of the draw in control logic
    control = [f"{path}:{number}" for path, number, kind in pool if kind == "control"]
    data = [f"{path}:{number}" for path, number, kind in pool if kind == "data"]
    want_control = arguments.count // 2 if arguments.control is None else arguments.control
    drawn = [(key, "control") for key in shuffle(control, len(control), arguments.seed + ":control")]
    drawn_data = [(key, "data") for key in shuffle(data, len(data), arguments.seed + ":data")]

    baselines = {}
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] or [0])
    added = []
    for queue, quota in ((drawn, want_control), (drawn_data, arguments.count - want_control)):
        taken = 0
        for key, kind in queue:
            if taken == quota:
                break
            path, number = key.rsplit(":", 1)
            number = int(number)
            unit = pathlib.PurePosixPath(path).parts[1]
            unit_sources = [f for f in files if f.startswith(f"rtl/{unit}/")]
            lint_files = [f for f in (root / arguments.files).read_text().split()
                          if f.startswith("rtl/common/")] + unit_sources
            # a signal that only the bound checker reads is unused without it
            if (root / arguments.checkers).exists():
                lint_files += [f for f in (root / arguments.checkers).read_text().split()
                               if pathlib.PurePosixPath(f).name.startswith(f"arx_{unit}_")]
            if unit not in baselines:
                baselines[unit] = lint(root, unit, lint_files)
            base_code, base_messages = baselines[unit]
            if base_code != 0:
                sys.exit(f"draw_mutants: arx_{unit} does not lint cleanly, so no line is drawn from it")
            text = (root / path).read_text().splitlines()[number - 1].strip()
            start = expression_start(text)
            order = OPERATORS[(next_id - 1) % len(OPERATORS):] + OPERATORS[:(next_id - 1) % len(OPERATORS)]
            for name, apply in order:
                mutated = apply(text, start)
                if not mutated or mutated == text:
                    continue
                code, messages = lint(root, unit, lint_files, (path, number, mutated))
                if messages - base_messages:
                    continue
                build, command = tests.get(unit, ("-", "-"))
                in_ci = unit in ci_units
                added.append({
                    "id": f"M{next_id:02d}", "unit": f"arx_{unit}", "file": path, "line": str(number),
                    "class": kind, "operator": name, "old": text, "new": mutated,
                    "build": build, "test": command, "ci": "yes" if in_ci else "no", "waiver": "-",
                    "note": "-" if in_ci else "the tests that judge this unit do not pass yet",
                })
                next_id += 1
                taken += 1
                break
        if taken < quota:
            sys.exit(f"draw_mutants: only {taken} of {quota} lines could take a fault")

    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("w") as out:
        out.write(HEADER)
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows + added:
            out.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']} {row['unit']:12} {row['class']:8} {row['file']}:{row['line']} {row['operator']}")


if __name__ == "__main__":
    main()
