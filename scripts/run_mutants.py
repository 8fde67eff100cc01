#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import select
import shutil
import signal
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


def run(command, cwd, timeout, log, environment=None, fds=()):
    started = time.monotonic()
    process = subprocess.Popen(
        command, cwd=cwd, shell=isinstance(command, str), stdin=subprocess.DEVNULL,
        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, errors="replace",
        start_new_session=True, env=environment, pass_fds=fds,
    )
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        # the compilers and simulators below make are in the same group
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        code = None
    log.write_text(output)
    return code, output, time.monotonic() - started


class JobServer:
    # One pool of slots, in the form GNU make passes to its sub-makes, shared by every build and
    # test started here. A copy holds one slot from the start of its build to the end of its test,
    # and its make takes more from the pool for parallel compiles.
    def __init__(self, slots):
        self.slots = slots
        self.read_end, self.write_end = os.pipe()
        os.write(self.write_end, b"+" * slots)

    def environment(self):
        environment = dict(os.environ)
        environment["MAKEFLAGS"] = f"-j{self.slots} --jobserver-auth={self.read_end},{self.write_end}"
        return environment

    def fds(self):
        return (self.read_end, self.write_end)

    def __enter__(self):
        while True:
            select.select([self.read_end], [], [])
            try:
                if os.read(self.read_end, 1):
                    return self
            except BlockingIOError:
                pass

    def __exit__(self, *exception):
        os.write(self.write_end, b"+")


def build(target, goals, arguments, jobserver, log):
    command = ["make", "-C", str(target), f"BUILD={arguments.build}", *arguments.make_args, *goals]
    return run(command, target, arguments.build_timeout, log, jobserver.environment(), jobserver.fds())


def test(target, row, arguments, log):
    code, output, elapsed = run(row["test"], target, arguments.timeout, log)
    if code is None:
        return "timeout", f"test ran past {arguments.timeout} s", elapsed
    # a SIGKILL comes from outside the test, for example from the memory limit
    if code == -signal.SIGKILL:
        return "stopped", "killed by SIGKILL from outside", elapsed
    if code != 0:
        return "killed", f"exit {code}", elapsed
    if not PASS_LINE.search(output):
        return "no-verdict", "exit 0 without a PASS line", elapsed
    return "survived", "", elapsed


def baseline_test(baseline, row, arguments, jobserver):
    with jobserver:
        return test(baseline, row, arguments, baseline / f"test-{row['id']}.log")


def judge(root, work, row, arguments, jobserver):
    target = work / row["id"]
    mirror(root, target)
    status, note = apply(target, row)
    if status:
        return status, note, 0.0, 0.0

    with jobserver:
        code, _, build_time = build(target, [row["build"]], arguments, jobserver, target / "build.log")
    if code is None:
        return "build-timeout", f"no binary after {arguments.build_timeout} s", build_time, 0.0
    if code != 0:
        return "build-error", f"see {target / 'build.log'}", build_time, 0.0

    with jobserver:
        status, test_note, test_time = test(target, row, arguments, target / "test.log")
    if status == "killed" and note:
        test_note = f"{test_note}, {note}"
    return status, test_note or note, build_time, test_time


def main():
    parser = argparse.ArgumentParser(description="apply each mutant to a copy of rtl/ and run its test")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--root", default=".")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--build", default="small")
    parser.add_argument("--jobs", type=int, default=2, help="copies judged at once, and compile slots")
    parser.add_argument("--heavy", nargs="*", default=[], help="build targets that take much memory to verilate")
    parser.add_argument("--heavy-jobs", type=int, default=1, help="copies of a heavy target judged at once")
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
    started = time.monotonic()

    # Every copy is verilated anew, and the compiler cache gives back the object of each generated
    # file that matches the clean build byte for byte. The Makefile of each copy makes paths relative
    # to the copy, so the clean build and the copies share one cache.
    cached = shutil.which("ccache") is not None
    if cached:
        os.environ.update(CCACHE_DIR=os.environ.get("CCACHE_DIR", str(root / "build" / ".ccache")),
                          CCACHE_MAXSIZE="20G")
        subprocess.run(["ccache", "--zero-stats"], stdout=subprocess.DEVNULL, check=True)
    else:
        print("ccache is not installed, so every copy compiles in full")
    jobserver = JobServer(arguments.jobs)

    # every distinct test must pass on one unmutated copy first, which also fills the cache
    baseline = work / "baseline"
    mirror(root, baseline)
    goals = sorted({row["build"] for row in selected})
    with jobserver:
        code, _, build_time = build(baseline, goals, arguments, jobserver, baseline / "build.log")
    print(f"unmutated build of {len(goals)} targets: exit {code} ({build_time:.0f} s)", flush=True)
    if code != 0:
        sys.exit(f"run_mutants: the unmutated copy does not build, see {baseline / 'build.log'}")

    tests = {}
    for row in selected:
        tests.setdefault(row["test"], row)
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = {pool.submit(baseline_test, baseline, row, arguments, jobserver): row for row in tests.values()}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, note, elapsed = future.result()
            verdict = "passes" if status == "survived" else status
            print(f"unmutated {row['test']}: {verdict} ({elapsed:.0f} s) {note}", flush=True)
            if status != "survived":
                failures.append(f"baseline of {row['id']}'s test is {status}")
    if failures:
        print("\n".join(failures))
        sys.exit("run_mutants: the unmutated design fails a test, so no mutant can be judged")

    # the largest simulators go first, so the last copies to finish are short ones
    size = {goal: (baseline / goal).stat().st_size for goal in goals}
    order = sorted(selected, key=lambda row: -size[row["build"]])
    results = {}
    with concurrent.futures.ThreadPoolExecutor(arguments.heavy_jobs) as heavy_pool, \
            concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = {}
        for row in order:
            chosen = heavy_pool if row["build"] in arguments.heavy else pool
            futures[chosen.submit(judge, root, work, row, arguments, jobserver)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            status, note, build_time, test_time = results[row["id"]]
            print(f"{row['id']} {status} (build {build_time:.0f} s, test {test_time:.0f} s)", flush=True)

    print()
    print(f"{'id':4} {'unit':12} {'class':8} {'operator':20} {'status':14} {'build':>6} {'test':>6}  note")
    killed = 0
    for row in selected:
        status, note, build_time, test_time = results[row["id"]]
        if status == "survived" and row["waiver"] != "-":
            status, note = "waived", row["waiver"]
        print(f"{row['id']:4} {row['unit']:12} {row['class']:8} {row['operator']:20} {status:14} "
              f"{build_time:6.0f} {test_time:6.0f}  {note}")
        if status == "killed":
            killed += 1
        elif status != "waived":
            failures.append(f"{row['id']} {status}")
    summary = f"{killed} of {len(selected)} killed in {time.monotonic() - started:.0f} s"
    if cached:
        stats = subprocess.run(["ccache", "--print-stats"], stdout=subprocess.PIPE, text=True).stdout
        counts = dict(line.split("\t", 1) for line in stats.splitlines() if "\t" in line)
        hits = int(counts.get("direct_cache_hit", 0)) + int(counts.get("preprocessed_cache_hit", 0))
        summary += f", compiler cache {hits} hits and {counts.get('cache_miss', '0').strip()} misses"
    print("\n" + summary)
    if failures:
        print("not killed: " + ", ".join(failures))
        sys.exit(1)


if __name__ == "__main__":
    main()
