import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import queue_bus as bus
from queue_bench import Bench, val
from queue_model import FULL_MASK

LINE_A = bus.addr(bg=1, ba=2, row=5, col=3)
LINE_B = bus.addr(rank=1, bg=6, ba=1, row=300, col=77)
LOW_HALF = (1 << 32) - 1  # byte strobes of bytes 0..31
HIGH_HALF = FULL_MASK ^ LOW_HALF
LOW_HALF_BITS = (1 << 256) - 1  # data bits of bytes 0..31
PROGRESS_WAIT = 4  # cycles for a lookup or RD event to reach the exports


def pattern(write_id: int) -> int:
    """A line whose every byte names its write."""
    return int.from_bytes(bytes([write_id & 0xFF]) * 64, "little")


async def bench(dut, seed=1) -> Bench:
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    tb = Bench(dut, seed)
    await tb.start()
    return tb


def fill_out(tb: Bench, line: int) -> bool:
    entry = tb.entry_of(line)
    return entry is not None and entry.fill == "out"


async def until(tb: Bench, condition, limit=30):
    for _ in range(limit):
        if condition():
            return
        await tb.step()
    assert condition(), f"cycle {tb.cycle}: condition not reached in {limit} cycles"


# BASIC FLOWS
@cocotb.test()
async def test_full_write_then_read_forwards(dut):
    """A read of a line with a full write is forwarded the written line."""
    tb = await bench(dut)
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step()
    tb.read(0, LINE_A)
    await tb.step()
    await until(tb, lambda: 0 in tb.model.forwarded)
    await tb.drain()


@cocotb.test()
async def test_partial_write_fill_merge(dut):
    """A partial write fetches its fill, merges it under the inverse mask and writes the whole line."""
    tb = await bench(dut)
    tb.model.dram[LINE_A] = pattern(0xA0)
    tb.write(LINE_A, LOW_HALF, pattern(1))
    await tb.step()
    tb.read(0, LINE_A)
    await tb.step()
    await until(tb, lambda: 0 in tb.model.forwarded)
    await tb.drain()
    assert tb.model.dram[LINE_A] == (pattern(1) & ((1 << 256) - 1)) | (pattern(0xA0) & ~((1 << 256) - 1))


@cocotb.test()
async def test_merge_returns_entry(dut):
    """Writes to a mergeable entry merge byte by byte and release their reserved entry."""
    tb = await bench(dut)
    tb.write(LINE_A, LOW_HALF, pattern(1))
    await tb.step()
    tb.write(LINE_A, HIGH_HALF, pattern(2))
    await tb.step()
    tb.write(LINE_B, FULL_MASK, pattern(3))
    await tb.step(3)
    assert tb.releases["merge"] == 1
    await tb.drain()


@cocotb.test()
async def test_locked_entry_gets_successor(dut):
    """After the lock a write takes a new entry that waits for the older WR, a write in the lock cycle merges."""
    tb = await bench(dut)
    tb.auto_wdb = False
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step(3)
    first = tb.entry_of(LINE_A)
    tb.pick_write(first, drop=True)
    tb.write(LINE_A, LOW_HALF, pattern(2))  # same cycle as the lock: merges
    await tb.step()
    tb.write(LINE_A, HIGH_HALF, pattern(3))  # after the lock: new entry behind the dropped WR
    await tb.step(4)
    second = tb.entry_of(LINE_A)
    assert second is not first and second.pred is first
    assert second.fill == "idle", "successor asked for its fill before the older WR"
    tb.pick_write(first)
    await tb.step(2)
    tb.wdb_queue.append((tb.cycle + 1, first))
    tb.auto_wdb = True
    await tb.drain()
    assert tb.model.dram[LINE_A] == (pattern(2) & ((1 << 256) - 1)) | (pattern(3) & ~((1 << 256) - 1))


# ORDERING CASES FOUND BY THE MODELS
@cocotb.test()
async def test_forward_while_older_reads_wait(dut):
    """A read matching an entry that holds an older read in its wait row is forwarded at once.

    The older read still goes to the DRAM ahead of the entry's WR and returns the line without it.
    """
    tb = await bench(dut)
    tb.read(0, LINE_A)
    await tb.step()
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step()
    tb.read(1, LINE_A)
    await tb.step()
    entry = tb.entry_of(LINE_A)
    await until(tb, lambda: 1 in tb.model.forwarded)
    assert entry.wait == {0} and tb.model.reads[0].pending, "older read left the wait row early"
    assert entry.state == "merge", "entry took its WR before the older read's RD"
    tb.pick_read(0)
    await tb.step(2)
    await tb.drain()


