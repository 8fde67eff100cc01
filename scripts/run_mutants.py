#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "build", "test", "ci", "waiver", "note"]
PASS_LINE = re.compile(r"^(PASS\b|RESULT PASS\b)", re.M)


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            if fields != COLUMNS:
                sys.exit(f"run_mutants: {path}:{number}: unexpected header")
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"run_mutants: {path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def mirror(root, target):
    # a private rtl/ and links to everything else, so the make fragments resolve inside the copy
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    shutil.copytree(root / "rtl", target / "rtl")
    for entry in root.iterdir():
        if entry.name in ("rtl", "build", ".git"):
            continue
        (target / entry.name).symlink_to(entry)


def apply(target, row):
    path = target / row["file"]
    if not path.exists():
        return "line-gone", "file is gone"
    lines = path.read_text().splitlines(keepends=True)
    recorded = int(row["line"]) - 1
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return "line-gone", "old text not found"
    index = min(matches, key=lambda at: abs(at - recorded))
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    note = "" if index == recorded else f"applied at line {index + 1}"
    return None, note


def run(command, cwd, timeout, log):
    started = time.monotonic()
    try:
        result = subprocess.run(
            command, cwd=cwd, shell=isinstance(command, str), stdin=subprocess.DEVNULL,
            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, timeout=timeout,
            start_new_session=True,
        )
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code = None
    log.write_text(output)
    return code, output, time.monotonic() - started


def judge(root, work, row, arguments, baseline=False):
    name = "baseline-" + row["id"] if baseline else row["id"]
    target = work / name
    mirror(root, target)
    note = ""
    if not baseline:
        status, note = apply(target, row)
        if status:
            return status, note, 0.0

    make = ["make", "-C", str(target), f"BUILD={arguments.build}", *arguments.make_args, row["build"]]
    code, _, build_time = run(make, target, arguments.build_timeout, target / "build.log")
    if code is None:
        return "build-timeout", f"no binary after {arguments.build_timeout} s", build_time
    if code != 0:
        return "build-error", f"see {target / 'build.log'}", build_time

    code, output, test_time = run(row["test"], target, arguments.timeout, target / "test.log")
    elapsed = build_time + test_time
    if code is None:
        return "timeout", f"test ran past {arguments.timeout} s", elapsed
    if code != 0:
        return "killed", note or f"exit {code}", elapsed
    if not PASS_LINE.search(output):
        return "no-verdict", "exit 0 without a PASS line", elapsed
    return "survived", note, elapsed


def main():
    parser = argparse.ArgumentParser(description="apply each mutant to a copy of rtl/ and run its test")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--root", default=".")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--build", default="small")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per test run")
    parser.add_argument("--build-timeout", type=int, default=900, help="seconds per test build")
    parser.add_argument("--all", action="store_true", help="also run rows that are not in CI")
    parser.add_argument("--ids", default="", help="comma separated row ids")
    parser.add_argument("--make-args", nargs="*", default=[])
    arguments = parser.parse_args()

    root = pathlib.Path(arguments.root).resolve()
    table = root / arguments.table
    if not table.exists():
        sys.exit(f"run_mutants: no table at {table}")
    rows = read_table(table)
    waived = [row for row in rows if row["waiver"] != "-"]
    if len(waived) > 2:
        sys.exit(f"run_mutants: {len(waived)} rows are waived, at most two may be")

    wanted = {entry for entry in arguments.ids.split(",") if entry}
    selected = []
    for row in rows:
        if wanted and row["id"] not in wanted:
            continue
        if not wanted and not arguments.all and row["ci"] != "yes":
            print(f"{row['id']} {row['unit']} not in CI: {row['note']}")
            continue
        selected.append(row)
    if not selected:
        sys.exit("run_mutants: no row selected, so nothing was checked")

    work = root / arguments.work
    work.mkdir(parents=True, exist_ok=True)
    failures = []

    # the copies differ in one line, so most objects come from the compiler cache
    if shutil.which("ccache"):
        os.environ.update(OBJCACHE="ccache", CCACHE_DIR=str(work / ".ccache"), CCACHE_BASEDIR=str(work),
                          CCACHE_NOHASHDIR="true")
    else:
        print("ccache is not installed, so every copy compiles in full")

    # every distinct test must pass on the unmutated copy first
    baselines = {}
    for row in selected:
        baselines.setdefault((row["build"], row["test"]), row)
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = {pool.submit(judge, root, work, row, arguments, True): key for key, row in baselines.items()}
        for future in concurrent.futures.as_completed(futures):
            status, note, elapsed = future.result()
            row = baselines[futures[future]]
            verdict = "passes" if status == "survived" else status
            print(f"unmutated {row['test']}: {verdict} ({elapsed:.0f} s) {note}", flush=True)
            if status != "survived":
                failures.append(f"baseline of {row['id']}'s test is {status}")
    if failures:
        print("\n".join(failures))
        sys.exit("run_mutants: the unmutated design fails a test, so no mutant can be judged")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = {pool.submit(judge, root, work, row, arguments): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            status, note, elapsed = results[row["id"]]
            print(f"{row['id']} {status} ({elapsed:.0f} s)", flush=True)

    print()
    print(f"{'id':4} {'unit':12} {'class':8} {'operator':20} {'status':14} {'time':>6}  note")
    killed = 0
    for row in selected:
        status, note, elapsed = results[row["id"]]
        if status == "survived" and row["waiver"] != "-":
            status, note = "waived", row["waiver"]
        print(f"{row['id']:4} {row['unit']:12} {row['class']:8} {row['operator']:20} {status:14} {elapsed:6.0f}  {note}")
        if status == "killed":
            killed += 1
        elif status != "waived":
            failures.append(f"{row['id']} {status}")
    print(f"\n{killed} of {len(selected)} killed")
    if failures:
        print("not killed: " + ", ".join(failures))
        sys.exit(1)


if __name__ == "__main__":
    main()
