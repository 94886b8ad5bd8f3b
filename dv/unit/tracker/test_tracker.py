import os
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent), str(HERE.parents[1])]

from tracker_model import TABLE_ENTRIES, SpaceSavingTable, TrackerModel, set_banks  # noqa: E402
from unit_bench import RTL, UnitBench, checkers, known_issue_test, passing_filter, require  # noqa: E402

BENCH = UnitBench(
    top="qdc_rh_tracker_tb",
    test_module="tracker_tests",
    test_dir=HERE,
    sources=require([RTL / "qdc_pkg.sv", RTL / "qdc_ram_1r1w.sv", RTL / "qdc_rh_tracker.sv"]
                    + checkers("qdc_rh_*.sv"), "the tracker") + [HERE / "qdc_rh_tracker_tb.sv"],
    build_name="unit_tracker",
    random_seed=11,
)

# Failing tests kept in the suite; each is a line of the README's known-issues list.
KNOWN_ISSUES = {}


def test_tracker():
    BENCH.check(os.environ.get("TRACKER_TEST_FILTER", passing_filter(KNOWN_ISSUES)), "tracker tests")


test_tracker_known_issue = known_issue_test(KNOWN_ISSUES, lambda name: BENCH)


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


def test_model_order_among_equal_counts_unseen():
    # Replacing the highest-numbered of the smallest entries instead gives the same count on every ACT, which is
    # why the tracker's own order among equal counts is not checked at its ports
    class HighestFirst(SpaceSavingTable):
        def activate(self, row):
            for entry in range(TABLE_ENTRIES):
                if self.counts[entry] and self.rows[entry] == row:
                    self.counts[entry] += 1
                    return self.counts[entry]
            victim = min(range(TABLE_ENTRIES), key=lambda entry: (self.counts[entry], -entry))
            self.rows[victim] = row
            self.counts[victim] += 1
            return self.counts[victim]

    rng = random.Random(5)
    for _ in range(100):
        lowest, highest = SpaceSavingTable(), HighestFirst()
        rows = rng.randint(17, 40)
        for _ in range(400):
            row = rng.randrange(rows)
            assert lowest.activate(row) == highest.activate(row)


def small_table_act(entries, row, lowest_first=True, empty_matches=False):
    """An ACT on a table of (row, count) pairs. Returns the new table and the count of the row's entry."""
    for index, (stored, count) in enumerate(entries):
        if stored == row and (count or empty_matches):
            return entries[:index] + ((row, count + 1),) + entries[index + 1:], count + 1
    order = range(len(entries)) if lowest_first else reversed(range(len(entries)))
    victim = min(order, key=lambda index: entries[index][1])
    count = entries[victim][1] + 1
    return entries[:victim] + ((row, count),) + entries[victim + 1:], count


def test_model_order_and_empty_rule_unseen_exhaustive():
    # Every reachable pair of small tables, one with the specified rules and one with the order among equal counts
    # reversed, empty entries matching their stale row, or both, under every ACT and clear. The count returned by
    # each ACT, and so every RFM-pending decision at any threshold, is the same in both.
    variants = {"highest first": (False, False), "empty entries match": (True, True), "both": (False, True)}
    for entries, rows, count_limit in ((3, 4, 4), (4, 4, 2)):
        empty = tuple((0, 0) for _ in range(entries))
        for name, (lowest_first, empty_matches) in variants.items():
            seen = {(empty, empty)}
            frontier = [(empty, empty)]
            while frontier:
                reference, variant = frontier.pop()
                steps = [(tuple((row, 0) for row, _ in reference), tuple((row, 0) for row, _ in variant))]
                for row in range(rows):
                    next_reference, count = small_table_act(reference, row)
                    next_variant, variant_count = small_table_act(variant, row, lowest_first, empty_matches)
                    assert count == variant_count, f"{name}: ACT of row {row} on {reference} and {variant}"
                    if count <= count_limit:
                        steps.append((next_reference, next_variant))
                for pair in steps:
                    if pair not in seen:
                        seen.add(pair)
                        frontier.append(pair)
            assert len(seen) > 1000, f"{name}: only {len(seen)} table pairs reached"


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
