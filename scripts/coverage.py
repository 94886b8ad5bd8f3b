#!/usr/bin/env python3
"""Line, branch and cover-property coverage of the RTL from a QDC_COVERAGE=1 run."""
import argparse
import csv
import fnmatch
import importlib.util
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RUN = ROOT / "build" / "coverage"
WAIVERS = ROOT / "dv" / "coverage_waivers.tsv"
UNITS = ROOT / "mutants" / "units.tsv"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"

# Unit benches run by `make coverage`, by build folder
UNIT_BUILDS = ("unit_queues", "unit_timing", "unit_tracker", "unit_acct_vt32", "unit_acct_vt24", "unit_ecc", "regs",
               "ram_flops_64x512", "ram_macro_64x512", "ram_macro_128x100", "ram_macro_32x480", "ram_flops_16x8",
               "acct_smoke", "unit_tracker_smoke")
TOP_BUILD = "dv_top"
EXCLUDED_FOLDERS = ("rtl/checkers/", "rtl/asap7/")  # assertions and macro models are not the design
BLOCKS_LISTED = 30
POINT = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


# INPUTS

def top_level_cases():
    spec = importlib.util.spec_from_file_location("qdc_top_runner", ROOT / "dv" / "test_runner.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return [name for _, name in module.CASES]


def plan_tests():
    """Test names and patterns of the test plan's top-level table."""
    if not TEST_PLAN.is_file():
        raise CoverageError(f"test plan {TEST_PLAN.relative_to(ROOT)} is missing")
    return sorted(set(re.findall(r"``(test_[\w*]+)``", TEST_PLAN.read_text())))


def coverage_files(run):
    """Every coverage file the run must hold, with the problems found. A missing or unreadable file fails the
    check and never counts as zero."""
    problems = []
    files = set()
    for results in sorted(run.rglob("results*.xml")):
        paired = results.with_name(results.name.replace("results", "coverage", 1).replace(".xml", ".dat"))
        files.add(paired)
    for build in UNIT_BUILDS:
        if not list((run / build).glob("coverage*.dat")):
            problems.append(f"no coverage file in {(run / build).relative_to(ROOT)}")
    for case in top_level_cases():
        files.add(run / TOP_BUILD / "runs" / case / "coverage.dat")
    for path in sorted(files):
        if not path.is_file() or path.stat().st_size == 0:
            problems.append(f"missing coverage file {path.relative_to(ROOT)}")
            continue
        with open(path, errors="replace") as handle:
            header = handle.readline()
            first = handle.readline()
        if not header.startswith("# SystemC::Coverage") or not POINT.match(first.rstrip("\n")):
            problems.append(f"{path.relative_to(ROOT)} is not a Verilator coverage file")
    return sorted(files), problems


def merge(files, merged):
    command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        raise CoverageError(f"verilator_coverage could not merge the run: {result.stderr.strip()}")


def annotate(merged, folder):
    command = ["verilator_coverage", "--annotate", str(folder), "--annotate-min", "1", str(merged)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage could not annotate: {result.stderr.strip()}")


def read_points(merged):
    """Points of the merged file as dictionaries with file, line, kind, arm, span, name and count."""
    text = merged.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{merged} is not a Verilator coverage file")
    points = []
    for number, raw in enumerate(text[1:], start=2):
        if not raw.strip():
            continue
        match = POINT.match(raw)
        if not match:
            raise CoverageError(f"{merged}:{number} cannot be parsed")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        if "f" not in fields or "l" not in fields or "page" not in fields:
            raise CoverageError(f"{merged}:{number} has no file, line or page")
        line = int(fields["l"])
        points.append({
            "file": fields["f"],
            "line": line,
            "kind": fields["page"].split("/")[0],
            "arm": fields.get("o", ""),
            "span": span_lines(fields.get("S"), line),
            "name": fields["page"].split("/", 1)[-1],
            "hier": fields.get("h", ""),
            "count": int(match.group(2)),
        })
    return points


def span_lines(span, line):
    if not span:
        return [line]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def relative(path):
    try:
        return Path(path).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def is_design(name):
    return name is not None and name.startswith("rtl/") and not name.startswith(EXCLUDED_FOLDERS)


def read_waivers(path):
    if not path.is_file():
        raise CoverageError(f"waiver file {path.relative_to(ROOT)} is missing")
    waivers = []
    with open(path, newline="") as handle:
        rows = csv.DictReader((row for row in handle if not row.startswith("#")), delimiter="\t")
        for row in rows:
            first, _, last = row["lines"].partition("-")
            if not row.get("reason", "").strip():
                raise CoverageError(f"waiver {row['file']} {row['lines']} gives no reason")
            if row["kind"] not in ("line", "branch", "both"):
                raise CoverageError(f"waiver {row['file']} {row['lines']} has kind {row['kind']}")
            waivers.append({"file": row["file"], "first": int(first), "last": int(last or first),
                            "kind": row["kind"], "reason": row["reason"], "used": False})
    return waivers


def waiver_for(waivers, name, line, kind):
    for waiver in waivers:
        if waiver["file"] == name and waiver["first"] <= line <= waiver["last"] and waiver["kind"] in (kind, "both"):
            return waiver
    return None


# FIGURES

def unit_of_files():
    units = {}
    with open(UNITS, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            for name in row["files"].split():
                units[f"rtl/{name}"] = row["unit"]
    return units


def measure(points, waivers):
    """Line and branch figures per design file. A line is hit when any block spanning it ran. A waiver removes
    only points that never ran, so a waived line that runs counts as covered."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    waived = defaultdict(lambda: [0, 0])
    for point in points:
        name = relative(point["file"])
        if not is_design(name) or point["kind"] not in ("v_line", "v_branch"):
            continue
        for line in point["span"]:
            lines[name][line] = max(lines[name].get(line, 0), point["count"])
        if point["kind"] == "v_branch":
            key = (point["line"], point["arm"], tuple(point["span"]))
            branches[name][key] = branches[name].get(key, 0) + point["count"]

    figures = {}
    for name in sorted(set(lines) | set(branches)):
        kept_lines = {}
        for line, count in lines[name].items():
            waiver = waiver_for(waivers, name, line, "line")
            if waiver and not count:
                waiver["used"] = True
                waived[name][0] += 1
                continue
            kept_lines[line] = count
        kept_branches = {}
        for key, count in branches[name].items():
            waiver = waiver_for(waivers, name, key[0], "branch")
            if waiver and not count:
                waiver["used"] = True
                waived[name][1] += 1
                continue
            kept_branches[key] = count
        figures[name] = {"lines": kept_lines, "branches": kept_branches, "waived": waived[name]}
    return figures


def ratio(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(figure_list):
    line_hit = sum(sum(1 for count in figure["lines"].values() if count) for figure in figure_list)
    line_total = sum(len(figure["lines"]) for figure in figure_list)
    branch_hit = sum(sum(1 for count in figure["branches"].values() if count) for figure in figure_list)
    branch_total = sum(len(figure["branches"]) for figure in figure_list)
    waived_lines = sum(figure["waived"][0] for figure in figure_list)
    waived_branches = sum(figure["waived"][1] for figure in figure_list)
    return line_hit, line_total, branch_hit, branch_total, waived_lines, waived_branches


def row(label, counts):
    line_hit, line_total, branch_hit, branch_total, waived_lines, waived_branches = counts
    return (f"{label:<28} {line_hit:>6}/{line_total:<6} {ratio(line_hit, line_total):6.1f}%   "
            f"{branch_hit:>5}/{branch_total:<5} {ratio(branch_hit, branch_total):6.1f}%   "
            f"{waived_lines:>4} {waived_branches:>4}")


def uncovered_blocks(figures):
    """Runs of unhit lines, at most one blank or comment line apart, largest first."""
    blocks = []
    for name, figure in figures.items():
        missed = sorted(line for line, count in figure["lines"].items() if not count)
        text = (ROOT / name).read_text().splitlines()
        start = previous = None
        for line in missed + [None]:
            if start is not None and (line is None or line - previous > 2):
                first_text = text[start - 1].strip() if start <= len(text) else ""
                blocks.append((previous - start + 1, name, start, previous, first_text))
                start = None
            if line is not None:
                start = line if start is None else start
                previous = line
    return sorted(blocks, key=lambda block: (-block[0], block[1], block[2]))


def cover_properties(points):
    """Cover properties of the bound checkers, by file and line, summed over instances."""
    covers = defaultdict(int)
    for point in points:
        if point["kind"] != "v_user":
            continue
        name = relative(point["file"]) or point["file"]
        covers[(name, point["line"], point["arm"])] += point["count"]
    return covers


# REPORT

def report(run, target, out):
    files, problems = coverage_files(run)
    if problems:
        raise CoverageError("\n".join(problems))
    merged = run / "merged.dat"
    merge(files, merged)
    annotate(merged, run / "annotated")
    points = read_points(merged)
    waivers = read_waivers(WAIVERS)
    figures = measure(points, waivers)
    if not figures:
        raise CoverageError("the merged file holds no point of the RTL")

    units = unit_of_files()
    write = out.append
    write(f"{len(files)} coverage files merged into {merged.relative_to(ROOT)}")
    write("")
    header = f"{'':<28} {'lines':>20}   {'branches':>19}   waived (lines, branches)"
    write(header)
    by_unit = defaultdict(list)
    for name, figure in figures.items():
        by_unit[units.get(name, "shared")].append((name, figure))
    for unit in sorted(by_unit):
        write(row(unit, tally([figure for _, figure in by_unit[unit]])))
        for name, figure in sorted(by_unit[unit]):
            write(row("  " + name[len("rtl/"):], tally([figure])))
    total = tally(list(figures.values()))
    write(row("total", total))
    write("")

    write(f"Largest uncovered blocks ({BLOCKS_LISTED} shown)")
    for size, name, first, last, text in uncovered_blocks(figures)[:BLOCKS_LISTED]:
        where = f"{first}" if first == last else f"{first}-{last}"
        write(f"  {name + ':' + where:<36} {size:>4}  {text[:70]}")
    write("")

    write(f"Waivers ({len(waivers)})")
    for waiver in waivers:
        write(f"  {waiver['file']}:{waiver['first']}-{waiver['last']} {waiver['kind']}: {waiver['reason']}")
    write("")

    missed_branches = sorted((name, key[0], key[1]) for name, figure in figures.items()
                             for key, count in figure["branches"].items() if not count)
    write(f"Uncovered branches ({len(missed_branches)})")
    for name, line, arm in missed_branches:
        text = (ROOT / name).read_text().splitlines()
        write(f"  {name + ':' + str(line):<36} {arm:<9}  {text[line - 1].strip()[:70] if line <= len(text) else ''}")
    write("")

    cases = top_level_cases()
    planned = plan_tests()
    unmatched = [name for name in planned if not fnmatch.filter(cases, name)]
    write(f"Test plan ({len(planned) - len(unmatched)} of {len(planned)} entries ran)")
    for name in unmatched:
        write(f"  {name} is in the test plan but not in the top-level runner")
    write("")

    covers = cover_properties(points)
    write(f"Cover properties ({sum(1 for count in covers.values() if count)} of {len(covers)} reached)")
    for (name, line, arm), count in sorted(covers.items()):
        write(f"  {name + ':' + str(line):<46} {count:>8}  {arm}")
    write("")

    failures = []
    for waiver in waivers:
        where = f"{waiver['file']} {waiver['first']}-{waiver['last']}"
        if not waiver["used"]:
            failures.append(f"waiver {where} matches no uncovered point of the run")
    line_hit, line_total, branch_hit, branch_total = total[:4]
    if ratio(line_hit, line_total) < target:
        failures.append(f"line coverage {ratio(line_hit, line_total):.1f}% is under {target}%")
    if ratio(branch_hit, branch_total) < target:
        failures.append(f"branch coverage {ratio(branch_hit, branch_total):.1f}% is under {target}%")
    missed_covers = [f"{name}:{line}" for (name, line, _), count in sorted(covers.items()) if not count]
    if missed_covers:
        failures.append(f"cover properties never reached: {', '.join(missed_covers)}")
    if unmatched:
        failures.append(f"test plan entries that did not run: {', '.join(unmatched)}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--run", type=Path, default=RUN, help="folder of the QDC_COVERAGE=1 run")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in percent")
    args = parser.parse_args()

    out = []
    try:
        failures = report(args.run.resolve(), args.target, out)
    except CoverageError as error:
        print("\n".join(out))
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    text = "\n".join(out)
    print(text)
    (args.run / "report.txt").write_text(text + "\n")
    for failure in failures:
        print(f"coverage: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
