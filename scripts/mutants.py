#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs) against the unit and top-level tests.

draw:  picks lines with shuf from the RTL of each unit, half in control logic, and appends rows to
       mutants/table.tsv. Existing rows are never rewritten.
run:   applies each row whose unit is enabled to a copy of rtl/, runs its test with QDC_RTL_DIR pointing at
       the copy, and fails when a mutant survives without a waiver or does not build. A row whose test is an
       eqy run is a proof of equivalence and passes only when eqy proves it.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import threading
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.tsv"
UNITS = ROOT / "mutants" / "units.tsv"
BUILD = ROOT / "build" / "mutants"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]
TOP_RUNNER = "dv/test_runner.py"
TOP_EXECUTABLE = "qdc_ddrc"

# Compiler speed settings of the top-level mutant builds. The Verilator flags and defines stay those of
# dv/test_runner.py. Unoptimized code compiles about three times faster, and the killer tests are short.
MUTANT_OPT = "OPT_FAST=-O0 OPT_GLOBAL=-O0 OPT_SLOW=-O0"
BASE = "base"

# Fixed operator list: (name, pattern, replacement). The first match on the line is replaced.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<=\S) \+ (?=\S)", " - "),
    ("minus-to-plus", r"(?<=\S) - (?=\S)", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("bitand-to-or", r"(?<=[\w)\]]) & (?=[\w(~!])", " | "),
    ("bitor-to-and", r"(?<=[\w)\]]) \| (?=[\w(~!])", " & "),
]
CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|enable|_en\b|pending|busy|lock|pin|full|empty|count)")


def unit_files():
    units = {}
    with open(UNITS) as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            units[row["unit"]] = row
    return units


def candidate_lines(files):
    found = []
    for name in files.split():
        path = ROOT / "rtl" / name
        in_comment_block = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith("/*"):
                in_comment_block = True
            if in_comment_block:
                in_comment_block = "*/" not in stripped
                continue
            if not stripped or stripped.startswith("//") or stripped.startswith("assert") or "$" in stripped:
                continue
            code = stripped.split("//")[0]
            if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|end|begin|for)\b", code):
                continue
            # Reset branches and loop bounds give faults that every test or the compiler finds at once.
            if re.search(r"if \(!?p?rst_ni\)", code):
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                found.append((name, number, kind))
    return found


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    listing = "\n".join(f"{name}:{number}:{kind}" for name, number, kind in items) + "\n"
    seeded = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=listing, capture_output=True, text=True, check=True)
    picked = []
    for line in seeded.stdout.split():
        name, number, kind = line.split(":")
        picked.append((name, int(number), kind))
    return picked


def mutate(text, salt):
    applicable = [op for op in OPERATORS if re.search(op[1], text.split("//")[0])]
    if not applicable:
        return None
    name, pattern, replacement = applicable[zlib.crc32(f"{salt}{text}".encode()) % len(applicable)]
    code, _, comment = text.partition("//")
    new_code = re.sub(pattern, replacement, code, count=1)
    return name, new_code + (("//" + comment) if comment else "")


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    units = {unit: info for unit, info in unit_files().items() if not args.unit or unit == args.unit}
    share = max(1, args.count // len(units))
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = []
    for unit, info in units.items():
        lines = [item for item in candidate_lines(info["files"]) if (item[0], item[1]) not in taken]
        control = [item for item in lines if item[2] == "control"]
        data = [item for item in lines if item[2] == "data"]
        half = share // 2
        chosen = shuf(control, share - half, args.seed) + shuf(data, half, args.seed)
        for name, number, kind in chosen:
            old = (ROOT / "rtl" / name).read_text().splitlines()[number - 1]
            result = mutate(old, args.seed)
            if result is None:
                continue
            _, new = result
            added.append({"id": f"M{next_id:02d}", "unit": unit, "file": name, "line": str(number),
                          "class": kind, "old": old.strip(), "new": new.strip(), "test": info["test"],
                          "waiver": ""})
            next_id += 1
            if len(added) >= args.count:
                break
    write_table(rows + added)
    print(f"drew {len(added)} mutants into {TABLE.relative_to(ROOT)}")


def is_top_level(row):
    return TOP_RUNNER in row["test"]


def is_proof(row):
    return row["test"].startswith("eqy ")


def compile_env():
    """Make variables and ccache settings for a top-level mutant build."""
    env = {"MAKEFLAGS": MUTANT_OPT}
    if shutil.which("ccache"):
        # Only the generated files a mutant changes compile again, so every mutant shares one cache.
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.environ.get("CCACHE_DIR", str(BUILD / "ccache")),
                   CCACHE_NOHASHDIR="true", CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime",
                   CCACHE_MAXSIZE="8G")
    return env


