import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE.parents[1]), str(HERE), str(HERE.parent)]

from unit_bench import RTL, UnitBench, checkers, known_issue_test, passing_filter, require  # noqa: E402

SMALL_VT_W = 24  # the smallest width the unit takes, wrapped by 512 weight-1 reads
SOURCES = require([RTL / "qdc_pkg.sv", RTL / "qdc_part_acct.sv"] + checkers("*part_acct*.sv"),
                  "the accounting unit") + [HERE / "qdc_part_acct_tb.sv"]


def bench(vt_width):
    return UnitBench(
        top="qdc_part_acct_tb",
        test_module="acct_tests",
        test_dir=HERE,
        sources=SOURCES,
        build_name=f"unit_acct_vt{vt_width}",
        parameters={"VT_W": vt_width},
        extra_env={"QDC_VT_W": str(vt_width)},
    )


# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {}


def test_acct_unit():
    bench(32).check(passing_filter(KNOWN_ISSUES, r"(?!.*wrap)"), "accounting unit tests")


def test_acct_unit_small_virtual_time():
    bench(SMALL_VT_W).check(passing_filter(KNOWN_ISSUES, r".*(wrap|rejoins)"), "virtual-time wrap tests",
                            "results_small.xml")


test_acct_unit_known_issue = known_issue_test(
    KNOWN_ISSUES, lambda name: bench(SMALL_VT_W if "wrap" in name else 32))
