"""Builds the ECC, PHY and refresh unit harness on Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from unit_bench import BUILD_ROOT, COVERAGE, COVERAGE_ARGS, RTL, coverage_plusargs  # noqa: E402

BUILD = BUILD_ROOT / "unit_ecc"

SOURCES = [
    RTL / "qdc_pkg.sv",
    RTL / "qdc_gf256.sv",
    RTL / "qdc_gf_dot.sv",
    RTL / "qdc_ecc_enc.sv",
    RTL / "qdc_ecc_dec.sv",
    RTL / "qdc_phy_if.sv",
    RTL / "qdc_find_first.sv",
    RTL / "qdc_refresh_owed.sv",
    RTL / "qdc_refresh.sv",
    RTL / "checkers" / "qdc_ecc_enc_checker.sv",
    RTL / "checkers" / "qdc_ecc_dec_checker.sv",
    RTL / "checkers" / "qdc_phy_if_checker.sv",
    RTL / "checkers" / "qdc_refresh_checker.sv",
    RTL / "checkers" / "qdc_ecc_phy_bind.sv",
    RTL / "checkers" / "qdc_refresh_bind.sv",
    HERE / "qdc_ecc_phy_tb.sv",
]

TOP = "qdc_ecc_phy_tb"


def test_ecc_phy():
    runner = get_runner("verilator")
    runner.build(
        sources=SOURCES,
        hdl_toplevel=TOP,
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL"] + (COVERAGE_ARGS if COVERAGE else []),
        timescale=("1ns", "1ps"),
    )
    runner.test(
        hdl_toplevel=TOP,
        test_module=["test_ecc_phy", "test_refresh"],
        test_dir=HERE,
        build_dir=BUILD,
        results_xml=str(BUILD / "results.xml"),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"] + coverage_plusargs(BUILD / "results.xml"),
        # Rewriting asserts inside galois breaks its numba kernels, so only the tests are rewritten.
        extra_env={"COCOTB_REWRITE_ASSERTION_FILES": "test_*.py"},
    )


if __name__ == "__main__":
    test_ecc_phy()
