"""Directed tests of the refresh unit: bring-up, postponement, pull-in, urgent blocking, same-bank
refresh, overlapping sequences and RFM. Bounds and orders are those of the specification's refresh
and row hammer section, checked from the commands that show on the maintenance lane."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# COMMAND CODES
CMD_RD = 2
CMD_PREAB = 5
CMD_PRESB = 6
CMD_REFAB = 7
CMD_REFSB = 8
CMD_RFMAB = 9
CMD_RFMSB = 10
ALL_BANK = {CMD_PREAB, CMD_REFAB, CMD_RFMAB}
PRECHARGE = {CMD_PREAB, CMD_PRESB}
REFRESH = {CMD_REFAB, CMD_REFSB}
RFM = {CMD_RFMAB, CMD_RFMSB}
NAMES = {CMD_PREAB: "PREab", CMD_PRESB: "PREsb", CMD_REFAB: "REFab", CMD_REFSB: "REFsb",
         CMD_RFMAB: "RFMab", CMD_RFMSB: "RFMsb"}

# qdc_issue_t fields, most significant first
ISSUE_FIELDS = [("valid", 1), ("slot", 3), ("cmd", 4), ("ap", 1), ("rank", 1), ("bg", 3),
                ("ba", 2), ("row", 16), ("col", 7), ("write", 1), ("idx", 6), ("part", 4),
                ("charged", 1), ("tag", 8)]
ISSUE_W = sum(width for _, width in ISSUE_FIELDS)
LANE_MAINT = 3
NUM_LANE = 4

# GEOMETRY AND TIMING
NUM_RANK = 2
NUM_BG = 8
NUM_BA = 4
NUM_BANK = NUM_RANK * NUM_BG * NUM_BA
RQ_DEPTH = 64
BANK_W = 6
PART_W = 4
SLOTS = 8
T_RC = 126
T_REFI = 800  # short interval, 100 cycles, so that a test covers many
T_RFC = 160
T_RFCSB = 80


def bank_index(rank, bg, ba):
    return (rank << 5) | (bg << 2) | ba


def banks_of(cmd, rank, ba):
    """Banks closed or refreshed by an all-bank or bank-set command."""
    return {bank_index(rank, bg, b) for bg in range(NUM_BG) for b in range(NUM_BA)
            if cmd in ALL_BANK or b == ba}


def bits(banks):
    value = 0
    for bank in banks:
        value |= 1 << bank
    return value


def pack_issue(**fields) -> int:
    value = 0
    for name, width in ISSUE_FIELDS:
        field = fields.get(name, 0)
        assert 0 <= field < (1 << width), name
        value = (value << width) | field
    return value


def val(signal) -> int:
    return int(signal.value)


class Bench:
    """Drives the refresh unit as the timing checker and the row-hammer tracker would.

    A maintenance request is issued after a random delay and shows on tc_issue lane 3 in the next
    cycle, and never in the cycle right after an issue. A refresh or RFM is refused while one of its
    banks is open or was closed less than rp_cycles ago. Traffic opens every bank that is not
    blocked in each cycle unless reopen is cleared, and PREab and PREsb close their banks in the
    bank state of the cycle that shows them. RFM-pending bits are cleared in the cycle after the RFM
    that covers them shows on tc_issue."""

    def __init__(self, dut, rng, busy=0.3):
        self.dut = dut
        self.rng = rng
        self.busy = busy
        self.reopen = True
        self.rp_cycles = 0
        self.open = 0
        self.closed_at = [-1000] * NUM_BANK
        self.open_when_asked = {}  # cycle of a shown precharge: its banks open when it was asked for
        self.seen_open = 0
        self.asked_open = 0
        self.now = 0
        self.log = []  # (cycle, clock, cmd, rank, ba)
        self.blocks = []  # block vector per cycle
        self.init_done_cycle = None
        self.enable_cycle = None
        self.next_word = 0
        self.next_entry = None
        self.issued_last = False
        self.pending = 0
        self.clear_next = 0
        self.stall_until = 0  # no issue before this cycle
        self.stream_rank = None  # rank given a column command every cycle, on an unblocked bank

    def set_pending(self, banks):
        self.pending |= bits(banks)
        self.dut.rfm_pending_i.value = self.pending

    def enable(self, on=1):
        self.dut.cfg_enable_i.value = on
        if on:
            self.enable_cycle = self.now + 1
            self.init_done_cycle = None

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.now += 1

        # S3: last cycle's decision shows on tc_issue now
        dut.tc_issue_flat_i.value = self.next_word
        if self.clear_next:
            self.pending &= ~self.clear_next
            dut.rfm_pending_i.value = self.pending
            self.clear_next = 0
        block = val(dut.block_o)
        self.blocks.append(block)
        if self.next_entry is not None:
            cycle, clock, cmd, rank, ba = self.next_entry
            self.log.append(self.next_entry)
            covered = bits(banks_of(cmd, rank, ba))
            if cmd in REFRESH | RFM:
                assert block & covered == covered, \
                    f"{NAMES[cmd]} rank {rank} ba {ba} at cycle {cycle} with its banks not blocked"
            if cmd in RFM:
                self.clear_next = covered
            if cmd in PRECHARGE:
                self.open_when_asked[cycle] = self.asked_open & covered
                self.open &= ~covered
                for bank in banks_of(cmd, rank, ba):
                    self.closed_at[bank] = cycle
        if self.reopen and self.init_done_cycle is not None:
            self.open |= ~self.blocks[-2] & ((1 << NUM_BANK) - 1) if len(self.blocks) > 1 else 0
        dut.bank_open_i.value = self.open
        if self.init_done_cycle is None and val(dut.init_done_o):
            self.init_done_cycle = self.now

        # S2: decide on this cycle's request, with the bank state the unit saw when it formed it
        self.next_word = 0
        self.next_entry = None
        if self.stream_rank is not None:
            free = [bank for bank in rank_banks(self.stream_rank) if not (block >> bank) & 1]
            if free:
                bank = self.rng.choice(free)
                self.next_word |= pack_issue(valid=1, cmd=CMD_RD, rank=bank >> 5,
                                             bg=(bank >> 2) & 7, ba=bank & 3)
        valid = val(dut.maint_valid_o)
        rank = val(dut.maint_rank_o)
        cmd = val(dut.maint_cmd_o)
        ba = val(dut.maint_ba_o)
        asked_open = self.seen_open
        self.seen_open = self.open
        refused = False
        if valid and cmd in REFRESH | RFM:
            covered = banks_of(cmd, rank, ba)
            refused = bool(bits(covered) & self.open) or \
                any(self.now - self.closed_at[bank] < self.rp_cycles for bank in covered)
        if valid and not refused and not self.issued_last and self.now >= self.stall_until \
                and self.rng.random() >= self.busy:
            assert val(dut.maint_bg_o) == 0, "maintenance request with a bank group"
            self.asked_open = asked_open
            slot = self.rng.randrange(SLOTS)
            self.next_word |= pack_issue(valid=1, slot=slot, cmd=cmd, rank=rank, ba=ba) \
                << (LANE_MAINT * ISSUE_W)
            self.next_entry = (self.now + 1, (self.now + 1) * SLOTS + slot, cmd, rank, ba)
            self.issued_last = True
        else:
            self.issued_last = False

    def commands(self, start=0):
        return [entry for entry in self.log if entry[0] >= start]

    def t0(self):
        """Clock of the first command after ENABLE, where the refresh bounds start."""
        return next(clock for cycle, clock, *_ in self.log if cycle >= self.enable_cycle)


def set_queue(dut, banks, urgent_banks=(), urgent_part=3):
    """Places one queued read per bank, of urgent_part for urgent_banks and partition 0 otherwise."""
    valid = 0
    bank_field = 0
    part_field = 0
    for entry, bank in enumerate(sorted(banks)):
        assert entry < RQ_DEPTH
        valid |= 1 << entry
        bank_field |= bank << (entry * BANK_W)
        part = urgent_part if bank in urgent_banks else 0
        part_field |= part << (entry * PART_W)
    dut.rq_valid_i.value = valid
    dut.rq_bank_i.value = bank_field
    dut.rq_part_i.value = part_field


def rank_banks(rank):
    return {bank_index(rank, bg, ba) for bg in range(NUM_BG) for ba in range(NUM_BA)}


def set_banks(rank, ba):
    return {bank_index(rank, bg, ba) for bg in range(NUM_BG)}


async def start(dut, seed, busy=0.3, two_ranks=1, same_bank=0, rfm_all_bank=0, postpone_max=4,
                pullin_max=0, t_refi=T_REFI, queued=(), urgent_banks=(), enable=1):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    dut.cfg_enable_i.value = 0
    dut.cfg_cl_i.value = 42
    dut.cfg_cwl_i.value = 40
    dut.cfg_phy_rd_lat_i.value = 2
    dut.cfg_t_rc_i.value = T_RC
    dut.cfg_t_refi_i.value = t_refi
    dut.cfg_t_rfc_i.value = T_RFC
    dut.cfg_t_rfcsb_i.value = T_RFCSB
    dut.cfg_two_ranks_i.value = two_ranks
    dut.cfg_same_bank_i.value = same_bank
    dut.cfg_rfm_all_bank_i.value = rfm_all_bank
    dut.cfg_postpone_max_i.value = postpone_max
    dut.cfg_pullin_max_i.value = pullin_max
    dut.tc_issue_flat_i.value = 0
    for name in ("enc_valid_i", "enc_poison_i", "enc_data_i", "dec_valid_i", "dec_tag_i",
                 "dec_phy_error_i", "dec_data_i", "wdb_valid_i", "wdb_poison_i", "wdb_data_i",
                 "phy_rddata_valid_i", "phy_rddata_i", "wq_valid_i", "wq_bank_i",
                 "rfm_pending_i"):
        getattr(dut, name).value = 0
    dut.part_urgent_i.value = 1 << 3
    set_queue(dut, queued, urgent_banks)
    bench = Bench(dut, random.Random(seed), busy)
    for _ in range(3):
        await bench.step()
        assert val(dut.init_done_o) == 0 and val(dut.maint_valid_o) == 0 and val(dut.block_o) == 0, \
            "refresh state not cleared in reset"
    dut.rst_ni.value = 1
    await bench.run(1)
    if enable:
        bench.enable()
    return bench


# CHECKS FROM THE SPECIFICATION
def refresh_units(same_bank, two_ranks):
    ranks = range(NUM_RANK if two_ranks else 1)
    if same_bank:
        return [(rank, ba) for rank in ranks for ba in range(NUM_BA)]
    return [(rank, None) for rank in ranks]


def refresh_clocks(log, unit):
    """Clocks of the refreshes a rank (ba None) or bank set received. A REFab counts for every set."""
    rank, ba = unit
    return [clock for _, clock, cmd, r, b in log
            if r == rank and (cmd == CMD_REFAB or (cmd == CMD_REFSB and ba is not None and b == ba))]


def check_bounds(bench, postpone_max, pullin_max, same_bank, two_ranks=1, t_refi=T_REFI,
                 start=None, end=None):
    """At every clock t each unit has received between floor((t - t0) / tREFI) - POSTPONE_MAX and
    floor((t - t0) / tREFI) + 1 + PULLIN_MAX refreshes."""
    t0 = bench.t0()
    log = bench.commands(bench.enable_cycle)
    end_clock = (end if end is not None else bench.now) * SLOTS
    for unit in refresh_units(same_bank, two_ranks):
        refs = refresh_clocks(log, unit)
        for count, clock in enumerate(refs, start=1):
            limit = (clock - t0) // t_refi + 1 + pullin_max
            assert count <= limit, f"unit {unit}: refresh {count} at clock {clock} past {limit}"
        for k in range(1, (end_clock - t0) // t_refi + 1):
            boundary = t0 + k * t_refi
            count = sum(1 for clock in refs if clock <= boundary)
            assert count >= k - postpone_max, \
                f"unit {unit}: {count} refreshes by clock {boundary}, {k - postpone_max} due"


def refs_by_boundaries(bench, unit, first_k, last_k, t_refi=T_REFI):
    """Refresh count of a unit at each interval boundary k in [first_k, last_k]."""
    t0 = bench.t0()
    refs = refresh_clocks(bench.commands(bench.enable_cycle), unit)
    return {k: sum(1 for clock in refs if clock <= t0 + k * t_refi)
            for k in range(first_k, last_k + 1)}


def last_boundary(bench, t_refi=T_REFI):
    return (bench.now * SLOTS - bench.t0()) // t_refi


def check_postponed(bench, unit, postpone_max, t_refi=T_REFI):
    """A unit with requests queued all along is never refreshed more than one interval ahead of its
    budget, and its count reaches the budget, floor((t - t0) / tREFI) + 1 - POSTPONE_MAX."""
    t0 = bench.t0()
    refs = refresh_clocks(bench.commands(bench.enable_cycle), unit)
    assert refs, f"unit {unit} was never refreshed under load"
    for count, clock in enumerate(refs, start=1):
        assert count <= (clock - t0) // t_refi + 2 - postpone_max, \
            f"unit {unit}: refresh {count} at clock {clock} came more than an interval early"
    counts = refs_by_boundaries(bench, unit, 1, last_boundary(bench, t_refi), t_refi)
    assert any(count <= k + 1 - postpone_max for k, count in counts.items()), \
        f"unit {unit} never reached its budget: {counts}"


def check_precharged_first(bench, start=0, expect_precharges=True):
    """After bring-up, every PREab and PREsb was asked for while one of its banks was open. With
    traffic reopening the banks, every refresh and RFM follows a precharge of exactly its banks,
    with no other command of those banks between."""
    log = bench.commands(start)
    for cycle, _, cmd, rank, ba in log:
        if cmd in PRECHARGE and bench.init_done_cycle is not None and cycle > bench.init_done_cycle:
            assert bench.open_when_asked[cycle], \
                f"{NAMES[cmd]} rank {rank} ba {ba} at cycle {cycle} asked for with its banks closed"
    if not expect_precharges:
        return
    for index, (cycle, _, cmd, rank, ba) in enumerate(log):
        if cmd not in REFRESH | RFM:
            continue
        covered = banks_of(cmd, rank, ba)
        before = [entry for entry in log[:index] if banks_of(entry[2], entry[3], entry[4]) & covered]
        assert before, f"{NAMES[cmd]} at cycle {cycle} with no precharge before it"
        _, _, pre_cmd, pre_rank, pre_ba = before[-1]
        expected = CMD_PREAB if cmd in ALL_BANK else CMD_PRESB
        assert pre_cmd == expected and pre_rank == rank and \
            (cmd in ALL_BANK or pre_ba == ba), \
            f"{NAMES[cmd]} at cycle {cycle} follows {NAMES.get(pre_cmd)} rank {pre_rank} ba {pre_ba}"


def check_block_release(bench, start, end=None):
    """A bank's block falls only in the cycle after a refresh or RFM that covers it showed."""
    end = end if end is not None else len(bench.blocks)
    shown = {}
    for cycle, _, cmd, rank, ba in bench.log:
        if cmd in REFRESH | RFM:
            covered = banks_of(cmd, rank, ba)
            shown[cycle] = shown.get(cycle, 0) | bits(covered)
    for index in range(max(start, 1), end):
        fallen = bench.blocks[index - 1] & ~bench.blocks[index]
        cycle = index + 1  # blocks[i] was seen in cycle i + 1
        covered = shown.get(cycle - 1, 0)
        assert fallen & ~covered == 0, \
            f"cycle {cycle}: block fell on banks {fallen & ~covered:#x} with no refresh or RFM"


