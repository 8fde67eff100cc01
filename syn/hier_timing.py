#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import pathlib
import subprocess
import sys
import time

SCRIPTS = pathlib.Path(__file__).resolve().parent


def fail(message):
    sys.exit(f"hier_timing: {message}")


def memory_cgroup():
    # the peak of a version 1 memory cgroup counts every process of the step, page cache included
    try:
        lines = pathlib.Path("/proc/self/cgroup").read_text().splitlines()
    except OSError:
        return None
    for line in lines:
        _, controllers, path = line.split(":", 2)
        if "memory" in controllers.split(","):
            peak = pathlib.Path("/sys/fs/cgroup/memory") / path.lstrip("/") / "memory.max_usage_in_bytes"
            if peak.is_file() and os.access(peak, os.W_OK):
                return peak
    return None


def record(steps, name, seconds, rss, group_peak, code):
    group = f"{group_peak / 2**30:.2f}" if group_peak is not None else "-"
    with open(steps, "a") as table:
        table.write(f"{name}\t{seconds:.0f}\t{rss:.2f}\t{group}\t{code}\n")


def launch(command, log=None, env=None):
    # returns the wall time, the peak resident set in GiB and the exit code
    start = time.monotonic()
    output = open(log, "w") if log else None
    process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT if output else None,
                               env=env)
    _, status, usage = os.wait4(process.pid, 0)
    if output:
        output.close()
    # ru_maxrss is in KiB on Linux
    return time.monotonic() - start, usage.ru_maxrss / 2**20, os.waitstatus_to_exitcode(status)


def run_step(steps, name, command, log=None, env=None):
    peak_file = memory_cgroup()
    if peak_file:
        peak_file.write_text("0")
    seconds, rss, code = launch(command, log, env)
    record(steps, name, seconds, rss, int(peak_file.read_text()) if peak_file else None, code)
    if code != 0:
        fail(f"step {name} failed with status {code}" + (f", see {log}" if log else ""))


def run_parallel(steps, label, jobs, runs):
    # The cgroup peak of parallel runs is one figure for all of them, on a line of its own.
    peak_file = memory_cgroup()
    if peak_file:
        peak_file.write_text("0")
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda run: launch(*run[1:]), runs))
    seconds = time.monotonic() - start
    for (name, *_), (run_seconds, rss, code) in zip(runs, results):
        record(steps, name, run_seconds, rss, None, code)
    record(steps, f"{label} together", seconds, max(result[1] for result in results),
           int(peak_file.read_text()) if peak_file else None, 0)
    for (name, _, log, _), (_, _, code) in zip(runs, results):
        if code != 0:
            fail(f"step {name} failed with status {code}, see {log}")


def sta_env(base, **values):
    env = dict(os.environ)
    env.update(base)
    env.update({key: str(value) for key, value in values.items()})
    return env


def time_hierarchy(args):
    hier = args.hier
    steps = hier / "steps.tsv"
    netlists = hier / "netlists"
    run_step(steps, "split", [sys.executable, str(SCRIPTS / "hier_split.py"), str(args.netlist),
                              args.top, str(netlists)], log=hier / "split.log")
    layout = json.loads((netlists / "hierarchy.json").read_text())
    blocks = sorted(layout["blocks"])
    with open(hier / "instances.txt", "w") as table:
        for name in blocks:
            for path in layout["blocks"][name]["instances"]:
                table.write(f"{{{name}}} {{{path}}}\n")

    threads = max(1, args.threads // args.jobs)
    sta = [args.sta, "-no_splash", "-no_init", "-threads", str(threads), "-exit"]
    top_sta = [args.sta, "-no_splash", "-no_init", "-threads", str(args.threads), "-exit"]
    base = {"ARX_LIBS": args.libs, "ARX_CELL_LIBS": args.cell_libs, "ARX_SDC": str(args.sdc)}

    def blocks_pass(label, slews):
        folder = hier / label
        folder.mkdir(exist_ok=True)
        runs = []
        for name in blocks:
            slew_file = "none" if slews is None else str(slews / f"{name}.tcl")
            if slews is not None and not pathlib.Path(slew_file).is_file():
                fail(f"no top-level slews of {name}")
            env = sta_env(base, ARX_BLOCK=name, ARX_NETLIST=netlists / f"{name}.v",
                          ARX_SLEWS=slew_file, ARX_MODEL=folder / f"{name}.lib",
                          ARX_REPORT=folder / f"{name}.rpt")
            runs.append((f"{label} {name}", sta + [str(SCRIPTS / "block_timing.tcl")],
                         folder / f"{name}.log", env))
        # the largest blocks first, so that the jobs end together
        runs.sort(key=lambda run: -layout["blocks"][run[0].split()[-1]]["cells"])
        if args.jobs > 1 and runs:
            run_parallel(steps, label, args.jobs, runs)
        else:
            for run in runs:
                run_step(steps, *run)
        return [str(folder / f"{name}.lib") for name in blocks]

    def top_pass(label, models, extracted):
        env = sta_env(base, ARX_TOP=args.top, ARX_NETLIST=netlists / f"{args.top}.v",
                      ARX_MODELS=" ".join(models), ARX_INSTANCES=hier / "instances.txt",
                      ARX_SLEWS_DIR=hier / f"{label}-slews",
                      ARX_EXTRACTED="none" if extracted is None else extracted,
                      ARX_REPORT=hier / f"{label}.rpt")
        run_step(steps, label, top_sta + [str(SCRIPTS / "top_timing.tcl")],
                 log=hier / f"{label}.log", env=env)
        return hier / f"{label}-slews"

    # The first models give the top its pin loads, and so the slews at the block inputs. The
    # blocks are then timed again and their models taken at those slews.
    first = blocks_pass("blocks-first", None)
    slews = top_pass("top-first", first, None)
    models = blocks_pass("blocks", slews)
    top_pass("top", models, slews)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    step = commands.add_parser("step", help="run one command and record its time and memory")
    step.add_argument("steps", type=pathlib.Path)
    step.add_argument("name")
    step.add_argument("run", nargs=argparse.REMAINDER)
    timing = commands.add_parser("time", help="time a netlist hierarchically")
    timing.add_argument("--hier", type=pathlib.Path, required=True)
    timing.add_argument("--netlist", type=pathlib.Path, required=True)
    timing.add_argument("--top", required=True)
    timing.add_argument("--sdc", type=pathlib.Path, required=True)
    timing.add_argument("--libs", required=True)
    timing.add_argument("--cell-libs", required=True, help="standard-cell libraries, for their limits")
    timing.add_argument("--sta", default="sta")
    timing.add_argument("--threads", type=int, default=1)
    timing.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    if args.command == "step":
        command = args.run[1:] if args.run[:1] == ["--"] else args.run
        if not command:
            fail("no command to run")
        args.steps.parent.mkdir(parents=True, exist_ok=True)
        run_step(args.steps, args.name, command)
    else:
        if not args.netlist.is_file():
            fail(f"{args.netlist} is missing")
        args.hier.mkdir(parents=True, exist_ok=True)
        time_hierarchy(args)


if __name__ == "__main__":
    main()
