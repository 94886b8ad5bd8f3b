import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
RTL = Path(os.environ.get("QDC_RTL_DIR", REPO / "rtl"))
BUILD = Path(os.environ.get("QDC_BUILD_DIR", REPO / "build"))
TOP = "qdc_part_acct_tb"
sys.path[:0] = [str(REPO / "dv"), str(HERE)]
SMALL_VT_W = 24  # the smallest width the unit takes, wrapped by 512 weight-1 reads

# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {}


def sources():
    unit = RTL / "qdc_part_acct.sv"
    if not unit.exists():
        pytest.fail(f"{unit} is missing, so the accounting unit cannot be tested")
    checkers = sorted((RTL / "checkers").glob("*part_acct*.sv"))
    binds = [path for path in checkers if path.name.endswith("_bind.sv")]
    modules = [path for path in checkers if path not in binds]
    return [RTL / "qdc_pkg.sv", unit] + modules + binds + [HERE / "qdc_part_acct_tb.sv"]


def build(vt_width):
    build_dir = BUILD / f"unit_acct_vt{vt_width}"
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel=TOP,
        build_dir=build_dir,
        parameters={"VT_W": vt_width},
        # submodules of the unit are found by file name in the RTL folder
        build_args=["-y", str(RTL), "--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL", "--build-jobs", "2"],
        timescale=("1ns", "1ps"),
    )
    return runner, build_dir


def run(vt_width, test_filter, results_name):
    runner, build_dir = build(vt_width)
    results = runner.test(
        hdl_toplevel=TOP,
        test_module="acct_tests",
        test_dir=HERE,
        build_dir=build_dir,
        results_xml=str(build_dir / results_name),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        extra_env={"QDC_VT_W": str(vt_width)},
        test_filter=test_filter,
    )
    return get_results(results)


def passing_filter(extra=""):
    known = "|".join(KNOWN_ISSUES) or "^$"
    return rf"^(?!.*\.(?:{known})$){extra}"


def test_acct_unit():
    total, failed = run(32, passing_filter(r"(?!.*wrap)"), "results.xml")
    assert total > 0 and failed == 0, f"{failed} of {total} accounting unit tests failed"


def test_acct_unit_small_virtual_time():
    total, failed = run(SMALL_VT_W, passing_filter(r".*(wrap|rejoins)"), "results_small.xml")
    assert total > 0 and failed == 0, f"{failed} of {total} virtual-time wrap tests failed"


if KNOWN_ISSUES:

    @pytest.mark.xfail(reason="known issue, listed in the README", strict=False)
    @pytest.mark.parametrize("name", sorted(KNOWN_ISSUES))
    def test_acct_unit_known_issue(name):
        vt_width = SMALL_VT_W if "wrap" in name else 32
        total, failed = run(vt_width, rf"\.{name}$", f"results_{name}.xml")
        assert total == 1 and failed == 0, KNOWN_ISSUES[name]
