import cocotb

from tracker_bench import CMD_ACT, CMD_REFAB, CMD_RFMAB, CMD_RFMSB, TRC_CYCLES, Bench, Cmd
from tracker_model import NUM_BA

SEED = 1


async def started(dut, threshold, seed=SEED):
    bench = Bench(dut, threshold, seed)
    await bench.start()
    return bench


def bank_fields(bank):
    rank, rest = divmod(bank, 32)
    bg, ba = divmod(rest, NUM_BA)
    return rank, bg, ba


# ATTACK PATTERNS


@cocotb.test()
async def test_single_sided(dut):
    bench = await started(dut, threshold=32)
    rng = bench.rng
    aggressor = {bank: rng.randrange(1 << 16) for bank in range(64)}

    # Mostly the aggressor row of each bank, with a few other rows in between
    def pick(rank, banks):
        if not banks:
            return None
        bank = rng.choice(banks)
        row = aggressor[bank] if rng.random() < 0.8 else rng.randrange(1 << 16)
        return bank, row

    await bench.traffic(4000, pick)
    await bench.finish()
    assert bench.model.pending_events >= 24, f"only {bench.model.pending_events} banks reached the threshold"


@cocotb.test()
async def test_double_sided(dut):
    bench = await started(dut, threshold=12, seed=SEED + 1)
    rng = bench.rng
    victims = {bank: rng.randrange(1, (1 << 16) - 1) for bank in range(64)}
    side = {bank: 0 for bank in range(64)}

    def pick(rank, banks):
        if not banks:
            return None
        bank = rng.choice(banks)
        side[bank] ^= 1
        return bank, victims[bank] + (1 if side[bank] else -1)

    await bench.traffic(4000, pick, all_bank=True)
    await bench.finish()
    assert bench.model.pending_events >= 15


@cocotb.test()
async def test_many_rows_per_bank(dut):
    # Twenty and more rows per bank in turn keep every entry's count rising by replacement
    bench = await started(dut, threshold=6, seed=SEED + 2)
    rng = bench.rng
    rows = {bank: [rng.randrange(1 << 16) for _ in range(17 + bank % 24)] for bank in range(64)}
    position = {bank: 0 for bank in range(64)}

    def pick(rank, banks):
        if not banks:
            return None
        bank = rng.choice(banks)
        if rng.random() < 0.7:
            row = rows[bank][position[bank] % len(rows[bank])]
            position[bank] += 1
        else:
            row = rng.choice(rows[bank])
        return bank, row

    await bench.traffic(8000, pick)
    await bench.finish()
    assert bench.model.pending_events >= 20


@cocotb.test()
async def test_both_ranks_every_cycle(dut):
    bench = await started(dut, threshold=16, seed=SEED + 3)
    rng = bench.rng
    hot = {bank: [rng.randrange(1 << 16) for _ in range(3)] for bank in range(64)}

    def pick(rank, banks):
        if not banks:
            return None
        bank = rng.choice(banks)
        return bank, rng.choice(hot[bank])

    await bench.traffic(3000, pick, act_rate=1.0, rfm_delay=(6, 20), noise=0.3)
    await bench.finish()
    assert bench.model.pending_events >= 15


@cocotb.test()
async def test_threshold_two(dut):
    # The smallest legal threshold: the second ACT of any row makes its bank pending
    bench = await started(dut, threshold=2, seed=SEED + 4)
    rng = bench.rng

    def pick(rank, banks):
        if not banks:
            return None
        return rng.choice(banks), rng.randrange(1 << 16)

    # Few rows per bank, so rows come back before their bank is mitigated
    rows = [rng.randrange(1 << 16) for _ in range(3)]

    def pick_few(rank, banks):
        if not banks:
            return None
        return rng.choice(banks), rng.choice(rows)

    await bench.traffic(400, pick, act_rate=0.5, rfm_delay=(5, 12))
    await bench.traffic(800, pick_few, act_rate=0.8, rfm_delay=(5, 12))
    await bench.finish()
    assert bench.model.pending_events >= 100