@cocotb.test()
async def test_forwards_oldest_first(dut):
    """Two reads of one entry are forwarded in lookup order even with a merge in between."""
    tb = await bench(dut)
    tb.fwd_ready = 1
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step()
    tb.write(LINE_A, FULL_MASK, pattern(2))
    tb.read(0, LINE_A)
    await tb.step()
    tb.read(1, LINE_A)
    tb.write(LINE_A, LOW_HALF, pattern(3))
    await tb.step()
    await until(tb, lambda: {0, 1} <= set(tb.model.forwarded))
    assert tb.model.forwarded.index(0) < tb.model.forwarded.index(1)
    await tb.drain()


@cocotb.test()
async def test_wr_waits_for_older_reads(dut):
    """A WR waits until every read of its line looked up before its allocation has sent its RD."""
    tb = await bench(dut)
    tb.read(0, LINE_A)
    await tb.step()
    tb.read(1, LINE_A)
    await tb.step()
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step()
    tb.read(2, LINE_A)
    await tb.step(PROGRESS_WAIT)
    entry = tb.entry_of(LINE_A)
    assert entry.wait == {0, 1}
    tb.pick_read(1)
    await tb.step(PROGRESS_WAIT)
    assert entry.state == "merge" and entry.wait == {0}
    tb.pick_read(0)
    await tb.step(2)
    await tb.drain()
    assert tb.model.forwarded == [2]


@cocotb.test()
async def test_fill_outstanding_holds_wr(dut):
    """A WR waits for its outstanding fill; the fill is discarded when the mask filled up, error and all."""
    tb = await bench(dut)
    tb.auto_fill = False
    tb.model.dram[LINE_A] = pattern(0xA0)
    tb.write(LINE_A, LOW_HALF, pattern(1))
    await until(tb, lambda: fill_out(tb, LINE_A))
    entry = tb.entry_of(LINE_A)
    await until(tb, lambda: id(entry) in tb.fill_rq_idx)
    tb.fill_ue[id(entry)] = True
    tb.pick_fill(entry)
    await tb.step()
    tb.write(LINE_A, HIGH_HALF, pattern(2))
    await tb.step(3)
    assert entry.mask == FULL_MASK and entry.fill == "out" and not entry.eligible()
    tb.auto_fill = True
    await until(tb, lambda: entry.fill == "done")
    assert not entry.poison
    tb.read(0, LINE_A)
    await tb.step()
    await tb.drain()
    assert tb.model.dram[LINE_A] == (pattern(1) & ((1 << 256) - 1)) | (pattern(2) & ~((1 << 256) - 1))


@cocotb.test()
async def test_poisoned_fill(dut):
    """An uncorrectable fill poisons the entry: forwards carry the error, the WR carries poison."""
    tb = await bench(dut)
    tb.write(LINE_A, LOW_HALF, pattern(1))
    await until(tb, lambda: fill_out(tb, LINE_A))
    tb.fill_ue[id(tb.entry_of(LINE_A))] = True
    tb.read(0, LINE_A)
    await tb.step()
    await until(tb, lambda: 0 in tb.model.forwarded)
    await tb.drain()
    assert LINE_A in tb.model.dram_poison


@cocotb.test()
async def test_poison_kept_by_partial_writes(dut):
    """A poisoned line stays poisoned when partial writes in separate entries cover it; a full write clears it."""
    tb = await bench(dut)
    tb.write(LINE_A, HIGH_HALF, pattern(1))
    await until(tb, lambda: fill_out(tb, LINE_A))
    tb.fill_ue[id(tb.entry_of(LINE_A))] = True
    await tb.drain()
    tb.write(LINE_A, LOW_HALF, pattern(2))
    await tb.step()
    await tb.drain()
    assert LINE_A in tb.model.dram_poison, "fill of a poisoned line must be uncorrectable"
    tb.write(LINE_A, FULL_MASK, pattern(3))
    await tb.step()
    tb.read(0, LINE_A)
    await tb.step()
    await tb.drain()
    assert LINE_A not in tb.model.dram_poison


@cocotb.test()
async def test_alloc_after_missed_lookup_waits(dut):
    """An entry allocated in the cycle after a read's miss waits for that read's RD."""
    tb = await bench(dut)
    tb.read(0, LINE_A)
    await tb.step()
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step(PROGRESS_WAIT)
    entry = tb.entry_of(LINE_A)
    assert entry.wait == {0}
    tb.read(1, LINE_A)
    await tb.step(PROGRESS_WAIT)
    tb.pick_read(0)
    await tb.step(2)
    await tb.drain()


@cocotb.test()
async def test_alloc_in_rd_event_cycle(dut):
    """An entry allocated in the cycle its line's RD event arrives does not wait on that read."""
    tb = await bench(dut)
    tb.read(0, LINE_A)
    await tb.step(3)
    tb.pick_read(0)
    await tb.step()
    tb.write(LINE_A, FULL_MASK, pattern(1))  # same cycle as the RD event
    await tb.step()
    entry = tb.entry_of(LINE_A)
    assert entry.wait == set()
    tb.read(1, LINE_A)
    await tb.step()
    await until(tb, lambda: 1 in tb.model.forwarded)
    await tb.drain()


