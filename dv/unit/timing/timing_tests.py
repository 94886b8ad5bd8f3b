import random

import cocotb

import tc_bus as bus
from tc_bench import Bench, CheckError, run_traffic
from tc_bus import CMD_ACT, CMD_PRE, CMD_PREAB, CMD_PRESB, CMD_RD, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, CMD_WR
from tc_model import Timing, random_timing

WATCHDOG = 200  # cycles any directed wait may take


# HELPERS
def act(bank, row=1, **extra):
    return dict(valid=1, pre=0, bank=bank, row=row, **extra)


def pre(bank, row=1, **extra):
    return dict(valid=1, pre=1, bank=bank, row=row, **extra)


def col(bank, row=1, write=0, ap=0, **extra):
    return dict(valid=1, write=write, ap=ap, bank=bank, row=row, **extra)


async def bench_for(dut, **timing):
    bench = Bench(dut, Timing(**timing))
    await bench.start()
    return bench


async def until(bench, code, col=None, rows=(), limit=WATCHDOG):
    """Present the same picks every cycle until a command with this code issues; returns it."""
    for _ in range(limit):
        for cmd in await bench.step(col, rows):
            if cmd.code == code:
                return cmd
    raise CheckError(f"cycle {bench.cycle}: no {bus.CMD_NAMES[code]} within {limit} cycles")


async def maintenance(bench, code, rank, ba=0, limit=WATCHDOG):
    bench.request(code, rank, ba=ba)
    for _ in range(limit):
        for cmd in await bench.step():
            if cmd.lane == bus.LANE_MAINT:
                await bench.step()
                return cmd
    raise CheckError(f"cycle {bench.cycle}: no {bus.CMD_NAMES[code]} within {limit} cycles")


async def open_banks(bench, *banks):
    for bank in banks:
        await until(bench, CMD_ACT, rows=[act(bank)])


async def idle(bench, cycles):
    for _ in range(cycles):
        await bench.step()


# RANDOM TRAFFIC
@cocotb.test()
async def test_random_reset_timing(dut):
    """Random picks and maintenance on both ranks with the reset timing values."""
    bench = await run_traffic(dut, Timing(), seed=1, cycles=3000)
    dut._log.info(f"issued {bench.stats}, {bench.checked_slots} slots checked")


@cocotb.test()
async def test_random_scheduler_view(dut):
    """Random picks drawn, as the scheduler draws them, from bank state a cycle old."""
    bench = await run_traffic(dut, Timing(), seed=2, cycles=3000, stale=True)
    dut._log.info(f"issued {bench.stats}, {bench.checked_slots} slots checked")


def random_timing_test(seed):
    async def body(dut):
        timing = random_timing(random.Random(seed))
        bench = await run_traffic(dut, timing, seed=seed, cycles=1500)
        dut._log.info(f"{timing}: issued {bench.stats}, {bench.checked_slots} slots checked")
    body.__name__ = f"test_random_timing_seed{seed}"
    body.__qualname__ = body.__name__
    body.__doc__ = f"Random picks and maintenance with random legal timing values drawn from seed {seed}."
    return cocotb.test(body)


test_random_timing_seed11 = random_timing_test(11)
test_random_timing_seed12 = random_timing_test(12)
test_random_timing_seed13 = random_timing_test(13)
test_random_timing_seed14 = random_timing_test(14)
test_random_timing_seed15 = random_timing_test(15)
test_random_timing_seed16 = random_timing_test(16)


# DIRECTED CASES AT EACH RULE'S BOUND
# Every step below also checks that each pick goes out at the earliest slot the rules allow.
B0 = bus.bank_index(0, 1, 0)
B1 = bus.bank_index(0, 1, 1)  # same bank group as B0
B2 = bus.bank_index(0, 2, 0)  # other bank group
R1 = bus.bank_index(1, 1, 0)  # other rank


