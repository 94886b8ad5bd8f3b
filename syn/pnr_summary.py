#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SIZE = re.compile(r"PNR size cells (\d+) macros (\d+) area ([\d.]+)$")
SLACK = re.compile(r"PNR slack corner (\w+) check (\w+) slack (-?[\d.]+) failing (\d+) start (\S+) end (\S+)$")
NO_PATH = re.compile(r"PNR slack corner (\w+) check (\w+) none$")
ROUTING = re.compile(r"PNR routing nets (\d+) routed (\d+)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
RUNTIME = re.compile(r"RUNTIME (\S+) (\d+) s$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


def parse_run(logs):
    figures = {"slack": {}}
    for line in read(logs / "pnr_report.log"):
        if not line.startswith("PNR "):
            continue
        if match := SIZE.match(line):
            figures["cells"], figures["macros"] = int(match[1]), int(match[2])
            figures["area"] = float(match[3])
        elif match := SLACK.match(line):
            figures["slack"][(match[1], match[2])] = (float(match[3]), int(match[4]), match[5], match[6])
        elif match := NO_PATH.match(line):
            figures["slack"][(match[1], match[2])] = None
        elif match := ROUTING.match(line):
            figures["nets"], figures["routed"] = int(match[1]), int(match[2])
        else:
            raise ReportError(f"{logs / 'pnr_report.log'}: unparsed line: {line}")

    for key in ("cells", "nets"):
        if key not in figures:
            raise ReportError(f"{logs / 'pnr_report.log'}: no {key} section")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["slack"]:
                raise ReportError(f"{logs / 'pnr_report.log'}: no {check} slack at {corner}")

    # The detailed router prints the count after every iteration, and the last one stands.
    counts = [int(match[1]) for line in read(logs / "5_2_route.log") if (match := VIOLATIONS.search(line))]
    if not counts:
        raise ReportError(f"{logs / '5_2_route.log'}: no violation count")
    figures["drc"] = counts[-1]

    lines = read(logs / "runtime.txt")
    match = RUNTIME.match(lines[0]) if len(lines) == 1 else None
    if not match:
        raise ReportError(f"{logs / 'runtime.txt'}: unparsed")
    figures["runtime"] = int(match[2])
    return figures


def problems(figures):
    found = []
    if figures["routed"] != figures["nets"]:
        found.append(f"{figures['nets'] - figures['routed']} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    for (corner, check), slack in sorted(figures["slack"].items()):
        if slack is None:
            found.append(f"no {check} path at {corner}")
        elif slack[0] < 0:
            found.append(f"{check} {slack[0]:+.1f} ps at {corner} ({slack[2]} to {slack[3]})")
    return found


def main():
    parser = argparse.ArgumentParser(description="Summarize layout runs of syn/pnr.sh.")
    parser.add_argument("runs", nargs="+", help="run names, TOP_full or TOP_reduced")
    parser.add_argument("--build", type=Path, default=Path(__file__).resolve().parent.parent / "build" / "pnr")
    args = parser.parse_args()

    header = ["run", "cells", "macros", "area (um2)"]
    header += [f"{check} {corner} (ps)" for corner in CORNERS for check in CHECKS]
    header += ["nets routed", "DRC", "time (min)", "result"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))

    failed = False
    for run in args.runs:
        try:
            figures = parse_run(args.build / "logs" / run)
        except ReportError as error:
            print(f"| {run} | {error} |")
            failed = True
            continue
        slacks = []
        for corner in CORNERS:
            for check in CHECKS:
                slack = figures["slack"][(corner, check)]
                slacks.append("none" if slack is None else f"{slack[0]:+.1f}")
        found = problems(figures)
        failed |= bool(found)
        row = [run, str(figures["cells"]), str(figures["macros"]), f"{figures['area']:.1f}"] + slacks
        row += [f"{figures['routed']} of {figures['nets']}", str(figures["drc"]),
                f"{figures['runtime'] / 60:.0f}", "; ".join(found) or "pass"]
        print("| " + " | ".join(row) + " |")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
