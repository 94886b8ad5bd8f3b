import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_bench import RTL, UnitBench, known_issue_test, passing_filter, require  # noqa: E402

BENCH = UnitBench(
    top="qdc_queues_tb",
    test_module="queue_tests",
    test_dir=HERE,
    sources=require([RTL / name for name in ("qdc_pkg.sv", "qdc_ram_1r1w.sv", "qdc_age_matrix.sv",
                                              "qdc_row_hit.sv", "qdc_read_queue.sv", "qdc_wdata_buf.sv",
                                              "qdc_wq_forward.sv", "qdc_write_queue.sv",
                                              "checkers/qdc_read_queue_checker.sv",
                                              "checkers/qdc_write_queue_checker.sv",
                                              "checkers/qdc_queues_bind.sv")], "the queues")
    + [HERE / "qdc_queues_tb.sv"],
    build_name="unit_queues",
)

# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {}


def test_queues():
    BENCH.check(os.environ.get("QUEUE_TEST_FILTER", passing_filter(KNOWN_ISSUES)), "queue tests")


test_queues_known_issue = known_issue_test(KNOWN_ISSUES, lambda name: BENCH)