@cocotb.test()
async def test_slot7_and_next_slot0(dut):
    """An ACT at slot 7 holds slot 0 of the next cycle, and a one-clock PRE at slot 7 does not."""
    bench = await bench_for(dut, t_rrd_s=15, t_rrd_l=15, t_ras=23)
    first = await until(bench, CMD_ACT, rows=[act(B0)])
    second = await until(bench, CMD_ACT, rows=[act(B2)])
    assert second.clock == first.clock + 15 and second.clock % 8 == 7, f"{first} then {second}"
    (third,) = await bench.step(rows=[act(R1)])
    assert third.clock == second.clock + 2, f"ACT after an ACT at slot 7: {third}"

    await idle(bench, 30)
    opened = await until(bench, CMD_ACT, rows=[act(B1)])
    closed = await until(bench, CMD_PRE, rows=[pre(B1)])
    assert closed.clock == opened.clock + 23 and closed.clock % 8 == 7, f"{opened} then {closed}"
    (fourth,) = await bench.step(rows=[act(bus.bank_index(1, 6, 2))])
    assert fourth.clock == closed.clock + 1, f"ACT after a PRE at slot 7: {fourth}"


@cocotb.test()
async def test_rank_switch_trtrs(dut):
    """Reads of two ranks leave tRTRS idle clocks between their bursts."""
    bench = await bench_for(dut, t_rtrs=5)
    await until(bench, CMD_ACT, rows=[act(B0), act(R1)])
    await idle(bench, 8)
    first = await until(bench, CMD_RD, col=col(B0))
    second = await until(bench, CMD_RD, col=col(R1))
    assert second.clock == first.clock + 8 + 5, f"{first} then {second}"
    third = await until(bench, CMD_WR, col=col(B0, write=1))
    t = bench.timing
    assert third.clock == max(second.clock + t.cl + 8 + 5 - t.cwl, first.clock + t.t_rtw), f"{second} then {third}"


@cocotb.test()
async def test_tfaw_over_two_ranks(dut):
    """Four ACTs of rank 0 fill tFAW, ACTs of rank 1 in between do not count."""
    bench = await bench_for(dut, t_faw=48, t_rrd_s=8, t_rrd_l=8)
    banks = [bus.bank_index(0, bg, 0) for bg in range(5)]
    others = [bus.bank_index(1, bg, 0) for bg in range(4)]
    acts = []
    for index, bank in enumerate(banks):
        rows = [act(bank)] + ([act(others[index])] if index < 4 else [])
        acts.append(await until(bench, CMD_ACT, rows=rows))
    rank0 = [cmd.clock for cmd in bench.issued if cmd.code == CMD_ACT and cmd.rank == 0]
    assert rank0[4] == rank0[0] + 48, f"fifth ACT at {rank0[4]}, first at {rank0[0]}"


@cocotb.test()
async def test_twtr_short_and_long(dut):
    """RD after WR waits CWL + 8 + tWTR_L in the bank group and CWL + 8 + tWTR_S outside it."""
    bench = await bench_for(dut, t_wtr_s=6, t_wtr_l=30)
    t = bench.timing
    await open_banks(bench, B0, B1, B2)
    await idle(bench, 8)
    write = await until(bench, CMD_WR, col=col(B0, write=1))
    read = await until(bench, CMD_RD, col=col(B2))
    assert read.clock == write.clock + t.cwl + 8 + 6, f"{write} then {read}"
    write = await until(bench, CMD_WR, col=col(B0, write=1))
    read = await until(bench, CMD_RD, col=col(B1))
    assert read.clock == write.clock + t.cwl + 8 + 30, f"{write} then {read}"


@cocotb.test()
async def test_tccd_long_in_bank_group(dut):
    """Column commands of one bank group are tCCD_L apart, of two groups tCCD_S."""
    bench = await bench_for(dut, t_ccd_s=8, t_ccd_l=21)
    await open_banks(bench, B0, B1, B2)
    await idle(bench, 8)
    for write in (0, 1):
        first = await until(bench, CMD_WR if write else CMD_RD, col=col(B0, write=write))
        same = await until(bench, CMD_WR if write else CMD_RD, col=col(B1, write=write))
        other = await until(bench, CMD_WR if write else CMD_RD, col=col(B2, write=write))
        assert same.clock == first.clock + 21, f"{first} then {same}"
        assert other.clock == same.clock + 8, f"{same} then {other}"
        await idle(bench, 10)


