NUM_RANK = 2
NUM_BG = 8
NUM_BA = 4
BANKS_PER_RANK = NUM_BG * NUM_BA
NUM_BANK = NUM_RANK * BANKS_PER_RANK
TABLE_ENTRIES = 16
COUNT_MAX = (1 << 14) - 1


def bank_index(rank, bg, ba):
    return rank * BANKS_PER_RANK + bg * NUM_BA + ba


def set_banks(rank, ba):
    """Banks covered by an RFMsb: bank ba of every bank group of the rank."""
    return [bank_index(rank, bg, ba) for bg in range(NUM_BG)]


def rank_banks(rank):
    return [bank_index(rank, bg, ba) for bg in range(NUM_BG) for ba in range(NUM_BA)]


class SpaceSavingTable:
    """One bank's table of 16 (row, count) entries. An entry with count zero is empty and matches no row."""

    def __init__(self):
        self.rows = [0] * TABLE_ENTRIES
        self.counts = [0] * TABLE_ENTRIES

    def clear(self):
        self.counts = [0] * TABLE_ENTRIES

    def activate(self, row):
        """Counts one ACT of row and returns the count of its entry afterwards."""
        for entry in range(TABLE_ENTRIES):
            if self.counts[entry] and self.rows[entry] == row:
                self.counts[entry] += 1
                return self.counts[entry]

        # Smallest count, lowest-numbered among equals; empty entries have count zero and go first
        victim = min(range(TABLE_ENTRIES), key=lambda entry: (self.counts[entry], entry))
        self.rows[victim] = row
        self.counts[victim] += 1
        return self.counts[victim]

    def count_of(self, row):
        for entry in range(TABLE_ENTRIES):
            if self.counts[entry] and self.rows[entry] == row:
                return self.counts[entry]
        return 0


class TrackerModel:
    """Row-hammer tracker of both ranks: per-bank tables, RFM-pending bits and the true ACT counts."""

    def __init__(self, threshold):
        self.threshold = threshold
        self.reset()

    def reset(self):
        self.tables = [SpaceSavingTable() for _ in range(NUM_BANK)]
        self.pending = [False] * NUM_BANK
        self.true_counts = [dict() for _ in range(NUM_BANK)]
        self.pending_events = 0

    def activate(self, bank, row):
        """An ACT on tc_issue. Returns True when it makes the bank RFM-pending."""
        count = self.tables[bank].activate(row)
        true_count = self.true_counts[bank].get(row, 0) + 1
        self.true_counts[bank][row] = true_count
        assert count >= true_count, f"bank {bank} row {row:#x}: table count {count} below the true count {true_count}"
        assert count <= COUNT_MAX, f"bank {bank} row {row:#x}: count {count} past 14 bits"
        if count >= self.threshold and not self.pending[bank]:
            self.pending[bank] = True
            self.pending_events += 1
            return True
        return False

    def mitigate(self, banks):
        """An RFM covering these banks: each table is cleared and each pending bit drops."""
        for bank in banks:
            self.tables[bank].clear()
            self.pending[bank] = False
            self.true_counts[bank] = {}
