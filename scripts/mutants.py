#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs) against the unit and top-level tests.

draw:     picks lines with shuf from the RTL of each unit, half in control logic, and appends rows to
          mutants/table.tsv. Existing rows are never rewritten.
relocate: gives a row whose text moved the line where its text now stands, when that text is found exactly once
          in its file. A row whose text is gone leaves the table and one row of its class is drawn in its unit.
run:      applies each row whose unit is enabled to a copy of rtl/, runs its test with QDC_RTL_DIR pointing at
          the copy, and fails when a mutant survives without a waiver or does not build. A row whose test is an
          eqy run is a proof of equivalence and passes only when eqy proves it. Once a row's verdict is decided,
          its folder under build/mutants keeps only the files of KEPT_FILES.
bases:    checks in the junit file of a coverage run that every unit killer passed there on the unchanged design,
          for a run given --unit-bases coverage.
"""
import argparse
import concurrent.futures
import csv
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "table.tsv"
UNITS = ROOT / "mutants" / "units.tsv"
BUILD = ROOT / "build" / "mutants"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]
TOP_RUNNER = "dv/test_runner.py"
TOP_EXECUTABLE = "qdc_ddrc"

# Files left in a run's folder once its verdict is decided: the command's output and the command, each top-level
# test's cocotb log and every results file. The RTL copy and the simulator build go, which take about
# 300 MB in a top-level run.
KEPT_FILES = ("test.log", "command.txt", "sim.log", "results*.xml")

# Compiler speed settings of the mutant builds. The Verilator flags and defines stay those of the test runners.
# Unoptimized code compiles about three times faster, and the killer tests are short. OPT_SLOW keeps its empty
# default, which is -O0 as well, so that the fast and the slow precompiled header get different ccache keys. GCC
# does not write a precompiled header the same way twice, and with one key the two compiles race for one cache
# entry, after which every object built against the header that lost compiles again in the next mutant.
MUTANT_OPT = "OPT_FAST=-O0 OPT_GLOBAL=-O0"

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
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(rows):
    TABLE.parent.mkdir(exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        # Fields are written as they are, so a test's own quotes stay readable.
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, quotechar=None)
        writer.writeheader()
        writer.writerows(rows)


def draw_in_unit(unit, info, taken, control_count, data_count, seed, next_id):
    """New rows on lines of the unit not yet in the table, numbered from next_id."""
    lines = [item for item in candidate_lines(info["files"]) if (item[0], item[1]) not in taken]
    control = [item for item in lines if item[2] == "control"]
    data = [item for item in lines if item[2] == "data"]
    chosen = shuf(control, control_count, seed) + shuf(data, data_count, seed)
    added = []
    for name, number, kind in chosen:
        old = (ROOT / "rtl" / name).read_text().splitlines()[number - 1]
        result = mutate(old, seed)
        if result is None:
            continue
        _, new = result
        added.append({"id": f"M{next_id + len(added):02d}", "unit": unit, "file": name, "line": str(number),
                      "class": kind, "old": old.strip(), "new": new.strip(), "test": info["test"],
                      "waiver": ""})
    return added


def next_row_id(rows):
    return max((int(row["id"][1:]) for row in rows), default=0) + 1


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    units = {unit: info for unit, info in unit_files().items() if not args.unit or unit == args.unit}
    share = max(1, args.count // len(units))
    added = []
    for unit, info in units.items():
        half = share // 2
        added += draw_in_unit(unit, info, taken, share - half, half, args.seed, next_row_id(rows + added))
        if len(added) >= args.count:
            added = added[:args.count]
            break
    write_table(rows + added)
    print(f"drew {len(added)} mutants into {TABLE.relative_to(ROOT)}")


def find_text(row):
    """Where the row's old text stands now: ("at line", n), ("moved", n), ("gone", None) or ("ambiguous", None)
    when the text left its line and stands on more than one other line of its file."""
    path = ROOT / "rtl" / row["file"]
    if not path.is_file():
        return "gone", None
    lines = [text.strip() for text in path.read_text().splitlines()]
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return "at line", number
    found = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    if len(found) == 1:
        return "moved", found[0]
    return ("gone", None) if not found else ("ambiguous", None)


def relocate(args):
    rows = read_table()
    units = unit_files()
    kept = []
    gone = []
    ambiguous = []
    moved = 0
    for row in rows:
        where, number = find_text(row)
        if where == "moved":
            print(f"{row['id']} {row['file']} line {row['line']} -> {number}")
            row = dict(row, line=str(number))
            moved += 1
        elif where == "gone":
            gone.append(row)
            continue
        elif where == "ambiguous":
            ambiguous.append(row)
        kept.append(row)
    if ambiguous:
        for row in ambiguous:
            print(f"{row['id']} {row['file']}:{row['line']} is not at its line and stands on several lines: "
                  f"{row['old']}")
        print("table left unchanged")
        return 1

    # A row whose line is gone is replaced by one of its class in its unit. The new row takes the next number.
    taken = {(row["file"], int(row["line"])) for row in kept}
    added = []
    for row in gone:
        control = 1 if row["class"] == "control" else 0
        new = draw_in_unit(row["unit"], units[row["unit"]], taken, control, 1 - control, args.seed,
                           next_row_id(rows + added))
        if not new:
            print(f"{row['id']} {row['file']}:{row['line']} is gone and no line of unit {row['unit']} is left")
            return 1
        taken.add((new[0]["file"], int(new[0]["line"])))
        added += new
        print(f"{row['id']} {row['file']}:{row['line']} is gone, {new[0]['id']} drawn at "
              f"{new[0]['file']}:{new[0]['line']}: {new[0]['old']} -> {new[0]['new']}")
        if is_proof(row) or row["waiver"]:
            print(f"{row['id']} had a proof or a waiver, which no longer applies")
    write_table(kept + added)
    print(f"relocate: {len(kept) - moved} rows in place, {moved} moved, {len(gone)} gone, {len(added)} drawn")
    return 0


def is_top_level(row):
    return TOP_RUNNER in row["test"]


def is_proof(row):
    return row["test"].startswith("eqy ")


def compile_env(workers):
    """Make variables and ccache settings for a mutant build."""
    # A top-level build shares the cores with the other workers.
    build_jobs = max(2, len(os.sched_getaffinity(0)) // workers)
    env = {"MAKEFLAGS": MUTANT_OPT, "QDC_BUILD_JOBS": os.environ.get("QDC_BUILD_JOBS", str(build_jobs))}

    # Verilator joins its .cpp files into one group per build job, and a group that holds a changed file compiles
    # again as a whole. Ungrouped, a top-level mutant compiles only the two to four files its line changes.
    env["QDC_OUTPUT_GROUPS"] = "0"
    if shutil.which("ccache"):
        # Only the generated files a mutant changes compile again, so every mutant shares one cache. The cache is
        # kept in build/ whatever CCACHE_DIR says, so that it needs no home folder, the free-space check counts it
        # and its size limit never trims another cache.
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(BUILD / "ccache"), CCACHE_MAXSIZE="1G",
                   CCACHE_NOHASHDIR="true", CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime")
    return env


def apply(row, work, number=None):
    """Copies rtl/ under work with the row's text at line number replaced, or unchanged without a row."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    filelist = work / "rtl" / "qdc_ddrc.f"
    filelist.write_text("".join(str(work / item.strip()) + "\n"
                                for item in (ROOT / "rtl" / "qdc_ddrc.f").read_text().splitlines()
                                if item.strip()))
    if row is None:
        return
    target = work / "rtl" / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))