def block_at(bench, cycle):
    return bench.blocks[cycle - 1]


# BRING-UP
@cocotb.test()
async def test_refresh_init_done_low_from_reset(dut):
    """INIT_DONE stays low in reset, after it with enable low, and after enable until both PREabs."""
    bench = await start(dut, 7, busy=0.0, enable=0)
    for _ in range(5):
        assert dut.init_done_o.value == 0, "init done with enable low"
        await bench.step()
    bench.enable()
    await bench.run(60)
    log = bench.commands()
    assert len(log) >= 2 and [entry[2:4] for entry in log[:2]] == [(CMD_PREAB, 0), (CMD_PREAB, 1)]
    assert bench.init_done_cycle is not None and bench.init_done_cycle > log[1][0]


@cocotb.test()
async def test_refresh_init_and_interval(dut):
    """tRC wait, PREab per rank, init done, then one PREab and REFab per rank and interval."""
    bench = await start(dut, 101)
    await bench.run(1200)
    log = bench.commands()
    assert [entry[2:4] for entry in log[:2]] == [(CMD_PREAB, 0), (CMD_PREAB, 1)]
    assert log[0][0] - bench.enable_cycle >= (T_RC + SLOTS - 1) // SLOTS
    assert bench.init_done_cycle > log[1][0]
    assert all(block == 0 for block in bench.blocks[:bench.init_done_cycle - 1])
    check_precharged_first(bench, bench.init_done_cycle)
    check_bounds(bench, 4, 0, same_bank=0)
    check_block_release(bench, bench.init_done_cycle)
    assert not any(cmd in {CMD_PRESB, CMD_REFSB} | RFM for _, _, cmd, _, _ in log)
    # Nothing is queued, so no refresh is postponed: k refreshes by boundary k.
    for rank in (0, 1):
        counts = refs_by_boundaries(bench, (rank, None), 1, last_boundary(bench))
        assert all(count >= k for k, count in counts.items()), (rank, counts)


