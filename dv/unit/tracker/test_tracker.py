import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
RTL = Path(os.environ.get("QDC_RTL_DIR", REPO / "rtl"))
BUILD = Path(os.environ.get("QDC_BUILD_DIR", REPO / "build")).resolve() / "unit_tracker"

TOP = "qdc_rh_tracker_tb"

# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {}


def sources():
    files = [RTL / "qdc_pkg.sv", RTL / "qdc_ram_1r1w.sv", RTL / "qdc_rh_tracker.sv"]
    checkers = sorted((RTL / "checkers").glob("qdc_rh_*.sv"))
    missing = [path for path in files if not path.exists()]
    if missing or not checkers:
        pytest.fail(f"tracker sources missing: {[str(path) for path in missing] or 'checker and bind'}")
    binds = [path for path in checkers if path.name.endswith("_bind.sv")]
    return files + [path for path in checkers if path not in binds] + binds + [HERE / "qdc_rh_tracker_tb.sv"]


def build():
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel=TOP,
        build_dir=BUILD,
        # submodules of the tracker are found by file name in the RTL folder
        build_args=["-y", str(RTL), "--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL", "--build-jobs", "2"],
        timescale=("1ns", "1ps"),
    )
    return runner


def run(runner, test_filter, results_name):
    results = runner.test(
        hdl_toplevel=TOP,
        test_module="tracker_tests",
        test_dir=HERE,
        build_dir=BUILD,
        results_xml=str(BUILD / results_name),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+11"],
        test_filter=test_filter,
    )
    return get_results(results)


def test_tracker():
    known = "|".join(KNOWN_ISSUES)
    default = rf"^(?!.*\.(?:{known})$)" if known else None
    total, failed = run(build(), os.environ.get("TRACKER_TEST_FILTER", default), "results.xml")
    assert total > 0 and failed == 0, f"{failed} of {total} tracker tests failed"


@pytest.mark.xfail(reason="known issue, listed in the README", strict=False)
@pytest.mark.parametrize("name", sorted(KNOWN_ISSUES))
def test_tracker_known_issue(name):
    total, failed = run(build(), rf"\.{name}$", f"results_{name}.xml")
    assert total == 1 and failed == 0, KNOWN_ISSUES[name]


if __name__ == "__main__":
    test_tracker()
