import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

GATE = Path(__file__).resolve().parent
DV = GATE.parent
REPO = DV.parent
sys.path.insert(0, str(DV))
from test_runner import read_filelist, with_checkers  # noqa: E402

BUILD = Path(os.environ.get("QDC_GATE_BUILD_DIR", REPO / "build" / "gate")).resolve()
NETLIST = Path(os.environ.get("QDC_GATE_NETLIST", REPO / "build" / "synth" / "results" / "qdc_ddrc_reduced" /
                              "1_2_yosys.v")).resolve()
SEED = int(os.environ.get("QDC_SEED", "1"))
BUILD_JOBS = int(os.environ.get("QDC_BUILD_JOBS", "3"))
REUSE = os.environ.get("QDC_REUSE_BUILD") == "1"  # run against existing builds
TOPLEVEL = "qdc_ddrc"

# The reduced RTL runs the top-level test too, so that a failure of the netlist is not one of the reduced sizes. It
# runs from two random initial states. Every flop that steers the controller is reset, so both RTL runs and the
# netlist, whose unreset flops start at X, must issue the same commands in the same cycles.
RTL_CASES = [("test_gate_top", "test_random_mix_reduced")]
RTL_STATES = [SEED + 1, SEED + 2]
NETLIST_CASES = [("test_gate_top", "test_random_mix_reduced"), ("test_gate_reset", "test_reset_outputs_known")]
COMPARED = "test_random_mix_reduced"


def cell_models():
    flow_home = os.environ.get("FLOW_HOME", "")
    stdcell = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(stdcell.glob("*RVT*.v"))
    if not flow_home or not models:
        pytest.fail("FLOW_HOME must point to the OpenROAD flow with the ASAP7 cell models")
    return [str(path) for path in models] + [str(stdcell / "empty.v")]


@pytest.fixture(scope="session")
def rtl_build():
    sources, includes = read_filelist(REPO / "rtl" / "qdc_ddrc.f")
    build_dir = BUILD / "rtl"
    runner = get_runner("verilator")
    if REUSE and (build_dir / TOPLEVEL).exists():
        return runner, build_dir
    runner.build(
        sources=with_checkers(sources),
        includes=includes,
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        defines={"QDC_REDUCED": 1},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-O2",
                    "--build-jobs", str(BUILD_JOBS)],
        timescale=("1ns", "1ps"),
    )
    return runner, build_dir


@pytest.fixture(scope="session")
def netlist_build():
    if not NETLIST.is_file():
        pytest.fail(f"netlist {NETLIST} is missing, run make gate-synth")
    build_dir = BUILD / "netlist"
    runner = get_runner("icarus")
    if REUSE and (build_dir / "sim.vvp").exists():
        return runner, build_dir
    runner.build(
        sources=[str(NETLIST)] + cell_models() + [str(REPO / "rtl" / "asap7" / "fakeregfile_64x64.sv")],
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        build_args=["-g2012"],
        timescale=("1ns", "1ps"),
    )
    return runner, build_dir


def rtl_run(testcase, state):
    return f"{testcase}_state{state}"


def run_case(build, module, testcase, run=None, plusargs=()):
    runner, build_dir = build
    for path in (DV, DV / "tests", GATE):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    test_dir = build_dir / "runs" / (run or testcase)
    test_dir.mkdir(parents=True, exist_ok=True)
    command_log = test_dir / "commands.txt"
    command_log.unlink(missing_ok=True)
    results = runner.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=test_dir,
        seed=SEED,
        plusargs=list(plusargs),
        extra_env={"QDC_SEED": str(SEED), "QDC_RESULTS": str(test_dir / "results.txt"),
                   "QDC_COMMAND_LOG": str(command_log)},
        timescale=("1ns", "1ps"),
        log_file=test_dir / "sim.log",
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase} failed, log in {test_dir}"


@pytest.mark.parametrize("state", RTL_STATES)
@pytest.mark.parametrize("module,testcase", RTL_CASES)
def test_reduced_rtl(rtl_build, module, testcase, state):
    run_case(rtl_build, module, testcase, rtl_run(testcase, state),
             ["+verilator+rand+reset+2", f"+verilator+seed+{state}"])


@pytest.mark.parametrize("module,testcase", NETLIST_CASES)
def test_netlist(netlist_build, module, testcase):
    run_case(netlist_build, module, testcase)


# COMMAND STREAMS

def read_commands(run_dir):
    path = run_dir / "commands.txt"
    lines = path.read_text().splitlines() if path.is_file() else []
    if not lines:
        pytest.fail(f"no command log in {run_dir}, so the comparison cannot run")
    return lines


def compare_commands(left_dir, right_dir):
    """The first line of each log is the run's summary, and every further line one command."""
    left = read_commands(left_dir)
    right = read_commands(right_dir)
    for left_line, right_line in zip(left[1:], right[1:]):
        if left_line != right_line:
            pytest.fail(f"first difference: {left_line} in {left_dir}, {right_line} in {right_dir} "
                        f"({left[0]} against {right[0]})")
    assert left == right, f"{left[0]} in {left_dir}, {right[0]} in {right_dir}"


def test_rtl_initial_state():
    runs = BUILD / "rtl" / "runs"
    compare_commands(runs / rtl_run(COMPARED, RTL_STATES[0]), runs / rtl_run(COMPARED, RTL_STATES[1]))


def test_netlist_matches_rtl():
    compare_commands(BUILD / "rtl" / "runs" / rtl_run(COMPARED, RTL_STATES[0]), BUILD / "netlist" / "runs" / COMPARED)