@cocotb.test()
async def test_refresh_single_rank(dut):
    bench = await start(dut, 111, busy=0.2, two_ranks=0)
    await bench.run(600)
    log = bench.commands()
    assert all(rank == 0 for _, _, _, rank, _ in log)
    assert [entry[2:4] for entry in log[:2]] == [(CMD_PREAB, 0), (CMD_PREAB, 0)]
    assert all(block & bits(rank_banks(1)) == 0 for block in bench.blocks)
    assert sum(1 for _, _, cmd, _, _ in log if cmd == CMD_REFAB) >= 5
    check_bounds(bench, 4, 0, same_bank=0, two_ranks=0)


@cocotb.test()
async def test_refresh_disable_restarts(dut):
    """Dropping enable clears the sequence; enabling again repeats the init precharges."""
    bench = await start(dut, 121, busy=0.0)
    await bench.run(100)
    assert bench.init_done_cycle is not None
    bench.enable(0)
    await bench.run(3)
    assert dut.init_done_o.value == 0 and dut.maint_valid_o.value == 0 and val(dut.block_o) == 0
    first = len(bench.log)
    bench.enable()
    await bench.run(100)
    log = bench.log[first:]
    assert [entry[2:4] for entry in log[:2]] == [(CMD_PREAB, 0), (CMD_PREAB, 1)]
    assert bench.init_done_cycle is not None