@cocotb.test()
async def test_alloc_in_wr_event_cycle(dut):
    """An entry allocated in the cycle the older WR's event arrives has no predecessor."""
    tb = await bench(dut)
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step(3)
    tb.pick_write(tb.entry_of(LINE_A))
    await tb.step()
    tb.write(LINE_A, LOW_HALF, pattern(2))  # same cycle as the WR event
    await tb.step()
    entry = tb.entry_of(LINE_A)
    assert entry.pred is None
    tb.read(0, LINE_A)
    await tb.step()
    await until(tb, lambda: 0 in tb.model.forwarded)
    await tb.drain()


@cocotb.test()
async def test_lookup_in_free_cycle(dut):
    """A lookup in the cycle of the entry's WR data read pins the entry and is forwarded from it."""
    tb = await bench(dut)
    tb.auto_wdb = False
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step(3)
    entry = tb.entry_of(LINE_A)
    tb.pick_write(entry)
    await tb.step(3)
    tb.wdb_queue.append((tb.cycle, entry))
    tb.read(0, LINE_A)
    await tb.step()
    assert entry.state == "drained"
    tb.write(LINE_B, FULL_MASK, pattern(2))
    await tb.step()
    await until(tb, lambda: 0 in tb.model.forwarded)
    tb.auto_wdb = True
    await tb.drain()


@cocotb.test()
async def test_export_drops_after_wr_event(dut):
    """The WR candidate drops in the cycle after the WR event, so a two-cycle pick mask suffices."""
    tb = await bench(dut)
    tb.write(LINE_A, FULL_MASK, pattern(1))
    await tb.step(3)
    entry = tb.entry_of(LINE_A)
    tb.pick_write(entry)
    await tb.step(2)
    valid = int(dut.wq_sched_valid_o.value)
    assert not valid >> entry.idx & 1, "WR still offered two cycles after its pick"
    await tb.drain()


@cocotb.test()
async def test_install_ready_from_registered_state(dut):
    """wq_fe_install_ready does not change with the inputs of its own cycle (a fill arriving included)."""
    tb = await bench(dut)
    tb.write(LINE_A, LOW_HALF, pattern(1))
    await tb.step()
    await until(tb, lambda: fill_out(tb, LINE_A))
    await until(tb, lambda: bool(tb.dec_queue) or tb.fill_merge_next is not None, limit=40)
    await until(tb, lambda: tb.fill_merge_next is not None, limit=20)
    tb.write(LINE_B, FULL_MASK, pattern(2))
    await tb.drain()
    assert tb.ready_glitches == 0, \
        f"ready changed within the cycle: {[item for item in tb.log if item[1] == 'ready changed']}"


# FATAL PHY ERROR
def distinct_line(n: int) -> int:
    return bus.addr(rank=n & 1, bg=n >> 1 & 7, ba=n >> 4 & 3, row=100 + n, col=n & 0x7F)


@cocotb.test()
async def test_fatal_error_with_full_write_queue(dut):
    """After a fatal PHY error every held and every new write leaves without a WR and every read completes.

    The write queue is full when the error comes, with a WR whose data is read after it, a fill
    whose burst returns after it, fills that never issued and a read waiting on an incomplete entry.
    """
    tb = await bench(dut)
    tb.auto_fill = False
    rng = random.Random(21)
    strobes = [FULL_MASK, LOW_HALF, HIGH_HALF, 0xFF]
    sent = distinct_line(0)
    filled = distinct_line(1)
    tb.write(sent, FULL_MASK, pattern(1), part=0)
    await tb.step()
    tb.write(filled, LOW_HALF, pattern(2), part=1)
    await tb.step()
    for n in range(2, bus.WQ_DEPTH - 2):
        tb.write(distinct_line(n), strobes[n % 4], pattern(n), part=n % 4)
        await tb.step()
        await until(tb, lambda: tb.pending_write is None)
    tb.write(distinct_line(3), HIGH_HALF, pattern(0x70), part=3)  # merges and returns its entry
    await tb.step()
    await until(tb, lambda: tb.credit == 1, limit=10)
    tb.write(distinct_line(bus.WQ_DEPTH - 2), FULL_MASK, pattern(0x71), part=2)
    await tb.step()
    await until(tb, lambda: tb.pending_write is None)
    assert tb.credit == 0 and sum(e.state != "free" for e in tb.model.entries) == bus.WQ_DEPTH - 1
    tb.read(0, distinct_line(2))  # waits on an entry whose fill never issued
    await tb.step()
    tb.read(1, distinct_line(200))  # misses and waits for its RD
    await tb.step()
    tb.read(2, distinct_line(4))  # forwarded from a full entry before the error
    await tb.step()
    await until(tb, lambda: 2 in tb.model.forwarded)

    # WR of one entry and fill RD of another in the last cycles before the error
    await until(tb, lambda: id(tb.entry_of(filled)) in tb.fill_rq_idx)
    await until(tb, lambda: tb.entry_of(sent).idx is not None)
    tb.pick_write(tb.entry_of(sent))
    await tb.step()
    tb.pick_fill(tb.entry_of(filled))
    await tb.step()
    tb.raise_fatal()
    await tb.step()
    assert tb.model.reads[0].entry is not None, "read waiting on an incomplete entry forwarded before the error"

    # new writes and reads on several partitions, as the front end's credit allows
    written = 0
    next_read = 3
    for _ in range(600):
        if written == 120 and next_read == bus.RQ_HOST:
            break
        if written < 120 and tb.pending_write is None and tb.credit > 0:
            n = rng.randrange(80)
            tb.write(distinct_line(n), rng.choice(strobes), pattern(0x80 + written), part=rng.choice((0, 2, 5, 9)))
            written += 1
        if next_read < bus.RQ_HOST and rng.random() < 0.3:
            tb.read(next_read, distinct_line(rng.randrange(80)), part=rng.choice((0, 5)))
            next_read += 1
        await tb.step()
    assert written == 120 and next_read == bus.RQ_HOST, "writes or reads not accepted after the fatal error"
    await tb.drain_fatal()
    assert tb.stats["WR"] == 1 and tb.stats["fill"] == 1
    assert all(tb.model.reads[idx].done_at >= tb.fatal_cycle for idx in (0, 1))


