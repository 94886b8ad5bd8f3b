"""Builds the tracker smoke harness on Verilator and runs its directed tests."""

import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_bench import BUILD_ROOT, COVERAGE, COVERAGE_ARGS, RTL, coverage_plusargs  # noqa: E402

BUILD = BUILD_ROOT / "unit_tracker_smoke"

SOURCES = [
    RTL / "qdc_pkg.sv",
    RTL / "qdc_ram_1r1w.sv",
    RTL / "qdc_rh_table.sv",
    RTL / "qdc_rh_tracker.sv",
    RTL / "checkers" / "qdc_rh_table_checker.sv",
    RTL / "checkers" / "qdc_rh_tracker_checker.sv",
    RTL / "checkers" / "qdc_rh_tracker_bind.sv",
    HERE / "qdc_rh_tracker_smoke_tb.sv",
]

TOP = "qdc_rh_tracker_smoke_tb"


def test_tracker_smoke():
    for source in SOURCES:
        assert source.exists(), f"{source} is missing"
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel=TOP,
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL", "--build-jobs", "2"]
        + (COVERAGE_ARGS if COVERAGE else []),
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel=TOP,
        test_module="tracker_smoke_tests",
        test_dir=HERE,
        build_dir=BUILD,
        results_xml=str(BUILD / "results.xml"),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"] + coverage_plusargs(BUILD / "results.xml"),
        extra_env={"COCOTB_REWRITE_ASSERTION_FILES": "tracker_smoke_tests.py"},
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} tracker smoke tests failed"


if __name__ == "__main__":
    test_tracker_smoke()