def record_command(work, settings, command):
    """Appends the command and the environment it adds to the run's command.txt."""
    assignments = " ".join(f"{name}={shlex.quote(value)}" for name, value in settings.items())
    with open(work / "command.txt", "a") as handle:
        handle.write(f"cd {shlex.quote(str(ROOT))} && {assignments} bash -c {shlex.quote(command)}\n")


def trim(work):
    """Deletes every file of a decided run's folder but those of KEPT_FILES, and the folders left empty."""
    for folder, subfolders, files in os.walk(work, topdown=False):
        for name in files:
            if not any(fnmatch.fnmatch(name, pattern) for pattern in KEPT_FILES):
                os.unlink(os.path.join(folder, name))
        for name in subfolders:
            path = os.path.join(folder, name)
            if os.path.islink(path):
                os.unlink(path)
            elif not os.listdir(path):
                os.rmdir(path)


def failure_reason(work, logs):
    """First testbench assertion, scoreboard mismatch, watchdog or checker message in the logs."""
    pattern = re.compile(r"AssertionError: .*|\w*Mismatch: .*|SimTimeoutError.*|Assertion failed.*|%Error: .*")
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            found = pattern.search(line)
            if found:
                return found.group(0)[:160]
    return ""


def check_types():
    """Exception types raised by a check: assert, a cocotb time-out, every AssertionError subclass of dv/, and the
    APB host's PREADY watchdog and its PSLVERR check against the register model's expectation."""
    names = {"AssertionError", "SimTimeoutError", "TimeoutError", "APBSlvErr", "APBPrivilegedErr", "APBInstructionErr"}
    pattern = re.compile(r"^class (\w+)\((\w+)\)", re.MULTILINE)
    found = [match.groups() for path in (ROOT / "dv").rglob("*.py") for match in pattern.finditer(path.read_text())]
    grew = True
    while grew:
        grew = False
        for name, base in found:
            if base in names and name not in names:
                names.add(name)
                grew = True
    return names