@cocotb.test()
async def test_fatal_error_reads_of_one_bank(dut):
    """Reads queued on one bank, one waiting on a write entry, and reads after the error all complete."""
    tb = await bench(dut)
    tb.auto_fill = False
    rows = [bus.addr(bg=3, ba=1, row=40 + n, col=n) for n in range(40)]
    tb.write(rows[3], LOW_HALF, pattern(3), part=1)
    await tb.step()
    await until(tb, lambda: fill_out(tb, rows[3]))
    for n in range(12):
        tb.read(n, rows[n], part=n % 3)
        await tb.step()
    assert tb.model.reads[3].entry is not None, "read of the partial line did not wait on its entry"
    await until(tb, lambda: tb.rq_offered(0) and tb.rq_offered(1))
    tb.pick_read(0)
    await tb.step()
    tb.pick_read(1)
    await tb.step()
    tb.raise_fatal()
    await tb.step()

    # more reads of the same bank, the partial line and other banks, one per cycle
    for n in range(12, bus.RQ_HOST):
        line = rows[n % 40] if n % 4 else distinct_line(n)
        tb.read(n, line, part=n % 5)
        await tb.step()
    await tb.drain_fatal(limit=bus.RQ_HOST + 40)
    assert all(tb.model.reads[n].done_at >= tb.fatal_cycle for n in range(2, 12))


# CAPPED PARTITIONS
@cocotb.test()
async def test_capped_partition_takes_no_fill_index(dut):
    """Partial writes of a capped partition take no fill index, so another partition's fill and read complete."""
    tb = await bench(dut)
    tb.hold_partitions({1})
    capped = [distinct_line(10 + n) for n in range(6)]
    for n, line in enumerate(capped):
        tb.write(line, LOW_HALF, pattern(0x10 + n), part=1)
        await tb.step()
    await tb.step(PROGRESS_WAIT)
    assert all(tb.entry_of(line).fill == "idle" for line in capped), "capped partition sent a fill"
    tb.model.dram[LINE_B] = pattern(0xB0)
    tb.write(LINE_B, HIGH_HALF, pattern(7), part=2)
    await tb.step()
    tb.read(0, LINE_B, part=2)
    await tb.step()
    await until(tb, lambda: 0 in tb.model.forwarded, limit=40)
    tb.hold_partitions(set())
    await tb.drain()
    assert tb.model.dram[LINE_B] == (pattern(0xB0) & LOW_HALF_BITS) | (pattern(7) & ~LOW_HALF_BITS)


@cocotb.test()
async def test_capped_fill_request_withdrawn(dut):
    """A fill request not yet taken is withdrawn when its partition becomes ACT-limited.

    Four fills of partition 3 hold the internal read indexes and a fifth waits for one. One of
    the four is issued in the cycle before the limit, and its index must go to partition 2's fill.
    """
    tb = await bench(dut)
    tb.auto_fill = False
    lines = [distinct_line(20 + n) for n in range(5)]
    for n, line in enumerate(lines):
        tb.write(line, LOW_HALF, pattern(0x20 + n), part=3)
        await tb.step()
    await until(tb, lambda: all(fill_out(tb, line) for line in lines[:4]))
    await until(tb, lambda: bus.unpack("fill_req", val(dut.wq_rq_fill_req_o))["valid"] == 1)
    first = tb.entry_of(lines[0])
    await until(tb, lambda: id(first) in tb.fill_rq_idx)
    tb.pick_fill(first)
    await tb.step()
    tb.hold_partitions({3}, act_limited=True)
    await tb.step()
    tb.write(LINE_B, HIGH_HALF, pattern(7), part=2)
    await tb.step()
    tb.read(0, LINE_B, part=2)
    await tb.step()
    tb.auto_fill = True
    await until(tb, lambda: 0 in tb.model.forwarded, limit=60)
    assert tb.entry_of(lines[4]).fill == "idle", "withdrawn fill came back while its partition is limited"
    tb.hold_partitions(set())
    await tb.drain()


