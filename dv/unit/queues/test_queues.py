import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
RTL = Path(os.environ.get("QDC_RTL_DIR", REPO / "rtl"))
BUILD = Path(os.environ.get("QDC_BUILD_DIR", REPO / "build")) / "unit_queues"

SOURCES = [
    RTL / "qdc_pkg.sv",
    RTL / "qdc_ram_1r1w.sv",
    RTL / "qdc_age_matrix.sv",
    RTL / "qdc_row_hit.sv",
    RTL / "qdc_read_queue.sv",
    RTL / "qdc_wdata_buf.sv",
    RTL / "qdc_wq_forward.sv",
    RTL / "qdc_write_queue.sv",
    RTL / "checkers" / "qdc_read_queue_checker.sv",
    RTL / "checkers" / "qdc_write_queue_checker.sv",
    RTL / "checkers" / "qdc_queues_bind.sv",
    HERE / "qdc_queues_tb.sv",
]

TOP = "qdc_queues_tb"

# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {}


def build():
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel=TOP,
        build_dir=BUILD,
        # submodules of the queues are found by file name in the RTL folder
        build_args=["-y", str(RTL), "--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL"],
        timescale=("1ns", "1ps"),
    )
    return runner


def run(runner, test_filter, results_name):
    results = runner.test(
        hdl_toplevel=TOP,
        test_module="queue_tests",
        test_dir=HERE,
        build_dir=BUILD,
        results_xml=str(BUILD / results_name),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        test_filter=test_filter,
    )
    return get_results(results)


def test_queues():
    known = "|".join(KNOWN_ISSUES)
    default_filter = rf"^(?!.*\.(?:{known})$)" if KNOWN_ISSUES else ".*"
    total, failed = run(build(), os.environ.get("QUEUE_TEST_FILTER", default_filter), "results.xml")
    assert total > 0 and failed == 0, f"{failed} of {total} queue tests failed"


# An empty parameter list would show as a skipped test, so the runner exists only with known issues.
if KNOWN_ISSUES:
    @pytest.mark.xfail(reason="known issue, listed in the README", strict=False)
    @pytest.mark.parametrize("name", sorted(KNOWN_ISSUES))
    def test_queues_known_issue(name):
        total, failed = run(build(), rf"\.{name}$", f"results_{name}.xml")
        assert total == 1 and failed == 0, KNOWN_ISSUES[name]


if __name__ == "__main__":
    test_queues()