@cocotb.test()
async def test_trtp_and_twr_before_pre(dut):
    """PRE follows RD by tRTP and WR by CWL + 8 + tWR."""
    bench = await bench_for(dut, t_ras=20, t_rtp=13, t_wr=30)
    t = bench.timing
    await open_banks(bench, B0, B2)
    await idle(bench, 8)
    read = await until(bench, CMD_RD, col=col(B0))
    close = await until(bench, CMD_PRE, rows=[pre(B0)])
    assert close.clock == read.clock + 13, f"{read} then {close}"
    write = await until(bench, CMD_WR, col=col(B2, write=1))
    close = await until(bench, CMD_PRE, rows=[pre(B2)])
    assert close.clock == write.clock + t.cwl + 8 + 30, f"{write} then {close}"


@cocotb.test()
async def test_preab_and_refab_after_column(dut):
    """PREab waits for write recovery and tRTP of every bank, REFab for tRP after it."""
    bench = await bench_for(dut, t_ras=20, t_rtp=13, t_wr=30)
    t = bench.timing
    await open_banks(bench, B0, R1, B2)
    await idle(bench, 8)
    write = await until(bench, CMD_WR, col=col(B2, write=1))
    read = await until(bench, CMD_RD, col=col(B0))
    await idle(bench, 1)
    close = await maintenance(bench, CMD_PREAB, 0)
    assert close.clock == max(write.clock + t.write_recovery, read.clock + 13), f"{write}, {read}, {close}"
    await idle(bench, 1)
    refresh = await maintenance(bench, CMD_REFAB, 0)
    assert refresh.clock == close.clock + t.t_rp, f"{close} then {refresh}"
    later = await until(bench, CMD_ACT, rows=[act(B0)], limit=WATCHDOG)
    assert later.clock == refresh.clock + t.t_rfc, f"{refresh} then {later}"


@cocotb.test()
async def test_refab_after_preab_at_slot7(dut):
    """REFab follows a PREab at slot 7 by exactly tRP."""
    bench = await bench_for(dut, t_rp=34, t_ppd=23)
    first = await maintenance(bench, CMD_PRESB, 0, ba=3)
    close = await maintenance(bench, CMD_PREAB, 0)
    assert close.clock == first.clock + 23 and close.clock % 8 == 7, f"{first} then {close}"
    refresh = await maintenance(bench, CMD_REFAB, 0)
    assert refresh.clock == close.clock + 34, f"{close} then {refresh}"


@cocotb.test()
async def test_two_row_picks_on_one_bank(dut):
    """Two row picks of one bank in a cycle never give two commands to the bank (slot left open)."""
    bench = await bench_for(dut)
    issued = await bench.step(rows=[act(B0, row=3), act(B0, row=4)])
    assert [cmd.row for cmd in issued] == [3], [str(cmd) for cmd in issued]
    await idle(bench, 30)
    issued = await bench.step(rows=[pre(B0, row=3), pre(B0, row=3)])
    assert len(issued) == 1, [str(cmd) for cmd in issued]


@cocotb.test()
async def test_maintenance_with_column_same_rank(dut):
    """PRE, REF and RFM in the cycle of a column command or ACT of the same bank or rank stay legal (slot open)."""
    bench = await bench_for(dut, t_ras=20, t_rtp=8, t_wr=8, t_rcd=8, t_rp=8, t_rc=28)
    await open_banks(bench, B0, R1)
    await idle(bench, 4)
    await bench.step(col=col(B0), rows=[pre(B0)])
    for code in (CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_PRESB, CMD_REFSB, CMD_RFMSB):
        await idle(bench, 6)
        bank = bench.model.banks[B0]
        bench.request(code, 0, ba=0)
        await bench.step(col=col(B0) if bank.open else None, rows=[act(B2) if bank.open else act(B0)])
        for _ in range(WATCHDOG):
            if bench.maint is None:
                break
            await bench.step(rows=[pre(B0)] if bench.model.banks[B0].open else [])
        assert bench.maint is None, f"{bus.CMD_NAMES[code]} not issued"
        if code in (CMD_PREAB, CMD_PRESB):
            continue
        await idle(bench, 60)
        if not bench.model.banks[B0].open:
            await open_banks(bench, B0)
        await maintenance(bench, CMD_PREAB, 0)