@cocotb.test()
async def test_capped_fill_withdrawn_from_read_queue(dut):
    """Fills the read queue holds are withdrawn once their partition is capped.

    Four fills of partition 4 take every internal read index before the cap. After it, partition
    2's fill gets an index and its read completes, and partition 4's fills come back once the cap
    lifts.
    """
    tb = await bench(dut)
    tb.auto_fill = False
    lines = [distinct_line(30 + n) for n in range(4)]
    for n, line in enumerate(lines):
        tb.write(line, LOW_HALF, pattern(0x30 + n), part=4)
        await tb.step()
    await until(tb, lambda: all(id(tb.entry_of(line)) in tb.fill_rq_idx for line in lines))
    tb.hold_partitions({4})
    await until(tb, lambda: tb.withdrawals == len(lines), limit=20)
    assert all(tb.entry_of(line).fill == "idle" for line in lines)

    tb.auto_fill = True
    tb.model.dram[LINE_B] = pattern(0xB0)
    tb.write(LINE_B, HIGH_HALF, pattern(7), part=2)
    await tb.step()
    tb.read(0, LINE_B, part=2)
    await tb.step()
    await until(tb, lambda: 0 in tb.model.forwarded, limit=60)
    assert all(tb.entry_of(line).fill == "idle" for line in lines), "fill sent while its partition is capped"
    tb.hold_partitions(set())
    await tb.drain()
    assert tb.model.dram[LINE_B] == (pattern(0xB0) & LOW_HALF_BITS) | (pattern(7) & ~LOW_HALF_BITS)


@cocotb.test()
async def test_capped_fill_for_other_partition_read(dut):
    """A read of another partition lifts the cap from the fill it waits on.

    Partition 1 is capped when it writes half of a line, so its entry asks for no fill. Partition
    5 then reads the line, and the fill goes out and the read is forwarded while the cap stays.
    Partition 4's fills in the read queue are kept under its cap where partition 2 reads their
    lines, and the others are withdrawn.
    """
    tb = await bench(dut)
    tb.hold_partitions({1})
    tb.model.dram[LINE_B] = pattern(0xB1)
    tb.write(LINE_B, HIGH_HALF, pattern(9), part=1)
    await tb.step()
    await tb.step(PROGRESS_WAIT)
    assert tb.entry_of(LINE_B).fill == "idle", "capped partition sent a fill"
    tb.read(0, LINE_B, part=5)
    await tb.step()
    await until(tb, lambda: 0 in tb.model.forwarded, limit=60)

    tb.auto_fill = False
    lines = [distinct_line(40 + n) for n in range(4)]
    for n, line in enumerate(lines):
        tb.write(line, LOW_HALF, pattern(0x40 + n), part=4)
        await tb.step()
    await until(tb, lambda: all(id(tb.entry_of(line)) in tb.fill_rq_idx for line in lines))
    for n, line in enumerate(lines[:2]):
        tb.read(1 + n, line, part=2)
        await tb.step()
    await tb.step(PROGRESS_WAIT)
    tb.hold_partitions({1, 4})
    await until(tb, lambda: tb.withdrawals == 2, limit=20)
    await tb.step(PROGRESS_WAIT)
    assert tb.withdrawals == 2, "fill withdrawn while a read of another partition waits on it"
    assert all(tb.entry_of(line).fill == "out" for line in lines[:2])
    tb.auto_fill = True
    await until(tb, lambda: {1, 2} <= set(tb.model.forwarded), limit=60)
    tb.hold_partitions(set())
    await tb.drain()
    assert tb.model.dram[LINE_B] == (pattern(0xB1) & LOW_HALF_BITS) | (pattern(9) & ~LOW_HALF_BITS)


@cocotb.test()
async def test_filled_entry_drops_its_fill(dut):
    """A fill whose entry a later write fills is dropped before its RD, and the WR goes without it."""
    tb = await bench(dut)
    tb.auto_fill = False
    tb.model.dram[LINE_A] = pattern(0xA0)
    tb.write(LINE_A, LOW_HALF, pattern(1))
    await until(tb, lambda: tb.entry_of(LINE_A) is not None and id(tb.entry_of(LINE_A)) in tb.fill_rq_idx)
    entry = tb.entry_of(LINE_A)
    tb.write(LINE_A, HIGH_HALF, pattern(2))
    await until(tb, lambda: tb.withdrawals == 1, limit=20)
    assert entry.fill == "idle" and entry.eligible()
    tb.auto_fill = True
    await tb.drain()
    assert tb.stats["fill"] == 0, "a fill RD went out for a filled entry"
    assert tb.model.dram[LINE_A] == (pattern(1) & LOW_HALF_BITS) | (pattern(2) & ~LOW_HALF_BITS)


