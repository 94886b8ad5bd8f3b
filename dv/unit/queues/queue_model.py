from dataclasses import dataclass, field

LINE_BYTES = 64
FULL_MASK = (1 << LINE_BYTES) - 1
LATE_FREE = 3  # cycles a freed entry may still match a lookup in the design


def expand_mask(strb: int) -> int:
    """Byte strobes to a 512-bit bit mask."""
    bits = 0
    for byte in range(LINE_BYTES):
        if strb >> byte & 1:
            bits |= 0xFF << (8 * byte)
    return bits


def merge(old: int, new: int, strb: int) -> int:
    bits = expand_mask(strb)
    return (old & ~bits) | (new & bits)


@dataclass
class Entry:
    line: int
    part: int
    mask: int
    data: int
    idx: int | None = None  # write-queue index, bound when the design first names it
    state: str = "merge"  # merge, lock, sent, drained, free
    newest: bool = True
    filled: bool = False
    poison: bool = False
    fill: str = "idle"  # idle, out, done
    partial: bool = False  # allocated partial, so it asks for a fill once it has no predecessor
    freed_at: int | None = None
    pred: "Entry | None" = None
    wait: set = field(default_factory=set)
    waiting_reads: list = field(default_factory=list)  # forward order, oldest first
    history: list = field(default_factory=list)  # (cycle, data, poison, complete) after each change

    def complete(self) -> bool:
        return self.mask == FULL_MASK or self.filled

    def eligible(self) -> bool:
        return (self.state in ("merge", "lock") and self.pred is None and self.fill != "out"
                and self.complete() and not self.wait)

    def wants_fill(self) -> bool:
        return self.state == "merge" and self.pred is None and self.fill == "idle" and self.partial

    def note(self, cycle: int):
        self.history.append((cycle, self.data, self.poison, self.complete()))


@dataclass
class Read:
    idx: int
    line: int
    cycle: int
    entry: Entry | None = None
    pending: bool = False  # missed, RD not issued yet
    done_at: int | None = None


