"""Directed smoke tests of the row-hammer tracker.

Expected pending vectors are worked out by hand from the table rule in the specification (16 entries, an
empty entry matches nothing, a miss replaces the lowest-numbered smallest count with that count plus one).
The pending bit of a bank must be up no later than three cycles after the ACT that brings a count to the
threshold, which is what the five-cycle ACT bound of the microarchitecture note leaves for the tracker once
the scheduler's three stages are taken off, and never before the cycle after that ACT.
"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CMD_RFMAB = 9
CMD_RFMSB = 10
PENDING_LATENCY = 3
WATCHDOG_CYCLES = 200_000


def bank_index(rank, bg, ba):
    return rank * 32 + bg * 4 + ba


class Act:
    def __init__(self, rank, bg, ba, row):
        self.rank, self.bg, self.ba, self.row = rank, bg, ba, row

    @property
    def bank(self):
        return bank_index(self.rank, self.bg, self.ba)


class Rfm:
    def __init__(self, rank, ba=None):
        self.rank, self.ba = rank, ba

    def covers(self, bank):
        if bank // 32 != self.rank:
            return False
        return self.ba is None or bank % 4 == self.ba


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())

    def idle_inputs(self):
        dut = self.dut
        dut.act_valid_i.value = 0
        dut.act_rank_i.value = 0
        dut.act_bg_i.value = 0
        dut.act_ba_i.value = 0
        dut.act_row_i.value = 0
        dut.maint_valid_i.value = 0
        dut.maint_cmd_i.value = 0
        dut.maint_rank_i.value = 0
        dut.maint_ba_i.value = 0

    async def reset(self, threshold):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.enable_i.value = 0
        dut.threshold_i.value = threshold
        self.idle_inputs()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        dut.enable_i.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)

    async def step(self, acts=(), rfm=None):
        """Presents one cycle's commands and returns the pending vector seen during that cycle."""
        assert self.cycle < WATCHDOG_CYCLES, "watchdog: smoke test ran too long"
        dut = self.dut
        self.idle_inputs()
        valid = rank = bg = ba = row = 0
        for lane, act in enumerate(acts):
            valid |= 1 << lane
            rank |= act.rank << lane
            bg |= act.bg << (3 * lane)
            ba |= act.ba << (2 * lane)
            row |= act.row << (16 * lane)
        dut.act_valid_i.value = valid
        dut.act_rank_i.value = rank
        dut.act_bg_i.value = bg
        dut.act_ba_i.value = ba
        dut.act_row_i.value = row
        if rfm is not None:
            dut.maint_valid_i.value = 1
            dut.maint_cmd_i.value = CMD_RFMAB if rfm.ba is None else CMD_RFMSB
            dut.maint_rank_i.value = rfm.rank
            dut.maint_ba_i.value = 0 if rfm.ba is None else rfm.ba
        pending = int(dut.pending_o.value)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return pending


class Expect:
    """Pending bits from hand-derived threshold crossings and RFMs, with the latency window above."""

    def __init__(self):
        self.crossed = {}  # bank -> step index of the ACT that reached the threshold
        self.bits = 0

    def cross(self, bank, index):
        self.crossed[bank] = index

    def mitigate(self, rfm, index):
        for bank in list(self.crossed):
            if rfm.covers(bank):
                del self.crossed[bank]

    def check(self, pending, index, context):
        must = may = 0
        for bank, crossed_at in self.crossed.items():
            age = index - crossed_at
            if age >= 1:
                may |= 1 << bank
            if age >= PENDING_LATENCY:
                must |= 1 << bank
        missing = must & ~pending
        extra = pending & ~may
        assert not missing, f"{context}: banks {missing:#x} not pending {PENDING_LATENCY} cycles after the threshold ACT"
        assert not extra, f"{context}: banks {extra:#x} pending without a threshold ACT before"


async def run(bench, program, tail=8):
    """program: list of (acts, rfm, crossings) per cycle, crossings the banks whose threshold ACT it holds."""
    expect = Expect()
    index = 0
    for acts, rfm, crossings in program + [((), None, ())] * tail:
        pending = await bench.step(acts, rfm)
        expect.check(pending, index, f"cycle {index}")
        for bank in crossings:
            expect.cross(bank, index)
        if rfm is not None:
            expect.mitigate(rfm, index + 1)
        index += 1
    return expect


def spaced(acts, gap=6):
    """One ACT every gap cycles, each entry (act, crosses)."""
    program = []
    for act, crosses in acts:
        program.append(((act,), None, (act.bank,) if crosses else ()))
        program.extend([((), None, ())] * (gap - 1))
    return program


@cocotb.test()
async def test_threshold_single_row(dut):
    bench = Bench(dut)
    await bench.reset(threshold=4)
    acts = [(Act(0, 1, 2, 0x1234), index == 3) for index in range(4)]
    await run(bench, spaced(acts), tail=20)


@cocotb.test()
async def test_threshold_one(dut):
    bench = Bench(dut)
    await bench.reset(threshold=1)
    await run(bench, spaced([(Act(1, 6, 0, 0xBEEF), True)]))