@cocotb.test()
async def test_filled_entry_drops_its_fill_request(dut):
    """A fill request the read queue has not taken is dropped when later writes fill its entry."""
    tb = await bench(dut)
    tb.auto_fill = False
    lines = [distinct_line(40 + n) for n in range(5)]
    for n, line in enumerate(lines):
        tb.write(line, LOW_HALF, pattern(0x40 + n), part=1)
        await tb.step()
    await until(tb, lambda: all(fill_out(tb, line) for line in lines[:4]))
    await until(tb, lambda: bus.unpack("fill_req", val(dut.wq_rq_fill_req_o))["valid"] == 1)
    waiting = tb.entry_of(lines[4])
    tb.write(lines[4], HIGH_HALF, pattern(0x50), part=1)
    await tb.step(3)
    assert bus.unpack("fill_req", val(dut.wq_rq_fill_req_o))["valid"] == 0, "fill request kept for a filled entry"
    assert waiting.fill == "idle" and waiting.eligible()
    tb.auto_fill = True
    await tb.drain()
    assert tb.stats["fill"] == 4


# RANDOM TRAFFIC
async def random_mix(dut, seed: int, cycles: int, write_rate: float, read_rate: float, lines: list,
                     fatal_at: int | None = None, parts: int = 1):
    tb = await bench(dut, seed=seed)
    rng = random.Random(seed)
    strobes = [FULL_MASK, LOW_HALF, HIGH_HALF, 0xFF, FULL_MASK ^ 0xF0]
    write_id = 1
    for cycle in range(cycles):
        if cycle == fatal_at:
            tb.raise_fatal()
        if rng.random() < write_rate and tb.pending_write is None and tb.credit > 1:
            part = rng.randrange(parts) if parts > 1 else 0
            tb.write(rng.choice(lines), rng.choice(strobes), pattern(write_id), part=part)
            write_id += 1
        free_reads = [i for i in range(bus.RQ_HOST) if tb.read_index_free(i)]
        if rng.random() < read_rate and free_reads:
            tb.read(rng.choice(free_reads[:8]), rng.choice(lines))
        if tb.pick_now is None and tb.issue_next is None and rng.random() < 0.5:
            tb._pick_any()
            tb.drop_next = rng.random() < 0.2
        for entry in tb.model.entries:
            if entry.fill == "out" and id(entry) not in tb.fill_ue and rng.random() < 0.05:
                tb.fill_ue[id(entry)] = True
        try:
            await tb.step()
        except AssertionError:
            for item in tb.log[-30:]:
                dut._log.info("%s", item)
            raise
    if tb.fatal:
        await tb.drain_fatal(limit=600)
    else:
        await tb.drain(limit=600)


# SCRUB WRITE-BACK
# These cases drive the ports directly, because the queue model has no entry 63.
SCRUB_ENTRY = 63
READ_BOUND = 12  # cycles from install to RD of a read that meets an unfilled entry 63


