import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_bench import RTL, UnitBench, known_issue_test, passing_filter, require  # noqa: E402

BENCH = UnitBench(
    top="qdc_timing_tb",
    test_module="timing_tests",
    test_dir=HERE,
    sources=require([RTL / name for name in ("qdc_pkg.sv", "qdc_tc_pkg.sv", "qdc_slot_timer.sv",
                                              "qdc_bank_machine.sv", "qdc_rank_timer.sv", "qdc_bus_timer.sv",
                                              "qdc_timing_checker.sv",
                                              "checkers/qdc_timing_checker_checker.sv",
                                              "checkers/qdc_timing_checker_bind.sv")], "the timing checker")
    + [HERE / "qdc_timing_tb.sv"],
    build_name="unit_timing",
)

# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {}


def test_timing():
    BENCH.check(os.environ.get("TIMING_TEST_FILTER", passing_filter(KNOWN_ISSUES)), "timing checker tests")


test_timing_known_issue = known_issue_test(KNOWN_ISSUES, lambda name: BENCH)