# POSTPONEMENT AND PULL-IN
@cocotb.test()
async def test_refresh_postponed_while_queued(dut):
    """Rank 0 has requests queued throughout, so its refreshes wait for the POSTPONE_MAX budget
    and are blocked from then until issued. Rank 1 is idle and refreshed at once. Once the queue
    empties, the postponed refreshes are made up."""
    postpone_max = 4
    bench = await start(dut, 131, postpone_max=postpone_max, queued=rank_banks(0))
    await bench.run(1500)
    loaded_end = bench.now
    check_bounds(bench, postpone_max, 0, same_bank=0)
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)
    check_postponed(bench, (0, None), postpone_max)
    rank0 = refresh_clocks(bench.commands(bench.enable_cycle), (0, None))
    counts = refs_by_boundaries(bench, (1, None), 1, last_boundary(bench))
    assert all(count >= k for k, count in counts.items()), counts

    # Each blocked stretch of rank 0 ends with its refresh, one refresh per stretch.
    rank0_bits = bits(rank_banks(0))
    stretches = 0
    for index in range(bench.init_done_cycle, loaded_end):
        now_blocked = bench.blocks[index] & rank0_bits == rank0_bits
        was_blocked = bench.blocks[index - 1] & rank0_bits == rank0_bits
        stretches += now_blocked and not was_blocked
    # A stretch may still be open when the loaded phase ends.
    assert stretches in (len(rank0), len(rank0) + 1), (stretches, len(rank0))

    set_queue(dut, ())
    await bench.run(400)
    check_bounds(bench, postpone_max, 0, same_bank=0)
    counts = refs_by_boundaries(bench, (0, None), last_boundary(bench), last_boundary(bench))
    assert all(count >= k for k, count in counts.items()), f"postponed refreshes not made up: {counts}"