def unit_verdict(work, output):
    """Killed only when a cocotb test of the run failed in a check, a watchdog or a bound assertion. The results
    files are read from the mutant's own build folder, which apply() emptied, so none is left from another run."""
    results = sorted((work / "sim").rglob("results*.xml"))
    if not results:
        return "no check failed", "no cocotb results file"
    types = check_types()
    ran = 0
    for path in results:
        try:
            tree = ElementTree.parse(path)
        except ElementTree.ParseError:
            return "no check failed", f"unreadable {path.name}"
        for case in tree.iter("testcase"):
            ran += 1
            failure = case.find("failure")
            if failure is None:
                continue
            kind = failure.get("type", "")
            message = failure.get("message", "").splitlines()[0] if failure.get("message") else ""
            if kind in types:
                return "killed", f"{case.get('name')}: {kind}: {message}"[:160]
            # A bound assertion ends the simulation, which cocotb reports as SimFailure.
            if kind == "SimFailure":
                fired = re.search(r"%Error: \S+: Assertion failed.*|Assertion failed.*", output)
                if fired:
                    return "killed", f"{case.get('name')}: {fired.group(0)}"[:160]
    if not ran:
        return "no check failed", "no test ran"
    return None, ""


def copy_settings(work):
    return {"QDC_RTL_DIR": str(work / "rtl"), "QDC_BUILD_DIR": str(work / "sim"),
            "QDC_FILELIST": str(work / "rtl" / "qdc_ddrc.f")}