class ScrubDriver:
    """Host reads of other lines keep the column bus busy, so entry 63's fill is never picked."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.free = list(range(bus.RQ_HOST))
        self.lines = {}
        self.installed_at = {}
        self.issued_at = {}
        self.held = set()
        self.pick = None  # (rq index, line, tag) picked in the last cycle
        self.stream = 0
        self.wq_exports = []
        self.fill_lines = {}  # write-queue index -> line of its fill request
        self.dram = {}
        self.returns = []  # (cycle, write-queue index) of host fills in flight
        self.fills_issued = []

    def stream_line(self) -> int:
        self.stream += 1
        return bus.addr(bg=self.stream % 8, ba=self.stream // 8 % 4, row=1000 + self.stream, col=9)

    def offered(self) -> list:
        valid = val(self.dut.rq_sched_valid_o)
        tags = val(self.dut.rq_sched_tag_o)
        return [(idx, bus.unpack("rd_tag", tags >> (8 * idx) & 0xFF)) for idx in range(bus.RQ_DEPTH)
                if valid >> idx & 1]

    def fill_index(self):
        for idx, tag in self.offered():
            if tag["kind"] == bus.RTAG_FILL and tag["idx"] == SCRUB_ENTRY:
                return idx
        return None

    async def step(self, read_line=None, scrub_line=None, fill=None, dec=0, host_picks=True, write=None):
        """One cycle. Returns the read index installed, or the scrub accept."""
        dut = self.dut
        request = bus.unpack("fill_req", val(dut.wq_rq_fill_req_o))
        if request["valid"]:
            self.fill_lines[request["wq_idx"]] = request["addr"]
        due = [item for item in self.returns if item[0] <= self.cycle]
        if due and not dec:
            self.returns.remove(due[0])
            wq_idx = due[0][1]
            dec = bus.pack("dec_out", valid=1, tag=bus.tag(bus.RTAG_FILL, wq_idx),
                           data=self.dram.get(self.fill_lines[wq_idx], 0))
        word = 0
        if write is not None:
            line, strb, data = write
            word = bus.pack("wr_install", valid=1, addr=line, strb=strb, data=data)
        dut.fe_wq_install_i.value = word
        installed = None
        word = 0
        if read_line is not None:
            installed = self.free.pop(0)
            self.lines[installed] = read_line
            self.installed_at[installed] = self.cycle
            word = bus.pack("rd_install", valid=1, idx=installed, addr=read_line)
        dut.fe_rq_install_i.value = word
        dut.scrub_wq_valid_i.value = int(scrub_line is not None)
        dut.scrub_wq_addr_i.value = scrub_line or 0
        dut.dec_out_i.value = dec

        issue = 0
        if self.pick is not None:
            idx, line, tag = self.pick
            fields = bus.unpack("dram_addr", line)
            issue = bus.pack("issue", valid=1, cmd=bus.CMD_RD, rank=fields["rank"], bg=fields["bg"],
                             ba=fields["ba"], row=fields["row"], col=fields["col"], idx=idx, tag=tag)
            kind = bus.unpack("rd_tag", tag)
            if kind["kind"] == bus.RTAG_HOST:
                self.issued_at[idx] = self.cycle
                self.free.append(idx)
            elif kind["idx"] != SCRUB_ENTRY:
                self.returns.append((self.cycle + 6, kind["idx"]))
                self.fills_issued.append(kind["idx"])
        dut.tc_issue_i.value = issue << (bus.LANE_COL * bus.width("issue"))

        self.pick = None
        if fill is not None:
            self.pick = (fill[0], fill[1], bus.tag(bus.RTAG_FILL, SCRUB_ENTRY))
        elif host_picks:
            host_fills = [(idx, tag["idx"]) for idx, tag in self.offered() if tag["kind"] == bus.RTAG_FILL
                          and tag["idx"] != SCRUB_ENTRY and tag["idx"] not in self.fills_issued]
            hosts = [idx for idx, tag in self.offered() if tag["kind"] == bus.RTAG_HOST
                     and idx not in self.held and idx not in self.issued_at]
            if host_fills:
                idx, wq_idx = host_fills[0]
                self.pick = (idx, self.fill_lines[wq_idx], bus.tag(bus.RTAG_FILL, wq_idx))
            elif hosts:
                idx = min(hosts, key=lambda i: self.installed_at[i])
                self.pick = (idx, self.lines[idx], bus.tag(bus.RTAG_HOST, idx))
        pick = 0
        if self.pick is not None:
            idx, line, tag = self.pick
            fields = bus.unpack("dram_addr", line)
            pick = bus.pack("col_pick", valid=1, idx=idx, tag=tag, bank=bus.bank_of(line),
                            row=fields["row"], col=fields["col"])
        dut.sched_col_pick_i.value = pick

        await Timer(1, unit="ns")
        accepted = val(dut.wq_scrub_accept_o)
        assert write is None or val(dut.wq_fe_install_ready_o), "write install stalled"
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        self.wq_exports.append(val(dut.wq_sched_valid_o) >> SCRUB_ENTRY & 1)
        if read_line is not None:
            for idx in list(self.issued_at):
                if idx != installed and self.issued_at[idx] < self.installed_at[installed]:
                    del self.issued_at[idx]
        return installed if read_line is not None else accepted

    def lookup(self) -> dict:
        return bus.unpack("wq_lookup", val(self.dut.wq_rq_lookup_o))


@cocotb.test()
async def test_read_skips_unfilled_scrub_writeback(dut):
    """A read of the scrub line is served from the DRAM while host reads keep entry 63's fill waiting."""
    tb = await bench(dut)
    drv = ScrubDriver(dut)
    assert await drv.step(scrub_line=LINE_A), "scrub write-back not installed"
    for _ in range(30):
        await drv.step(read_line=drv.stream_line())
    assert drv.fill_index() is not None, "entry 63 has no fill waiting in the read queue"

    # read of the scrub line under the stream
    target = await drv.step(read_line=LINE_A)
    assert drv.lookup() == {"valid": 1, "idx": target, "forwarded": 0}, \
        f"read of the scrub line matched entry 63: {drv.lookup()}"
    for _ in range(READ_BOUND):
        if target in drv.issued_at:
            break
        await drv.step(read_line=drv.stream_line())
    assert target in drv.issued_at, f"read {target} got no RD within {READ_BOUND} cycles"
    assert drv.fill_index() is not None, "the stream let entry 63's fill go"
    for _ in range(40):
        await drv.step(read_line=drv.stream_line())
    assert not any(drv.wq_exports), "entry 63 offered its WR before its fill returned"

    # a second read, held, keeps the WR of entry 63 waiting after the fill returns
    for _ in range(8):
        await drv.step()
    held = await drv.step(read_line=LINE_A)
    drv.held.add(held)
    assert drv.lookup()["forwarded"] == 0
    fill_idx = drv.fill_index()
    await drv.step(fill=(fill_idx, LINE_A))
    await drv.step()
    for _ in range(4):
        await drv.step()
    fill_data = pattern(0x5C)
    await drv.step(dec=bus.pack("dec_out", valid=1, tag=bus.tag(bus.RTAG_FILL, SCRUB_ENTRY), ce=1,
                                data=fill_data))
    drv.wq_exports.clear()
    for _ in range(3 * PROGRESS_WAIT):
        await drv.step()
    assert not any(drv.wq_exports), "entry 63 offered its WR before an older read of its line sent RD"
    drv.held.discard(held)
    for _ in range(3 * PROGRESS_WAIT):
        await drv.step()
    assert held in drv.issued_at and drv.wq_exports[-1], "entry 63 not offered after the read's RD"

    # once filled, entry 63 forwards at once
    late = await drv.step(read_line=LINE_A)
    assert drv.lookup() == {"valid": 1, "idx": late, "forwarded": 1}
    for _ in range(READ_BOUND):
        fwd = bus.unpack("fwd", val(dut.wq_rb_fwd_o))
        if fwd["valid"]:
            break
        await drv.step()
    assert fwd["valid"] and fwd["idx"] == late and fwd["data"] == fill_data and not fwd["err"], \
        f"read {late} not forwarded the filled line: {fwd}"
    del tb