@cocotb.test()
async def test_refresh_pulled_in_when_idle(dut):
    """An idle rank takes PULLIN_MAX refreshes ahead of time and no more; a busy one takes none."""
    pullin_max = 3
    bench = await start(dut, 141, pullin_max=pullin_max, queued=rank_banks(0))
    await bench.run(1200)
    check_bounds(bench, 4, pullin_max, same_bank=0)
    check_precharged_first(bench, bench.init_done_cycle)
    # Each pulled-in refresh waits tRFC after the one before, so the first interval may end
    # before all of them have gone.
    counts = refs_by_boundaries(bench, (1, None), 2, last_boundary(bench))
    assert all(count >= k + pullin_max for k, count in counts.items()), counts
    check_postponed(bench, (0, None), 4)


@cocotb.test()
async def test_refresh_urgent_budget_with_slow_lane(dut):
    """With no postponement and a maintenance lane that is often refused, every refresh is urgent:
    its banks stay blocked from the budget until it issues, and the bounds still hold."""
    bench = await start(dut, 151, busy=0.85, postpone_max=0,
                        queued=rank_banks(0) | rank_banks(1))
    await bench.run(1500)
    check_bounds(bench, 0, 0, same_bank=0)
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)
    # Owed from the start, so both ranks are blocked in the cycle after INIT_DONE.
    first = bench.init_done_cycle + 1
    for rank in (0, 1):
        first_ref = refresh_clocks(bench.commands(bench.enable_cycle), (rank, None))[0] // SLOTS
        for cycle in range(first, first_ref + 1):
            covered = bits(rank_banks(rank))
            assert block_at(bench, cycle) & covered == covered, (rank, cycle)