@cocotb.test()
async def test_reset_clears_tables(dut):
    bench = await started(dut, threshold=12, seed=SEED + 5)
    rng = bench.rng
    row = {bank: rng.randrange(1 << 16) for bank in range(64)}

    # Bring many banks close to the threshold, reset, and count from zero again
    def pick(rank, banks):
        if not banks:
            return None
        bank = rng.choice(banks)
        if bench.model.tables[bank].count_of(row[bank]) >= bench.threshold - 2:
            return None
        return bank, row[bank]

    await bench.traffic(1500, pick, noise=0.0)
    await bench.idle(5)
    await bench.reset()

    def pick_all(rank, banks):
        if not banks:
            return None
        bank = rng.choice(banks)
        return bank, row[bank]

    await bench.traffic(2000, pick_all)
    await bench.finish()
    assert bench.model.pending_events >= 20


# RFM AGAINST AN UPDATE IN FLIGHT


async def act_bank(bench, bank, row, lane=1):
    """One ACT of the bank at least tRC after its last one."""
    while bench.cycle - bench.last_act[bank] < TRC_CYCLES:
        await bench.step({})
    rank, bg, ba = bank_fields(bank)
    await bench.step({lane: Cmd(CMD_ACT, rank=rank, bg=bg, ba=ba, row=row, slot=bench.rng.randrange(8))})


@cocotb.test()
async def test_rfm_during_update(dut):
    threshold = 6
    bench = await started(dut, threshold, seed=SEED + 6)
    cases = []
    for gap in (1, 2, 3, 4):
        for code in (CMD_RFMSB, CMD_RFMAB):
            for reach in (True, False):
                cases.append((gap, code, reach))
    for index, (gap, code, reach) in enumerate(cases):
        bank = (index * 13 + 5) % 64
        rank, bg, ba = bank_fields(bank)
        row = 0x100 + index

        # Bring the row to one or two below the threshold, then the last ACT and the RFM gap cycles later
        for _ in range(threshold - 1 if reach else threshold - 2):
            await act_bank(bench, bank, row)
        await act_bank(bench, bank, row)
        assert bench.model.pending[bank] == reach
        for _ in range(gap - 1):
            await bench.step({})
        await bench.step({3: Cmd(code, rank=rank, ba=ba)})
        await bench.idle(6)
        assert not bench.model.pending[bank]

        # The table starts empty: threshold - 1 ACTs leave it quiet, the next one makes it pending
        for _ in range(threshold - 1):
            await act_bank(bench, bank, row)
        await bench.idle(6)
        await act_bank(bench, bank, row)
        await bench.idle(6)
        assert bench.model.pending[bank]
        await bench.step({3: Cmd(CMD_RFMAB, rank=rank)})
    await bench.finish()


@cocotb.test()
async def test_rfmsb_covers_only_its_set(dut):
    threshold = 4
    bench = await started(dut, threshold, seed=SEED + 7)

    # Two banks of rank 0: bg 2 ba 1 and bg 2 ba 2; an RFMsb of set 1 clears only the first
    first, second = 2 * 4 + 1, 2 * 4 + 2
    for _ in range(threshold):
        await act_bank(bench, first, 7)
        await act_bank(bench, second, 7, lane=2)
    await bench.idle(5)
    await bench.step({3: Cmd(CMD_RFMSB, rank=0, ba=1)})
    await bench.idle(5)
    assert not bench.model.pending[first] and bench.model.pending[second]

    # REFab is no mitigation, and an RFMab of the other rank neither
    await bench.step({3: Cmd(CMD_REFAB, rank=0)})
    await bench.step({3: Cmd(CMD_RFMAB, rank=1)})
    await bench.idle(5)
    await bench.step({3: Cmd(CMD_RFMAB, rank=0)})
    await bench.finish()


# DR-13