class QueueModel:
    """Ordering rules of the write queue as seen from its ports.

    Every method takes the cycle in which the design sees the event, so same-cycle rules
    (a write installed with a lookup is later, a lookup in a free cycle pins) follow the call order
    the testbench uses: issue events, then lookup, then install, then WDB reads.
    """

    def __init__(self, dram=None):
        self.entries: list[Entry] = []
        self.reads: dict[int, Read] = {}
        self.dram: dict[int, int] = dram if dram is not None else {}
        self.dram_poison: set = set()
        self.releases_merge = 0
        self.releases_free = 0
        self.forwarded: list = []

    # LOOKUP AND INSTALL
    def newest(self, line: int) -> Entry | None:
        for entry in self.entries:
            if entry.line == line and entry.newest and entry.state != "free":
                return entry
        return None

    def lookup(self, cycle: int, idx: int, line: int) -> bool:
        read = Read(idx=idx, line=line, cycle=cycle)
        self.reads[idx] = read
        entry = self.newest(line)
        if entry is None:
            read.pending = True
            return False
        read.entry = entry
        entry.waiting_reads.append(read)
        return True

    def install(self, cycle: int, line: int, part: int, strb: int, data: int) -> Entry:
        entry = self.newest(line)
        if entry is not None and entry.state == "merge":
            entry.data = merge(entry.data, data, strb)
            entry.mask |= strb
            if entry.mask == FULL_MASK:
                entry.poison = False
            entry.note(cycle)
            self.releases_merge += 1
            return entry
        new = Entry(line=line, part=part, mask=strb, data=merge(0, data, strb), partial=strb != FULL_MASK)
        if entry is not None:
            entry.newest = False
            if entry.state == "lock":
                new.pred = entry
        new.wait = {read.idx for read in self.reads.values() if read.pending and read.line == line}
        new.note(cycle)
        self.entries.append(new)
        return new

    # SCHEDULER AND ISSUE EVENTS
    def lock(self, entry: Entry):
        assert entry.state in ("merge", "lock"), f"pick of entry {entry.idx} in state {entry.state}"
        entry.state = "lock"

    def wr_issued(self, entry: Entry):
        assert entry.state == "lock", f"WR event for entry {entry.idx} in state {entry.state}"
        assert entry.eligible(), f"WR of entry {entry.idx} issued while it may not issue"
        entry.state = "sent"
        self.dram[entry.line] = entry.data
        if entry.poison:
            self.dram_poison.add(entry.line)
        else:
            self.dram_poison.discard(entry.line)
        for other in self.entries:
            if other.pred is entry:
                other.pred = None

    def rd_issued(self, idx: int, cycle: int):
        read = self.reads[idx]
        assert read.pending, f"RD event for read {idx} that does not go to the DRAM"
        read.pending = False
        read.done_at = cycle
        for entry in self.entries:
            entry.wait.discard(idx)

    # FILL
    def fill_sent(self, entry: Entry):
        assert entry.wants_fill(), f"fill of entry {entry.idx} not expected"
        entry.fill = "out"

    def fill_withdrawn(self, entry: Entry):
        assert entry.fill == "out", f"withdrawal of entry {entry.idx} without an outstanding fill"
        entry.fill = "idle"

    def fill_line(self, line: int) -> tuple[int, bool]:
        return self.dram.get(line, 0), line in self.dram_poison

    def fill_merged(self, cycle: int, entry: Entry, data: int, ue: bool):
        assert entry.fill == "out", f"fill return for entry {entry.idx} without a fill"
        entry.fill = "done"
        if entry.mask == FULL_MASK:
            return
        entry.data = merge(data, entry.data, entry.mask)
        entry.filled = True
        if ue:
            entry.poison = True
        entry.note(cycle)

    # WRITE DATA BUFFER READS
    def wdb_read(self, entry: Entry, cycle: int) -> tuple[int, bool]:
        assert entry.state == "sent", f"WDB read of entry {entry.idx} in state {entry.state}"
        entry.state = "drained"
        self.try_free(entry, cycle)
        return entry.data, entry.poison

    def try_free(self, entry: Entry, cycle: int):
        if entry.state == "drained" and not entry.waiting_reads:
            entry.state = "free"
            entry.freed_at = cycle
            self.releases_free += 1

    def late_hit(self, cycle: int, idx: int) -> bool:
        """A lookup shortly after a free may still match the entry; it then pins it again."""
        read = self.reads[idx]
        live = [e for e in self.entries if e.line == read.line and e.state != "free" and e.history[0][0] < read.cycle]
        freed = [e for e in self.entries if e.line == read.line and e.state == "free"
                 and e.freed_at is not None and e.freed_at >= cycle - LATE_FREE]
        if live or not freed or not read.pending:
            return False
        entry = freed[-1]
        entry.state = "drained"
        entry.newest = not any(e.line == read.line and e.state != "free" and e is not entry for e in self.entries)
        entry.freed_at = None
        self.releases_free -= 1
        read.pending = False
        read.entry = entry
        entry.waiting_reads.append(read)
        for other in self.entries:
            other.wait.discard(idx)
        return True

    def forward(self, idx: int, data: int, err: bool, cycle: int):
        read = self.reads[idx]
        entry = read.entry
        assert entry is not None, f"forward for read {idx} that missed"
        assert entry.waiting_reads and entry.waiting_reads[0] is read, \
            f"read {idx} forwarded before older reads of entry {entry.idx}"
        assert entry.complete(), f"read {idx} forwarded from incomplete entry {entry.idx}"
        before = [h for h in entry.history if h[0] <= read.cycle]
        after = [h for h in entry.history if h[0] > read.cycle]
        allowed = [(d, p) for _, d, p, whole in before[-1:] + after if whole]
        assert (data, err) in allowed, f"read {idx} forwarded data that entry {entry.idx} never held"
        entry.waiting_reads.pop(0)
        read.entry = None
        read.done_at = cycle
        self.forwarded.append(idx)
        self.try_free(entry, cycle)

