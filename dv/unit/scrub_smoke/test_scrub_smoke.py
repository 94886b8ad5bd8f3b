"""Builds the whole controller on Verilator and runs the directed patrol scrub smoke tests."""

import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
DV = REPO / "dv"
BUILD = Path(os.environ.get("QDC_BUILD_DIR", REPO / "build")).resolve() / "unit_scrub_smoke"
FILELIST = Path(os.environ.get("QDC_FILELIST", REPO / "rtl" / "qdc_ddrc.f"))
TOP = "qdc_ddrc"

if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from test_runner import read_filelist, with_checkers  # noqa: E402


def test_scrub_smoke():
    assert FILELIST.exists(), f"{FILELIST} is missing"
    sources, includes = read_filelist(FILELIST)
    sources = with_checkers(sources)
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=includes,
        hdl_toplevel=TOP,
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-O2",
                    "-MAKEFLAGS", "OPT_SLOW=-O0", "--build-jobs", "2"],
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        hdl_toplevel=TOP,
        hdl_toplevel_lang="verilog",
        test_module="scrub_smoke_tests",
        test_dir=HERE,
        build_dir=BUILD,
        results_xml=str(BUILD / "results.xml"),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(DV), str(HERE), os.environ.get("PYTHONPATH", "")]),
                   "COCOTB_REWRITE_ASSERTION_FILES": "scrub_smoke_tests.py"},
        timescale=("1ns", "1ps"),
    )
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} scrub smoke tests failed"


if __name__ == "__main__":
    test_scrub_smoke()