def run_command(command, env, timeout):
    """Runs a shell command in its own process group. A time-out stops the whole group, so no simulator outlives
    its folder, and raises subprocess.TimeoutExpired with the output so far."""
    process = subprocess.Popen(["bash", "-c", command], cwd=ROOT, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.PIPE, text=True, start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        stdout, stderr = process.communicate()
        raise subprocess.TimeoutExpired(command, timeout, output=stdout, stderr=stderr)
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def run_base(commands, name, timeout, workers):
    """Builds the unchanged design with the mutant compiler settings and runs the killer commands on it. A killer
    that fails here would count any mutant as killed. Returns the failed commands."""
    work = BUILD / name
    apply(None, work)
    settings = dict(copy_settings(work), **compile_env(workers))
    failed = []
    for command in commands:
        record_command(work, settings, command)
        env = dict(os.environ, **settings)
        try:
            result = run_command(command, env, timeout)
            with open(work / "test.log", "a") as log:
                log.write(result.stdout + result.stderr)
            if result.returncode != 0:
                failed.append(command)
        except subprocess.TimeoutExpired:
            failed.append(command)
        # Later top-level commands reuse the build.
        settings["QDC_REUSE_BUILD"] = "1"
    return failed


def base_key(row):
    """The base run of a row's killer: one for every top-level killer, one per unit killer, none for a proof."""
    if is_proof(row):
        return None
    return "top" if is_top_level(row) else row["test"]


def run_one(row, timeout, workers):
    """Returns (outcome, detail). Outcomes: killed, survived, waived, equivalent, not proved, not built,
    no check failed, time-out, line gone, ambiguous."""
    where, number = find_text(row)
    if where in ("gone", "ambiguous"):
        return ("line gone" if where == "gone" else "ambiguous"), "run scripts/mutants.py relocate"
    work = BUILD / row["id"]
    apply(row, work, number)
    # A cocotb run stops at its first failed test, which is all the verdict reads.
    settings = dict(copy_settings(work), **compile_env(workers), COCOTB_MAX_FAILURES="1")
    record_command(work, settings, row["test"])
    env = dict(os.environ, **settings)
    try:
        result = run_command(row["test"], env, timeout)
    except subprocess.TimeoutExpired as expired:
        (work / "test.log").write_text((expired.stdout or "") + (expired.stderr or ""))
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
            outcome, detail = unit_verdict(work, output)
            return (outcome, detail) if outcome else ("no check failed", "test failed outside its checks")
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
    if detail:
        return f": {detail} ({row['file']}:{row['line']} {row['old']} -> {row['new']})"
    return f" ({row['file']}:{row['line']} {row['old']} -> {row['new']})"


def run(args):
    rows = read_table()
    units = unit_files()
    enabled = {unit for unit, info in units.items() if info["enabled"] == "yes"}
    chosen = [row for row in rows
              if (row["unit"] in enabled or args.only) and (not args.only or row["id"] in args.only)]
    skipped = [row["id"] for row in rows if row["unit"] not in enabled and not args.only]
    for row in chosen:
        where, number = find_text(row)
        if where == "moved":
            print(f"{row['id']} runs at line {number} of {row['file']}, where its text now stands; make relocate "
                  f"records the move")

    # Every killer also runs on the unchanged design. The top-level base run comes first and fills the compiler
    # cache, so a top-level mutant waits for it and then compiles only the generated files its line changes. A unit
    # build is small, so no unit row waits, and the unit base runs come last. Free workers take the long top-level
    # rows first.
    bases = {}
    top_commands = sorted({row["test"] for row in chosen if base_key(row) == "top"})
    if top_commands:
        bases["top"] = (top_commands, "base")
    for row in chosen:
        key = base_key(row)
        if key not in (None, "top") and key not in bases and args.unit_bases == "run":
            # Named after the first row, because one unit can have rows with different killers.
            bases[key] = ([key], f"base-{row['id']}")
    done = {key: False for key in bases}
    base_failed = []
    tasks = [("base", key) for key in bases if key == "top"]
    tasks += [("row", row) for row in chosen if base_key(row) == "top"]
    tasks += [("row", row) for row in chosen if base_key(row) != "top"]
    tasks += [("base", key) for key in bases if key != "top"]
    ready = threading.Condition()
    results = {}

    def next_task():
        for task in tasks:
            if task[0] == "base" or base_key(task[1]) != "top" or done["top"]:
                tasks.remove(task)
                return task
        return None

    def worker():
        while True:
            with ready:
                task = next_task()
                while task is None and tasks:
                    ready.wait()
                    task = next_task()
                if task is None:
                    return
            kind, item = task
            if kind == "base":
                commands, name = bases[item]
                try:
                    failed = run_base(commands, name, args.timeout, args.jobs)
                except (OSError, subprocess.SubprocessError) as error:
                    failed = [f"{command} ({error})" for command in commands]
                # Mutants take only the compiler cache from a base run, never its folder.
                trim(BUILD / name)
                with ready:
                    base_failed.extend(failed)
                    done[item] = True
                    ready.notify_all()
                continue
            outcome, detail = run_one(item, args.timeout, args.jobs)
            trim(BUILD / item["id"])
            with ready:
                results[item["id"]] = (outcome, detail)
                print(f"{item['id']} {item['unit']} {outcome}{describe(item, outcome, detail)}", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        workers = [pool.submit(worker) for _ in range(args.jobs)]
        for finished in workers:
            finished.result()
    counts = {}
    for outcome, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    for command in base_failed:
        print(f"killer fails on the unchanged design, so its kills do not count: {command}")
    if skipped:
        print(f"not run, unit tests not yet in CI: {' '.join(skipped)}")
    if args.unit_bases == "coverage":
        print("unit killers not run on the unchanged design here, mutants.py bases checks them in the coverage run")
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"mutants: {summary or 'none run'}")
    failed = sum(count for outcome, count in counts.items() if outcome not in ("killed", "waived", "equivalent"))
    return 1 if failed or base_failed or not chosen else 0


# UNIT KILLERS IN THE COVERAGE RUN

def named_tests(command):
    """(file, test) pairs that a pytest command names, with test None for a whole file."""
    words = shlex.split(command)
    if "-k" in words:
        raise ValueError(f"a -k selection cannot be matched in a junit file: {command}")
    pairs = []
    for word in words:
        path, _, test = word.partition("::")
        if path.endswith(".py"):
            pairs.append((path, test or None))
    return pairs


def check_bases(args):
    """Every unit killer of an enabled unit must have passed in the coverage run, which runs it on the unchanged
    design with the same benches. A test missing from the junit file fails the check."""
    rows = read_table()
    enabled = {unit for unit, info in unit_files().items() if info["enabled"] == "yes"}
    commands = sorted({row["test"] for row in rows
                       if row["unit"] in enabled and base_key(row) not in (None, "top")})
    junit = Path(args.junit)
    if not junit.is_file():
        print(f"{junit} is missing, so no unit killer is known to pass on the unchanged design")
        return 1
    cases = {}
    for case in ElementTree.parse(junit).iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        cases.setdefault(case.get("classname", "").replace(".", "/") + ".py", []).append((case.get("name"), failed))
    problems = 0
    for path, test in sorted({pair for command in commands for pair in named_tests(command)}, key=str):
        found = [failed for name, failed in cases.get(path, [])
                 if test is None or name == test or name.startswith(test + "[")]
        verdict = "missing from" if not found else "failed in" if any(found) else "passed in"
        print(f"unit killer {path}{'::' + test if test else ''} {verdict} the coverage run on the unchanged design")
        problems += not found or any(found)
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--unit", help="draw only in this unit")
    relocate_parser = sub.add_parser("relocate")
    relocate_parser.add_argument("--seed", default="1")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=1800)
    # make ci takes the unit killers' runs on the unchanged design from its coverage run, which runs the same
    # benches, and checks them there with the bases command once that run has ended.
    run_parser.add_argument("--unit-bases", choices=("run", "coverage"), default="run")
    bases_parser = sub.add_parser("bases")
    bases_parser.add_argument("junit")
    # Each mutant builds its own simulator, so at most four build at once, and half the cores leave the others to
    # the coverage run beside it.
    # At least two, so that a two-core machine keeps both cores busy once the coverage run beside it has ended
    run_parser.add_argument("--jobs", type=int, default=max(2, min(4, len(os.sched_getaffinity(0)) // 2)))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "relocate":
        return relocate(args)
    if args.command == "bases":
        return check_bases(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