@cocotb.test()
async def test_refsb_holds_its_bank_set(dut):
    """REFsb and RFMsb close their bank set for tRFCsb and leave the other banks alone."""
    bench = await bench_for(dut, t_rfcsb=100)
    t = bench.timing
    await maintenance(bench, CMD_PRESB, 0, ba=1)
    refresh = await maintenance(bench, CMD_REFSB, 0, ba=1)
    other = await until(bench, CMD_ACT, rows=[act(bus.bank_index(0, 3, 2))])
    assert other.clock < refresh.clock + t.t_rfcsb
    held = await until(bench, CMD_ACT, rows=[act(bus.bank_index(0, 5, 1))])
    assert held.clock == refresh.clock + t.t_rfcsb, f"{refresh} then {held}"
    await maintenance(bench, CMD_PRESB, 0, ba=3)
    second = await maintenance(bench, CMD_RFMSB, 0, ba=3)
    assert second.code == CMD_RFMSB


@cocotb.test()
async def test_phy_ready_and_fatal_gate_issue(dut):
    """Nothing issues in a cycle after phy_ready was low or while the PHY error is fatal."""
    bench = await bench_for(dut)
    await bench.step(rows=[act(B0)], ready=0)
    opened = await until(bench, CMD_ACT, rows=[act(B0)])
    assert opened.clock // 8 == bench.cycle
    bench.fatal = 1
    for _ in range(20):
        await bench.step(col=col(B0), rows=[act(B2)])
    bench.request(CMD_PREAB, 1)
    for _ in range(5):
        await bench.step()
    assert not [cmd for cmd in bench.issued if cmd.clock > opened.clock]


@cocotb.test()
async def test_maintenance_pre(dut):
    """A PRE on the maintenance request closes its bank at tRAS and goes out on a row lane."""
    bench = await bench_for(dut)
    opened = await until(bench, CMD_ACT, rows=[act(B2)])
    await idle(bench, 1)
    rank, bg, ba = bus.bank_fields(B2)
    bench.request(CMD_PRE, rank, bg=bg, ba=ba)
    for _ in range(WATCHDOG):
        if bench.maint is None:
            break
        await bench.step()
    closed = bench.issued[-1]
    assert closed.code == CMD_PRE and closed.clock == opened.clock + bench.timing.t_ras, f"{opened} then {closed}"


# MAINTENANCE BESIDE OTHER COMMANDS OF ITS RANK
@cocotb.test()
async def test_maintenance_right_after_rank_command(dut):
    """A PREsb of one bank set is legal in the cycle after an ACT of another bank of its rank."""
    bench = await bench_for(dut)
    await until(bench, CMD_ACT, rows=[act(B0)])
    bench.request(CMD_PRESB, 0, ba=1)
    issued = await bench.step()
    assert any(cmd.code == CMD_PRESB for cmd in issued), "PREsb held a cycle"


@cocotb.test()
async def test_refresh_after_trp_before_trc(dut):
    """REFab needs its banks closed for tRP only, so it may come before ACT + tRC when tRC > tRAS + tRP."""
    bench = await bench_for(dut, t_ras=40, t_rp=20, t_rc=100)
    opened = await until(bench, CMD_ACT, rows=[act(B0)])
    closed = await until(bench, CMD_PRE, rows=[pre(B0)])
    assert closed.clock == opened.clock + 40, f"{opened} then {closed}"
    await idle(bench, 1)
    refresh = await maintenance(bench, CMD_REFAB, 0)
    assert refresh.clock == closed.clock + 20, f"{closed} then {refresh}, ACT + tRC at {opened.clock + 100}"


@cocotb.test()
async def test_read_ap_inside_write_recovery(dut):
    """An RD with auto-precharge inside write recovery goes out, and its precharge waits for write recovery."""
    bench = await bench_for(dut)
    t = bench.timing
    opened = await until(bench, CMD_ACT, rows=[act(B0)])
    await idle(bench, 12)
    write = await until(bench, CMD_WR, col=col(B0, write=1))
    read = await until(bench, CMD_RD, col=col(B0, ap=1))
    early = max(read.clock + t.t_rtp, opened.clock + t.t_ras)
    precharge = max(early, write.clock + t.write_recovery)
    assert precharge > early, f"{write} {read}: the case does not fall inside write recovery"
    reopened = await until(bench, CMD_ACT, rows=[act(B0, row=2)])
    assert reopened.clock >= precharge + t.t_rp, f"{read} then {reopened}, precharge at {precharge}"