# SAME-BANK REFRESH
@cocotb.test()
async def test_refresh_same_bank_idle(dut):
    """Same-bank mode refreshes each bank set with PREsb then REFsb, and never a whole rank."""
    bench = await start(dut, 161, same_bank=1)
    await bench.run(1200)
    log = bench.commands(bench.init_done_cycle)
    assert not any(cmd in {CMD_PREAB, CMD_REFAB} for _, _, cmd, _, _ in log)
    check_bounds(bench, 4, 0, same_bank=1)
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)
    for unit in refresh_units(1, 1):
        counts = refs_by_boundaries(bench, unit, 1, last_boundary(bench))
        assert all(count >= k for k, count in counts.items()), (unit, counts)


@cocotb.test()
async def test_refresh_same_bank_rotation_under_load(dut):
    """With every bank queued, the eight bank sets are refreshed at their budgets in turn, and only
    whole bank sets are ever blocked."""
    postpone_max = 1
    bench = await start(dut, 171, same_bank=1, postpone_max=postpone_max,
                        queued=rank_banks(0) | rank_banks(1))
    await bench.run(2000)
    check_bounds(bench, postpone_max, 0, same_bank=1)
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)
    for block in bench.blocks:
        for rank in (0, 1):
            for ba in range(NUM_BA):
                set_bits = bits(set_banks(rank, ba))
                assert block & set_bits in (0, set_bits), f"part of a bank set blocked: {block:#x}"
    single_sets = {bits(set_banks(rank, ba)) for rank, ba in refresh_units(1, 1)}
    assert any(block in single_sets for block in bench.blocks), "never one bank set blocked alone"
    refs = [(rank, ba) for _, _, cmd, rank, ba in bench.commands() if cmd == CMD_REFSB]
    assert set(refs) == set(refresh_units(1, 1))
    for unit in refresh_units(1, 1):
        check_postponed(bench, unit, postpone_max)


@cocotb.test()
async def test_refresh_urgent_prefers_sets_without_urgent_reads(dut):
    """All eight sets are urgent at once; the two holding reads of an urgent partition go last."""
    urgent = set_banks(0, 0) | set_banks(1, 2)
    bench = await start(dut, 181, busy=0.0, same_bank=1, postpone_max=0,
                        queued=rank_banks(0) | rank_banks(1), urgent_banks=urgent)
    await bench.run(300)
    check_bounds(bench, 0, 0, same_bank=1)
    refs = [(rank, ba) for _, _, cmd, rank, ba in bench.commands() if cmd == CMD_REFSB]
    assert len(refs) >= 8
    assert set(refs[6:8]) == {(0, 0), (1, 2)}, refs[:8]
    for rank, ba in refresh_units(1, 1):
        covered = bits(set_banks(rank, ba))
        first_ref = next(cycle for cycle, _, cmd, r, b in bench.log
                         if cmd == CMD_REFSB and (r, b) == (rank, ba))
        for cycle in range(bench.init_done_cycle + 1, first_ref + 1):
            assert block_at(bench, cycle) & covered == covered, (rank, ba, cycle)


@cocotb.test()
async def test_refresh_mode_sampled_at_enable(dut):
    """REF_SAME_BANK takes effect only when ENABLE rises."""
    bench = await start(dut, 191, same_bank=1)
    await bench.run(150)
    dut.cfg_same_bank_i.value = 0
    switched = bench.now
    await bench.run(400)
    assert any(cmd == CMD_REFSB for cycle, _, cmd, _, _ in bench.log if cycle > switched)
    assert not any(cmd in {CMD_REFAB} for _, _, cmd, _, _ in bench.log)
    bench.enable(0)
    await bench.run(3)
    first = len(bench.log)
    bench.enable()
    await bench.run(400)
    later = bench.log[first:]
    assert any(cmd == CMD_REFAB for _, _, cmd, _, _ in later)
    assert not any(cmd == CMD_REFSB for _, _, cmd, _, _ in later)