def apply(row, work):
    """Copies rtl/ under work with the row's line replaced, or unchanged without a row. False when the line is
    gone."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    filelist = work / "rtl" / "qdc_ddrc.f"
    filelist.write_text("".join(str(work / item.strip()) + "\n"
                                for item in (ROOT / "rtl" / "qdc_ddrc.f").read_text().splitlines()
                                if item.strip()))
    if row is None:
        return True
    target = work / "rtl" / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def failure_reason(work, logs):
    """First testbench assertion, scoreboard mismatch, watchdog or checker message in the logs."""
    pattern = re.compile(r"AssertionError: .*|\w*Mismatch: .*|SimTimeoutError.*|Assertion failed.*|%Error: .*")
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            found = pattern.search(line)
            if found:
                return found.group(0)[:160]
    return ""


def copy_env(work):
    return dict(os.environ, QDC_RTL_DIR=str(work / "rtl"), QDC_BUILD_DIR=str(work / "sim"),
                QDC_FILELIST=str(work / "rtl" / "qdc_ddrc.f"))


def run_base(rows, timeout):
    """Builds the unchanged top level with the mutant compiler settings and runs every top-level killer test on
    it. A killer that fails here would count any mutant as killed. Returns the failed commands."""
    work = BUILD / BASE
    apply(None, work)
    env = dict(copy_env(work), **compile_env())
    failed = []
    for command in sorted({row["test"] for row in rows}):
        try:
            result = subprocess.run(["bash", "-c", command], cwd=ROOT, env=env,
                                    capture_output=True, text=True, timeout=timeout)
            with open(work / "test.log", "a") as log:
                log.write(result.stdout + result.stderr)
            if result.returncode != 0:
                failed.append(command)
        except subprocess.TimeoutExpired:
            failed.append(command)
        # Later commands reuse the build.
        env["QDC_REUSE_BUILD"] = "1"
    return failed


def run_one(row, timeout, base_done=None):
    """Returns (outcome, detail). Outcomes: killed, survived, waived, equivalent, not proved, not built,
    no check failed, time-out, line gone."""
    work = BUILD / row["id"]
    if not apply(row, work):
        return "line gone", ""
    env = copy_env(work)
    if is_top_level(row):
        env.update(compile_env())
        # The unchanged build fills the compiler cache first, so a mutant compiles only the files it changes.
        if base_done is not None:
            base_done.wait()
    try:
        result = subprocess.run(["bash", "-c", row["test"]], cwd=ROOT, env=env,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out", ""
    output = result.stdout + result.stderr
    (work / "test.log").write_text(output)
    if is_proof(row):
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in output
        return ("equivalent", "") if proved else ("not proved", "")

    # Verilator ends a failed compile with "Exiting due to". A top-level build that left no simulator failed in
    # the C++ compile. A failed check or watchdog at run time is a kill.
    if "Exiting due to" in output:
        return "not built", ""
    if not is_top_level(row):
        if result.returncode != 0:
            return "killed", failure_reason(work, [work / "test.log"])
        return ("waived", "") if row["waiver"] else ("survived", "")
    if not (work / "sim" / TOP_EXECUTABLE).exists():
        return "not built", ""
    if result.returncode != 0:
        # A top-level test that failed without a check of its own, a crash for example, kills nothing.
        reason = failure_reason(work, sorted((work / "sim" / "runs").glob("*/sim.log")))
        return ("killed", reason) if reason else ("no check failed", "")
    return ("waived", "") if row["waiver"] else ("survived", "")


def describe(row, outcome, detail):
    if outcome == "killed":
        return f": {detail}" if detail else ""
    if outcome == "waived":
        return f": {row['waiver']}"
    if outcome == "equivalent":
        return f" ({row['test']})"
    return f" ({row['file']}:{row['line']} {row['old']} -> {row['new']})"


def run(args):
    rows = read_table()
    units = unit_files()
    enabled = {unit for unit, info in units.items() if info["enabled"] == "yes"}
    chosen = [row for row in rows
              if (row["unit"] in enabled or args.only) and (not args.only or row["id"] in args.only)]
    skipped = [row["id"] for row in rows if row["unit"] not in enabled and not args.only]

    # The unchanged top level builds and runs its killers beside the unit mutants. A free worker then takes a
    # top-level mutant when the control build is done, and a unit mutant otherwise.
    top_rows = [row for row in chosen if is_top_level(row)]
    unit_rows = [row for row in chosen if not is_top_level(row)]
    base_done = threading.Event()
    lock = threading.Lock()
    results = {}

    def worker():
        while True:
            with lock:
                if top_rows and (base_done.is_set() or not unit_rows):
                    row = top_rows.pop(0)
                elif unit_rows:
                    row = unit_rows.pop(0)
                else:
                    return
            outcome, detail = run_one(row, args.timeout, base_done)
            with lock:
                results[row["id"]] = (outcome, detail)
                print(f"{row['id']} {row['unit']} {outcome}{describe(row, outcome, detail)}", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = pool.submit(run_base, list(top_rows), args.timeout) if top_rows else None
        if base is not None:
            base.add_done_callback(lambda _: base_done.set())
        else:
            base_done.set()
        workers = [pool.submit(worker) for _ in range(args.jobs)]
        for done in workers:
            done.result()
        base_failed = base.result() if base is not None else []
    counts = {}
    for outcome, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    for command in base_failed:
        print(f"killer fails on the unchanged design, so its kills do not count: {command}")
    if skipped:
        print(f"not run, unit tests not yet in CI: {' '.join(skipped)}")
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"mutants: {summary or 'none run'}")
    failed = sum(count for outcome, count in counts.items() if outcome not in ("killed", "waived", "equivalent"))
    return 1 if failed or base_failed or not chosen else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--unit", help="draw only in this unit, to replace a row whose line is gone")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=1800)
    # Each mutant builds its own simulator, so at most four build at once.
    run_parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 2))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