@cocotb.test()
async def test_host_write_drops_unfilled_scrub_writeback(dut):
    """A host write to the scrub line takes an entry of its own, whose fill reads and corrects the line."""
    tb = await bench(dut)
    drv = ScrubDriver(dut)
    drv.dram[LINE_A] = pattern(0x11)
    assert await drv.step(scrub_line=LINE_A), "scrub write-back not installed"
    for _ in range(30):
        await drv.step(read_line=drv.stream_line())
    assert drv.fill_index() is not None, "entry 63 has no fill waiting in the read queue"

    await drv.step(write=(LINE_A, LOW_HALF, pattern(0x22)))
    for _ in range(4):
        await drv.step(read_line=drv.stream_line())
    target = await drv.step(read_line=LINE_A)
    assert drv.lookup() == {"valid": 1, "idx": target, "forwarded": 1}, \
        f"read of the written line did not match the host entry: {drv.lookup()}"
    fwd = None
    for _ in range(4 * READ_BOUND):
        await drv.step(read_line=drv.stream_line())
        fwd = bus.unpack("fwd", val(dut.wq_rb_fwd_o))
        if fwd["valid"] and fwd["idx"] == target:
            break
    assert fwd["valid"] and fwd["idx"] == target, f"read {target} not forwarded in {4 * READ_BOUND} cycles"
    expected = (pattern(0x22) & LOW_HALF_BITS) | (pattern(0x11) & ~LOW_HALF_BITS & ((1 << 512) - 1))
    assert fwd["data"] == expected and not fwd["err"], "forward does not carry the host bytes over the filled line"
    for _ in range(10):
        await drv.step(read_line=drv.stream_line())
    assert drv.fill_index() is None, "entry 63 kept its fill after a host write took the line"
    assert not any(drv.wq_exports), "entry 63 offered a WR after a host write took the line"
    del tb


@cocotb.test()
async def test_random_mix(dut):
    """Random reads, writes, picks, drops and fill errors on three lines, checked against the model."""
    await random_mix(dut, seed=5, cycles=1500, write_rate=0.3, read_rate=0.3,
                     lines=[LINE_A, LINE_B, bus.addr(bg=1, ba=2, row=5, col=4)])


@cocotb.test()
async def test_random_one_line(dut):
    """Heavy traffic on one line, where every read meets writes, merges, locks and predecessors."""
    await random_mix(dut, seed=9, cycles=1500, write_rate=0.5, read_rate=0.4, lines=[LINE_A])


@cocotb.test()
async def test_random_fatal_error(dut):
    """Random traffic on four partitions with a fatal PHY error in the middle of it."""
    lines = [bus.addr(bg=n % 8, ba=n // 8 % 4, row=7 + n, col=n) for n in range(12)]
    await random_mix(dut, seed=13, cycles=1200, write_rate=0.6, read_rate=0.3, lines=lines,
                     fatal_at=500, parts=4)