@cocotb.test()
async def test_refresh_same_bank_under_rank_stream(dut):
    """A column command to rank 0 in every cycle holds no bank-set command back, and only whole
    bank sets are blocked, never the rank."""
    postpone_max = 1
    bench = await start(dut, 231, busy=0.2, same_bank=1, postpone_max=postpone_max,
                        queued=rank_banks(0) | rank_banks(1))
    await bench.run(60)
    bench.stream_rank = 0
    await bench.run(2000)
    check_bounds(bench, postpone_max, 0, same_bank=1)
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)
    for block in bench.blocks:
        for ba in range(NUM_BA):
            set_bits = bits(set_banks(0, ba))
            assert block & set_bits in (0, set_bits), f"part of a bank set blocked: {block:#x}"
    streamed = [cycle for cycle, _, cmd, rank, _ in bench.log if cmd == CMD_REFSB and rank == 0
                and cycle > 60]
    assert len(streamed) >= 4 * 15, f"{len(streamed)} REFsb of rank 0 under the stream"


# CLOSED BANKS, OVERLAP AND QUEUED READS
@cocotb.test()
async def test_refresh_closed_banks_skip_precharge(dut):
    """With no traffic the banks stay closed after bring-up, so every refresh goes out without a
    precharge, in both modes."""
    for same_bank in (0, 1):
        if same_bank:
            bench.enable(0)
            await bench.run(3)
            dut.cfg_same_bank_i.value = 1
            first = len(bench.log)
            bench.enable()
        else:
            bench = await start(dut, 241, busy=0.2)
            bench.reopen = False
            first = 0
        await bench.run(600)
        log = bench.log[first:]
        refs = [cmd for _, _, cmd, _, _ in log if cmd in REFRESH]
        assert refs and set(refs) == {CMD_REFSB if same_bank else CMD_REFAB}, refs
        assert [cmd for _, _, cmd, _, _ in log if cmd in PRECHARGE] == [CMD_PREAB, CMD_PREAB], \
            "a precharge besides the two of bring-up"
        check_bounds(bench, 4, 0, same_bank=same_bank, start=None)


@cocotb.test()
async def test_refresh_sequences_overlap(dut):
    """Eight urgent bank sets whose refresh waits tRP after its precharge: the precharges of other
    sets go out in that wait, and no set is blocked longer than its own sequence needs."""
    bench = await start(dut, 251, busy=0.0, same_bank=1, postpone_max=0,
                        queued=rank_banks(0) | rank_banks(1))
    bench.rp_cycles = 6
    await bench.run(150)
    check_bounds(bench, 0, 0, same_bank=1)
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)
    log = bench.commands(bench.init_done_cycle)
    overlapped = 0
    for unit in refresh_units(1, 1):
        pre = next(cycle for cycle, _, cmd, r, b in log if cmd == CMD_PRESB and (r, b) == unit)
        ref = next(cycle for cycle, _, cmd, r, b in log if cmd == CMD_REFSB and (r, b) == unit)
        others = [cycle for cycle, _, cmd, r, b in log if pre < cycle < ref and (r, b) != unit]
        overlapped += bool(others)
        assert ref - pre <= bench.rp_cycles + 2 * NUM_RANK * NUM_BA, (unit, pre, ref)
    assert overlapped >= 6, f"only {overlapped} sequences had another set's command inside them"