@cocotb.test()
async def test_lowest_smallest_entry_replaced(dut):
    # rows 0..15 each reach 1; row 100 takes entry 0 (row 0) at 2; rows 1..15 rise to 2;
    # row 0 is then absent and takes entry 0 again at 2 + 1 = 3, the threshold.
    bench = Bench(dut)
    await bench.reset(threshold=3)
    acts = [(Act(1, 7, 3, row), False) for row in range(16)]
    acts.append((Act(1, 7, 3, 100), False))
    acts += [(Act(1, 7, 3, row), False) for row in range(1, 16)]
    acts.append((Act(1, 7, 3, 0), True))
    await run(bench, spaced(acts), tail=12)


@cocotb.test()
async def test_rows_cycling_past_table(dut):
    # Rows 0 to 16 in turn, one more row than the table holds, so every ACT after the first 16
    # misses. Round 1 fills entries 0-15 at 1 and row 16 takes entry 0 at 2. Round 2 moves every
    # entry to 2, with rows 15 and 16 ending at 3 in entries 0 and 1. Round 3 brings rows 0 to 13
    # into entries 2 to 15 at 3, so row 14 takes entry 0 at 4, the threshold.
    bench = Bench(dut)
    await bench.reset(threshold=4)
    rows = list(range(17)) * 2 + list(range(15))
    acts = [(Act(0, 0, 0, row), index == len(rows) - 1) for index, row in enumerate(rows)]
    await run(bench, spaced(acts, gap=3), tail=12)


@cocotb.test()
async def test_rfm_clears_covered_banks(dut):
    bench = Bench(dut)
    await bench.reset(threshold=2)
    a = Act(0, 3, 1, 7)   # bank 13
    b = Act(0, 5, 1, 7)   # bank 21, same set as a
    c = Act(0, 5, 2, 7)   # bank 22, other set
    d = Act(1, 3, 1, 7)   # bank 45, other rank
    idle = ((), None, ())
    program = [((a,), None, ()), ((b,), None, ()), ((c,), None, ()), ((d,), None, ())]
    program += [idle] * 4
    program += [((a,), None, (a.bank,)), ((b,), None, (b.bank,)), ((d,), None, (d.bank,))]
    program += [idle] * 4
    # RFMsb of rank 0, bank 1: banks 13 and 21 clear, their tables start again
    program += [((), Rfm(0, 1), ())] + [idle] * 3
    program += [((a,), None, ()), ((c,), None, (c.bank,))] + [idle] * 5
    program += [((a,), None, (a.bank,))] + [idle] * 5
    # RFMab of rank 1 leaves rank 0 alone, then RFMab of rank 0
    program += [((), Rfm(1), ())] + [idle] * 3
    program += [((), Rfm(0), ())] + [idle] * 3
    await run(bench, program)


@cocotb.test()
async def test_rfm_during_update(dut):
    # An RFM of the bank one or two cycles after the ACT that reaches threshold 2 mitigates it. The
    # bank may show pending until the RFM, and its table stays cleared, so two more ACTs are needed.
    bench = Bench(dut)
    await bench.reset(threshold=2)
    idle = ((), None, ())
    for gap in (1, 2):
        act = Act(0, 2, gap, 0x55)
        program = [((act,), None, ())] + [idle] * 5
        program += [((act,), None, (act.bank,))] + [idle] * (gap - 1) + [((), Rfm(0, gap), ())] + [idle] * 6
        program += [((act,), None, ())] + [idle] * 5
        program += [((act,), None, (act.bank,))] + [idle] * 5
        program += [((), Rfm(0, gap), ())]
        await run(bench, program)


@cocotb.test()
async def test_both_ranks_every_cycle(dut):
    # Two ACTs a cycle on different ranks for two rounds over every bank: no update may be lost, so
    # every bank of both ranks reaches threshold 2 on its second ACT.
    bench = Bench(dut)
    await bench.reset(threshold=2)
    program = []
    for round_index in range(2):
        for bank in range(32):
            acts = (Act(0, bank // 4, bank % 4, 0x100 + bank), Act(1, bank // 4, bank % 4, 0x200 + bank))
            crossings = (bank, 32 + bank) if round_index == 1 else ()
            program.append((acts, None, crossings))
    await run(bench, program)


@cocotb.test()
async def test_disable_clears_tables(dut):
    bench = Bench(dut)
    await bench.reset(threshold=2)
    act = Act(1, 0, 3, 9)
    await run(bench, spaced([(act, False)]))
    dut.enable_i.value = 0
    await bench.step()
    await bench.step()
    dut.enable_i.value = 1
    await bench.step()
    await run(bench, spaced([(act, False), (act, True)]))


@cocotb.test()
async def test_threshold_max(dut):
    # One row up to 16,383, the largest threshold: the count must not wrap on the way.
    bench = Bench(dut)
    await bench.reset(threshold=16383)
    acts = [(Act(0, 4, 1, 0x7777), index == 16382) for index in range(16383)]
    await run(bench, spaced(acts, gap=3), tail=6)
