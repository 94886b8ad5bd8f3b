import os
from pathlib import Path

import cocotb_tools.runner
import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
RTL = Path(os.environ.get("QDC_RTL_DIR", REPO / "rtl"))
BUILD = Path(os.environ.get("QDC_BUILD_DIR", REPO / "build")).resolve() / "unit_timing"

SOURCES = [
    RTL / "qdc_pkg.sv",
    RTL / "qdc_tc_pkg.sv",
    RTL / "qdc_slot_timer.sv",
    RTL / "qdc_bank_machine.sv",
    RTL / "qdc_rank_timer.sv",
    RTL / "qdc_bus_timer.sv",
    RTL / "qdc_timing_checker.sv",
    RTL / "checkers" / "qdc_timing_checker_checker.sv",
    RTL / "checkers" / "qdc_timing_checker_bind.sv",
    HERE / "qdc_timing_tb.sv",
]

TOP = "qdc_timing_tb"

# Two compile jobs, so that several mutant builds can share the machine.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {
    "test_maintenance_right_after_rank_command":
        "a maintenance command waits one cycle after any command of its rank, although the rules allow it at once",
    "test_refresh_after_trp_before_trc":
        "REFab and RFMab wait for ACT + tRC of every bank, not only for tRP after its precharge",
    "test_maintenance_pre":
        "a PRE requested on the maintenance port goes out on lane 3, which the specification keeps for PREab, PREsb, "
        "REF and RFM",
}


def build():
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel=TOP,
        build_dir=BUILD,
        # further submodules of the timing checker are found by file name in the RTL folder
        build_args=["-y", str(RTL), "--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL", "--build-jobs", "2"],
        timescale=("1ns", "1ps"),
    )
    return runner


def run(runner, test_filter, results_name):
    results = runner.test(
        hdl_toplevel=TOP,
        test_module="timing_tests",
        test_dir=HERE,
        build_dir=BUILD,
        results_xml=str(BUILD / results_name),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        test_filter=test_filter,
    )
    return get_results(results)


def test_timing():
    known = "|".join(KNOWN_ISSUES) or "^$"
    total, failed = run(build(), os.environ.get("TIMING_TEST_FILTER", rf"^(?!.*\.(?:{known})$)"), "results.xml")
    assert total > 0 and failed == 0, f"{failed} of {total} timing checker tests failed"


@pytest.mark.xfail(reason="known issue, listed in the README", strict=False)
@pytest.mark.parametrize("name", sorted(KNOWN_ISSUES))
def test_timing_known_issue(name):
    total, failed = run(build(), rf"\.{name}$", f"results_{name}.xml")
    assert total == 1 and failed == 0, KNOWN_ISSUES[name]


if __name__ == "__main__":
    test_timing()
