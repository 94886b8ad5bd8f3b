#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

FORMAL = Path(__file__).resolve().parent
REPO = FORMAL.parent
BUILD = REPO / "build" / "formal"

# Size of the unit in each proof, by .sby file.
SIZES = {
    "qdc_return_buffer": "4 entries, 2 IDs, 2-bit beat count",
    "qdc_return_buffer_order": "3 entries, 2 IDs, 2-bit beat count",
    "qdc_regs": "full size, any clock ratio",
    "qdc_part_credit": "4 entries, 2 partitions, 3-bit reserves",
    "qdc_fe_read": "full size",
    "qdc_fe_write": "full size",
    "qdc_sched_drain": "full size",
    "qdc_sched_drain_live": "full size",
    "qdc_sched_pick": "4 read entries, 16 partitions",
    "qdc_part_order": "16 partitions, 8-bit virtual times",
    "qdc_part_acct": "full size, 24-bit virtual times",
    "qdc_wq_forward": "full size",
    "qdc_return_buffer_live": "3 entries, 2 IDs, 1-bit beat count",
    "qdc_fe_write_live": "full size",
    "qdc_read_queue": "full size",
    "qdc_write_queue": "reduced build, 16 entries",
    "qdc_write_queue_order": "reduced build, 16 entries",
}

# Properties that fail on a real design fault, each with its reason. They run and print
# their result, and a failure here does not fail the target.
KNOWN_ISSUES = {
}


def tasks_of(sby):
    """Task names and, per task, the mode and depth set in the .sby file."""
    text = sby.read_text()
    section = None
    tasks = []
    mode = {}
    depth = {}
    for raw in text.splitlines():
        line = raw.strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
            continue
        if not line or line.startswith("#"):
            continue
        if section == "tasks":
            tasks.append(line.split()[0])
        elif section == "options":
            match = re.match(r"(?:(\S+):\s*)?(mode|depth)\s+(\S+)$", line)
            if not match:
                continue
            scope, key, value = match.groups()
            table = mode if key == "mode" else depth
            table[scope] = value
    if not tasks:
        raise SystemExit(f"{sby.name}: no [tasks] section")
    result = []
    for task in tasks:
        task_mode = mode.get(task, mode.get(None))
        task_depth = depth.get(task, depth.get(None, "20"))
        if task_mode not in ("prove", "bmc"):
            raise SystemExit(f"{sby.name}: task {task} has mode {task_mode}")
        result.append((task, task_mode, int(task_depth)))
    return result


def unit_of(sby):
    """The unit whose wrapper the .sby file reads, from its name less any task suffix."""
    unit = sby.stem
    while not (FORMAL / f"{unit}_formal.sv").exists() and "_" in unit:
        unit = unit.rsplit("_", 1)[0]
    return unit


def end_solvers(workdir):
    """Kill what still runs in the task folder. sby starts each engine in a process group of
    its own, so ending the group of sby leaves the solvers running."""
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            cwd = Path(os.readlink(entry / "cwd"))
            if cwd == workdir or workdir in cwd.parents:
                os.killpg(os.getpgid(int(entry.name)), signal.SIGKILL)
        except (OSError, ProcessLookupError):
            continue


def run_one(sby, task, mode, depth, timeout):
    workdir = BUILD / f"{sby.stem}_{task}"
    if workdir.exists():
        shutil.rmtree(workdir)
    start = time.monotonic()
    # sby runs in a session of its own, so a time-out also ends its solvers.
    try:
        proc = subprocess.Popen(
            ["sby", "-f", "-d", str(workdir), str(sby), task],
            cwd=FORMAL,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            start_new_session=True,
        )
    except FileNotFoundError:
        return task, "error", "sby is not on PATH", 0.0
    try:
        output, _ = proc.communicate(timeout=timeout)
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        end_solvers(workdir)
        output, _ = proc.communicate()
        timed_out = True
    elapsed = time.monotonic() - start
    (BUILD / f"{sby.stem}_{task}.log").write_text(output)

    if timed_out:
        return task, "error", f"time-out after {timeout} s", elapsed
    status = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    if not status:
        return task, "error", "no result in the sby log", elapsed
    if status[-1] == "PASS":
        if mode == "prove":
            return task, "pass", "proved", elapsed
        return task, "pass", f"bounded, depth {depth}", elapsed
    if status[-1] == "FAIL":
        where = re.findall(r"failed assertion .* step (\d+)", output)
        step = f" at step {where[-1]}" if where else ""
        return task, "fail", f"fails{step}", elapsed
    return task, "error", f"{status[-1].lower()}", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("FORMAL_JOBS", "3")))
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("FORMAL_TIMEOUT", "600")))
    parser.add_argument("only", nargs="*", help="property names to run, all by default")
    args = parser.parse_args()

    BUILD.mkdir(parents=True, exist_ok=True)
    jobs = []
    for sby in sorted(FORMAL.glob("*.sby")):
        if sby.stem not in SIZES:
            raise SystemExit(f"{sby.name}: no size listed")
        for task, mode, depth in tasks_of(sby):
            if not args.only or task in args.only:
                jobs.append((sby, task, mode, depth))
    if not jobs:
        raise SystemExit("no property selected")

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [(sby, pool.submit(run_one, sby, task, mode, depth, args.timeout))
                   for sby, task, mode, depth in jobs]
        results = [(sby, future.result()) for sby, future in futures]

    failed = 0
    for sby, (task, outcome, text, elapsed) in results:
        unit = unit_of(sby)
        note = ""
        if task in KNOWN_ISSUES:
            if outcome == "fail" or text == "unknown":
                note = f" (known issue: {KNOWN_ISSUES[task]})"
            elif outcome == "pass":
                note = " (listed as a known issue)"
            else:
                failed += 1
        elif outcome != "pass":
            failed += 1
        print(f"{unit:20} {task:28} {SIZES[sby.stem]:38} {text:20} {elapsed:7.1f} s{note}")
    print(f"{len(results)} properties, {failed} failed, {time.monotonic() - start:.0f} s in all")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
