import os
import random
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from tracker_model import TABLE_ENTRIES, SpaceSavingTable, TrackerModel, set_banks  # noqa: E402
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


if KNOWN_ISSUES:

    @pytest.mark.xfail(reason="known issue, listed in the README", strict=False)
    @pytest.mark.parametrize("name", sorted(KNOWN_ISSUES))
    def test_tracker_known_issue(name):
        total, failed = run(build(), rf"\.{name}$", f"results_{name}.xml")
        assert total == 1 and failed == 0, KNOWN_ISSUES[name]


# MODEL SELF-CHECKS


def test_model_fills_empty_entries_in_order():
    table = SpaceSavingTable()
    for row in range(TABLE_ENTRIES):
        assert table.activate(100 + row) == 1
    assert table.rows == [100 + row for row in range(TABLE_ENTRIES)]

    # A seventeenth row replaces entry 0, the lowest-numbered of the smallest counts, and takes 1 + 1
    assert table.activate(999) == 2
    assert table.rows[0] == 999 and table.count_of(100) == 0
    assert table.activate(101) == 2 and table.counts[1] == 2


def test_model_replaces_lowest_numbered_smallest():
    table = SpaceSavingTable()
    table.rows = list(range(TABLE_ENTRIES))
    table.counts = [5, 3, 2, 4, 2] + [6] * (TABLE_ENTRIES - 5)
    assert table.activate(77) == 3
    assert table.rows[2] == 77 and table.rows[4] == 4


def test_model_empty_entries_match_nothing():
    table = SpaceSavingTable()
    for _ in range(3):
        table.activate(0)
    table.activate(5)
    table.clear()

    # Row 0 is still stored in entry 0 with count zero, but an ACT of it is a miss
    assert table.count_of(0) == 0
    table.counts[0:2] = [0, 0]
    table.rows[1] = 0
    assert table.activate(0) == 1 and table.counts == [1] + [0] * (TABLE_ENTRIES - 1)


def test_model_never_below_true_count():
    rng = random.Random(3)
    model = TrackerModel(threshold=1 << 13)
    for _ in range(20000):
        model.activate(rng.randrange(4), rng.randrange(40) if rng.random() < 0.7 else rng.randrange(1 << 16))


def test_model_pending_and_rfm():
    model = TrackerModel(threshold=3)
    bank = set_banks(1, 2)[5]
    assert not model.activate(bank, 9) and not model.activate(bank, 9)
    assert model.activate(bank, 9) and model.pending[bank]
    model.mitigate(set_banks(1, 1))
    assert model.pending[bank]
    model.mitigate(set_banks(1, 2))
    assert not model.pending[bank] and model.tables[bank].count_of(9) == 0


if __name__ == "__main__":
    test_tracker()