@cocotb.test()
async def test_refresh_queued_reads_go_first(dut):
    """A bank set at its budget blocks its banks only once the reads of urgent partitions queued for
    it at the start have gone, or after 32 cycles, whichever comes first. Reads of other partitions
    do not hold it back."""
    drain_max = 32
    step = T_REFI // 64 + 1  # cycles per eighth of the interval
    held = set_banks(0, 1)
    served = set_banks(0, 2)
    plain = set_banks(0, 3)
    bench = await start(dut, 261, busy=0.0, same_bank=1, postpone_max=1,
                        queued=held | served | plain, urgent_banks=held | served)
    while bench.init_done_cycle is None:
        await bench.step()
    clear_at = bench.init_done_cycle + 40
    while bench.now < clear_at:
        await bench.step()
        assert block_at(bench, bench.now) & bits(served) == 0, \
            f"set (0, 2) blocked at cycle {bench.now} with its reads still queued"
    set_queue(dut, held | plain, urgent_banks=held)
    await bench.run(4)
    assert block_at(bench, bench.now) & bits(served) == bits(served), \
        "set (0, 2) not blocked within four cycles of its reads leaving"
    await bench.run(80)

    def first_block(banks):
        return next(cycle for cycle in range(bench.init_done_cycle, bench.now + 1)
                    if block_at(bench, cycle) & bits(banks)) - bench.init_done_cycle

    assert first_block(held) > drain_max, first_block(held)
    assert first_block(plain) <= 3 * step + 8, f"set (0, 3) blocked {first_block(plain)} cycles after init"
    check_bounds(bench, 1, 0, same_bank=1)


# RFM
async def settle_initial_refreshes(bench):
    """Runs past bring-up and the first refreshes, to a point well before the next interval."""
    await bench.run(60)
    assert bench.init_done_cycle is not None


def commands_after(bench, cycle):
    return [(cmd, rank, ba) for c, _, cmd, rank, ba in bench.log if c > cycle]


@cocotb.test()
async def test_rfm_same_bank(dut):
    """A pending bank gets PREsb then RFMsb of its set; two pending banks of one set share them."""
    bench = await start(dut, 201)
    await settle_initial_refreshes(bench)
    raised = bench.now
    bench.set_pending({bank_index(1, 5, 2)})
    await bench.run(30)
    assert commands_after(bench, raised)[:2] == [(CMD_PRESB, 1, 2), (CMD_RFMSB, 1, 2)], \
        commands_after(bench, raised)
    assert bench.pending == 0

    raised = bench.now
    bench.set_pending({bank_index(0, 1, 3), bank_index(0, 6, 3), bank_index(1, 0, 0)})
    await bench.run(40)
    rfms = [entry for entry in commands_after(bench, raised) if entry[0] in RFM]
    assert sorted(rfms) == [(CMD_RFMSB, 0, 3), (CMD_RFMSB, 1, 0)], rfms
    assert bench.pending == 0
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)


@cocotb.test()
async def test_rfm_all_bank(dut):
    """With RFM_ALL_BANK set at enable a pending bank gets PREab then RFMab of its rank, and
    clearing the bit while enabled changes nothing."""
    bench = await start(dut, 211, rfm_all_bank=1)
    await settle_initial_refreshes(bench)
    raised = bench.now
    bench.set_pending({bank_index(1, 5, 2)})
    await bench.run(30)
    assert commands_after(bench, raised)[:2] == [(CMD_PREAB, 1, 0), (CMD_RFMAB, 1, 0)], \
        commands_after(bench, raised)
    assert bench.pending == 0

    dut.cfg_rfm_all_bank_i.value = 0
    raised = bench.now
    bench.set_pending({bank_index(0, 3, 1)})
    await bench.run(30)
    assert commands_after(bench, raised)[:2] == [(CMD_PREAB, 0, 0), (CMD_RFMAB, 0, 0)], \
        commands_after(bench, raised)
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)


@cocotb.test()
async def test_rfm_with_refresh_under_load(dut):
    """RFMs of pending banks go out between urgent refreshes, and the refresh bounds still hold.
    The interval is 400 cycles here, because eight bank sets and an RFM every 40 cycles on a lane
    that refuses half its requests need more than the 100 cycles of the other tests."""
    t_refi = 3200
    bench = await start(dut, 221, busy=0.5, same_bank=1, postpone_max=1, t_refi=t_refi,
                        queued=rank_banks(0) | rank_banks(1))
    rng = random.Random(5)
    rfm_count = 0
    for _ in range(60):
        await bench.run(rng.randrange(20, 60))
        if bench.pending == 0 and bench.init_done_cycle is not None:
            bench.set_pending({rng.randrange(NUM_BANK)})
            rfm_count += 1
    await bench.run(100)
    assert bench.pending == 0
    rfms = [entry for entry in bench.log if entry[2] in RFM]
    assert len(rfms) == rfm_count, (len(rfms), rfm_count)
    check_bounds(bench, 1, 0, same_bank=1, t_refi=t_refi)
    check_precharged_first(bench, bench.init_done_cycle)
    check_block_release(bench, bench.init_done_cycle)