@cocotb.test()
async def test_act_burst_after_refresh(dut):
    # Rows hammered to just under the threshold, a refresh on both ranks, then two ACTs every cycle on different
    # ranks: every update lands and every bank that reaches the threshold shows pending in time.
    threshold = 40
    bench = await started(dut, threshold, seed=SEED + 8)
    rng = bench.rng
    row = {bank: rng.randrange(1 << 16) for bank in range(64)}

    def pick_below(rank, banks):
        banks = [bank for bank in banks if bench.model.tables[bank].count_of(row[bank]) < threshold - 3]
        if not banks:
            return None
        bank = rng.choice(banks)
        return bank, row[bank]

    await bench.traffic(3000, pick_below, noise=0.0)
    await bench.step({3: Cmd(CMD_REFAB, rank=0)})
    await bench.step({3: Cmd(CMD_REFAB, rank=1, slot=4)})

    burst_acts = 0

    def pick_burst(rank, banks):
        nonlocal burst_acts
        if not banks:
            return None
        bank = rng.choice(banks)
        burst_acts += 1
        return bank, row[bank] if rng.random() < 0.7 else rng.randrange(1 << 16)

    start = bench.cycle
    await bench.traffic(1200, pick_burst, act_rate=1.0, rfm_delay=(8, 30), noise=0.0)
    await bench.finish()
    cycles = bench.cycle - start
    dut._log.info("burst: %d ACTs in %d cycles", burst_acts, cycles)
    assert burst_acts > 1.6 * 1200, "the burst did not keep both ranks busy"
    assert bench.model.pending_events >= 8, "not every bank set reached the threshold in the burst"


# EMPTY ENTRIES AND THE VICTIM


async def act_round(bench, rows):
    """One ACT of every bank in rows (bank -> row), one bank of each rank per cycle, each at least tRC after the
    last ACT of its bank."""
    rank_queues = [[bank for bank in sorted(rows) if bank // 32 == rank] for rank in (0, 1)]
    while any(rank_queues):
        lanes = {}
        for lane, queue in zip((1, 2), rank_queues):
            if queue and bench.cycle - bench.last_act[queue[0]] >= TRC_CYCLES:
                bank = queue.pop(0)
                rank, bg, ba = bank_fields(bank)
                lanes[lane] = Cmd(CMD_ACT, rank=rank, bg=bg, ba=ba, row=rows[bank], slot=bench.rng.randrange(8))
        await bench.step(lanes)


async def rfm_both_ranks(bench):
    await bench.step({3: Cmd(CMD_RFMAB, rank=0)})
    await bench.step({3: Cmd(CMD_RFMAB, rank=1)})
    await bench.idle(6)


@cocotb.test()
async def test_empty_entries_match_no_row(dut):
    # A cleared table keeps row 0 with count 0 in its empty entries. An ACT of row 0 must miss them and take one
    # empty entry, so the next new row still finds an empty entry and stays below a threshold of two.
    threshold = 2
    bench = await started(dut, threshold, seed=SEED + 9)
    rng = bench.rng
    banks = range(64)
    for _ in range(2):
        first = {bank: rng.randrange(1, 1 << 16) for bank in banks}
        second = {bank: first[bank] ^ 0x0F0F for bank in banks}
        for rows in (first, {bank: 0 for bank in banks}, second):
            await act_round(bench, rows)
        await bench.idle(6)
        assert not any(bench.model.pending), "stimulus: a bank reached the threshold before the last round"

        # Row 0 now has a real entry, so its second ACT reaches the threshold
        await act_round(bench, {bank: 0 for bank in banks})
        await bench.idle(6)
        assert all(bench.model.pending), "stimulus: row 0 did not reach the threshold"
        await rfm_both_ranks(bench)
    await bench.finish()


@cocotb.test()
async def test_victim_among_equal_counts(dut):
    # Sixteen rows at count 1 fill every entry, so each new row replaces exactly one of several equal smallest
    # entries and comes back at the smallest count + 1. Which of the equal entries goes cannot change a later
    # count, so the order among them is not seen here, but no victim, several victims or a larger one are.
    threshold = 4
    bench = await started(dut, threshold, seed=SEED + 10)
    rng = bench.rng
    banks = range(64)
    filled = {bank: rng.sample(range(1, 1 << 16), 17) for bank in banks}
    order = list(range(16)) + [16, 0, 15, 16, 1, 14, 2]
    for position, entry in enumerate(order):
        await act_round(bench, {bank: filled[bank][entry] for bank in banks})
        if position < len(order) - 1:
            assert not any(bench.model.pending), f"stimulus: a bank reached the threshold in round {position}"

    # The seventeenth row reaches the threshold on its third ACT
    await act_round(bench, {bank: filled[bank][16] for bank in banks})
    await bench.idle(6)
    assert all(bench.model.pending), "stimulus: the new row did not reach the threshold"
    await rfm_both_ranks(bench)
    await bench.finish()
