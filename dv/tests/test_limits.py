import os
import random
from collections import Counter
from dataclasses import dataclass, field

import cocotb

from qdc_tb.device_model import CMD_ACT, CMD_PRE, CMD_PREAB, CMD_PRESB, CMD_RD, CMD_REFAB, CMD_WR, SLOTS, Timing
from qdc_tb.env import REG_CTRL, REG_PART_CFG0, REG_PART_COMMIT, REG_STATUS, STATUS_INIT_DONE, Config, TopEnv
from qdc_tb.part_model import NUM_PART, AcctCfg, PartCfg
from qdc_tb.tlm import RESP_OKAY, STRB_ALL, Tlm, merge
from test_liveness import configure, line_addr, stage, writes_reach_dram
from test_partition import run_until
from test_sched import apb_write_answer, wait_until

SEED = int(os.environ.get("QDC_SEED", "1"))

QUIET_REFI = 65535
SETTLE_CYCLES = 200
REG_PERF = 0x400
PERF_CAPPED = 4
COMMIT_LIMIT = 3000  # cycles for a commit to reach a window boundary
FORWARD_BOUND = 1000  # cycles for a read forwarded from a capped partition's partial write


def capped_cycles_addr(part):
    return REG_PERF + 64 * part + 8 * PERF_CAPPED


async def start(dut, config, parts, acct):
    env = TopEnv(dut, config, SEED)
    await env.start()
    await configure(env, parts, acct)
    await env.cycles(SETTLE_CYCLES)
    return env


async def wait_read(env, read, limit, what):
    start = env.cycle
    while not read.done.is_set():
        await env.cycles(1)
        assert env.cycle - start <= limit, (
            f"{what} accepted in cycle {getattr(read, 'accept_cycle', None)} not answered in {limit} cycles")


async def wait_commit(env):
    start = env.cycle
    while await env.reg_read(REG_PART_COMMIT) & 1:
        assert env.cycle - start <= COMMIT_LIMIT, f"PART_COMMIT still pending after {COMMIT_LIMIT} cycles"


# ZERO CEILING AND ACT LIMIT


async def zero_field_refused(dut, refused):
    """PART_CFG writes in refused give PSLVERR and leave the staged word, and the partition still reads."""
    acct = AcctCfg(window_len=1000, act_window=100)
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    env = await start(dut, config, {}, acct)
    part = 1
    staged = PartCfg(ceil_pct=50, reserve=2, act_limit=100)
    assert not await apb_write_answer(env, REG_PART_CFG0 + 4 * part, staged.word()), "legal PART_CFG write refused"

    for cfg in refused:
        pslverr = await apb_write_answer(env, REG_PART_CFG0 + 4 * part, cfg.word())
        readback = PartCfg.from_word(await env.reg_read(REG_PART_CFG0 + 4 * part))
        cocotb.log.info("PART_CFG write %s: PSLVERR %d, reads back %s", cfg, pslverr, readback)
        assert pslverr, f"PART_CFG write {cfg} gave no PSLVERR"
        assert readback == staged, f"staged PART_CFG {readback} after a refused write, expected {staged}"

    # The committed word is the legal one, so a read of a closed row of the partition returns
    await env.reg_write(REG_PART_COMMIT, 1)
    await wait_commit(env)
    rng = random.Random(SEED + 3000)
    line = config.encode(1, 4, 2, 0x1234, 7)
    data = rng.randbytes(64)
    await env.wait([env.write(line_addr(line), data, wid=0x10, part=part)], limit=2 * acct.window_len)
    read = env.read(line_addr(line), rid=0x11, part=part)
    await env.wait([read], limit=2 * acct.window_len)
    assert read.responses == [RESP_OKAY] and read.data == data


@cocotb.test()
async def test_limits_zero_ceiling_refused(dut):
    await zero_field_refused(dut, [PartCfg(ceil_pct=0, reserve=2), PartCfg(ceil_pct=0, reserve=2, act_limit=0)])


@cocotb.test()
async def test_limits_zero_act_limit_refused(dut):
    await zero_field_refused(dut, [PartCfg(reserve=2, act_limit=0)])


# CAPPED WRITER, READER OF ANOTHER PARTITION


@cocotb.test()
async def test_limits_capped_partial_write_forwarded(dut):
    # The 30,000-cycle window keeps partition 1 capped for the whole test once its reads reach the 1% ceiling.
    acct = AcctCfg(window_len=30000)
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    writer, reader = 1, 5
    env = await start(dut, config, {writer: PartCfg(ceil_pct=1, reserve=2)}, acct)
    rng = random.Random(SEED + 2900)

    line = config.encode(0, 2, 1, 0x300, 5)
    base = rng.randbytes(64)
    await env.wait([env.write(line_addr(line), base, wid=0x01, part=0)], limit=500)

    # Row misses of the writer until CAPPED counts
    outstanding = []
    capped = 0
    start_cycle = env.cycle
    while not capped:
        outstanding = [read for read in outstanding if not read.done.is_set()]
        while len(outstanding) < 4:
            other = config.encode(1, 6, rng.randrange(4), rng.randrange(1 << 12), rng.randrange(128))
            outstanding.append(env.read(line_addr(other), rid=0x10 + len(outstanding), part=writer))
        capped = await env.reg_read(capped_cycles_addr(writer))
        assert env.cycle - start_cycle < 5000, "partition 1 not capped after 5,000 cycles of row misses"
    cocotb.log.info("partition 1 capped by cycle %d", env.cycle)
    await env.cycles(100)

    # Partial write on the reserve, then another partition's read of the line
    strb = 0xFFFF << 16
    partial = rng.randbytes(64)
    write = env.write(line_addr(line), partial, strb=strb, wid=0x20, part=writer)
    await env.wait([write], limit=500)
    read = env.read(line_addr(line), rid=0x50, part=reader)
    await wait_read(env, read, FORWARD_BOUND, "read of partition 5")
    latency = read.r_cycle - read.accept_cycle
    cocotb.log.info("read of partition 5 returned after %d cycles", latency)
    assert read.responses == [RESP_OKAY]
    assert read.data == merge(base, partial, strb), "read lacks the capped partition's bytes"


# ROW MISS THAT REACHES THE CEILING


@cocotb.test()
async def test_limits_capped_row_miss_completes(dut):
    # A PRE or ACT of partition 4 costs more than its whole ceiling, while partition 0 keeps the bank busy with
    # three other rows.
    acct = AcctCfg(window_len=256, act_cost=255, pre_cost=255)
    bound = 4 * acct.window_len
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    capped_part, busy_part = 4, 0
    env = await start(dut, config, {capped_part: PartCfg(ceil_pct=1, reserve=2)}, acct)
    rng = random.Random(SEED + 3100)
    bank = (0, 3, 1)
    line = config.encode(*bank, 0x40, 9)
    busy_rows = [0x41, 0x42, 0x43]
    busy = []
    done = {"stop": False}

    async def busy_reads():
        index = 0
        while not done["stop"]:
            if rng.random() < 0.3 and sum(1 for read in busy if not read.done.is_set()) < 12:
                other = config.encode(*bank, rng.choice(busy_rows), rng.randrange(128))
                busy.append(env.read(line_addr(other), rid=index % 8, part=busy_part))
                index += 1
            await env.cycles(1)

    traffic = cocotb.start_soon(busy_reads())
    await env.cycles(300)

    # Reads of one line, one at a time, each within the bound
    for index in range(4):
        read = env.read(line_addr(line), rid=0x40, part=capped_part)
        await wait_read(env, read, bound, f"read {index} of partition 4")
        latency = read.r_cycle - read.accept_cycle
        cocotb.log.info("read %d of partition 4: %d cycles", index, latency)
        assert read.responses == [RESP_OKAY]
        await env.cycles(rng.randrange(100))

    done["stop"] = True
    await traffic
    await env.drain(limit=3000)


# ACT-LIMITED ROW MISSES


# All-bank refresh every 325 cycles with a short tRFC
REFRESH_TIMING = dict(t_refi=2600, t_rfc=200, t_rfcsb=90)
ACT_WINDOW = 1500
ISSUE_CYCLES = 10  # handshake to the first command on an idle bank, batch decision included
WRITE_B_BOUND = 50


def cycles_of(clocks):
    return -(-clocks // 8)


def refresh_delay(timing):
    """Cycles one REFab at its budget can add: write recovery, tRP, tRFC and the ACT that reopens the row."""
    return cycles_of(timing.cwl + 8 + timing.t_wr + timing.t_rp + timing.t_rfc + timing.t_rcd)


def late_bound(timing):
    """Cycles from the end of an ACT window to the R of a read that then takes its PRE and ACT."""
    return ISSUE_CYCLES + cycles_of(timing.t_rp + timing.t_rcd + timing.cl + 8) + timing.phy_rd_lat \
        + refresh_delay(timing)


async def bring_up_bracketed(env, parts, acct, init_limit=4000):
    """configure() with the CTRL write and STATUS polls timed. Returns (lo, hi), the cycles between which the first
    window, and with it the first ACT window, started."""
    await stage(env, parts, acct)

    env.axi_may_accept = True
    env.device.set_modes(env.config.ref_same_bank, env.config.rfm_all_bank)
    start = last_clear = env.cycle
    await env.reg_write(REG_CTRL, env.config.ctrl)
    while True:
        before = env.cycle
        if await env.reg_read(REG_STATUS) & STATUS_INIT_DONE:
            break
        last_clear = before
        assert env.cycle - start <= init_limit, f"STATUS.INIT_DONE not set {init_limit} cycles after CTRL.ENABLE"
    env.last_progress = env.cycle
    return last_clear + 1, env.cycle + 1


def column_command(env, line, code, since):
    rank, bg, ba, row, col = env.config.decode(line)
    return next((command for command in env.device.trace
                 if command.code == code and command.cycle >= since and (command.rank, command.bg, command.ba)
                 == (rank, bg, ba) and command.row == row and command.col == col << 4), None)


def window_end_after(bracket, cycle):
    """Earliest and latest end of the ACT window that holds cycle, given the first window's start bracket."""
    lo, hi = bracket
    index = (cycle - lo) // ACT_WINDOW
    return lo + (index + 1) * ACT_WINDOW, hi + (index + 1) * ACT_WINDOW


async def held_reads_wait_for_window(env, reads, window, what, ends="ACT window"):
    """Every read answers after the window ends, the first within late_bound() and the last one ACT window later."""
    earliest, latest = window
    bound = late_bound(env.config.timing)
    await env.wait(reads, limit=latest + ACT_WINDOW + bound - env.cycle)
    answers = sorted(read.r_cycle for read in reads)
    cocotb.log.info("%s answered in cycles %s, %s ends in cycles %d to %d", what, answers, ends, earliest, latest)
    assert answers[0] >= earliest, f"{what} answered in cycle {answers[0]}, before the {ends} ends at {earliest}"
    assert answers[0] <= latest + bound, f"{what}: first answer in cycle {answers[0]}, bound {latest + bound}"
    assert answers[-1] <= latest + ACT_WINDOW + bound, \
        f"{what}: last answer in cycle {answers[-1]}, bound {latest + ACT_WINDOW + bound}"
    for read in reads:
        assert read.responses == [RESP_OKAY]


async def misses_then_writes(env, rng, bracket):
    config = env.config
    limited, writer = 2, 3
    rank, bank = rng.randrange(2), rng.randrange(4)
    rows = rng.sample(range(1 << config.row_bits), 3)

    # Partition 2 spends its one ACT
    first = env.read(line_addr(config.encode(rank, 1, bank, rows[0], rng.randrange(128))), rid=0x20, part=limited)
    await env.wait([first], limit=500)
    window = window_end_after(bracket, first.accept_cycle)
    assert window[0] - env.cycle > 1000, f"read of partition 2 answered in cycle {env.cycle}, too near the end of " \
        f"its ACT window at {window[0]}"

    # Two closed banks that need an ACT each
    held = [env.read(line_addr(config.encode(rank, bg, bank, row, rng.randrange(128))), rid=0x21 + index,
                     part=limited) for index, (bg, row) in enumerate(zip((2, 3), rows[1:]))]
    await env.cycles(100)

    count = rng.randint(1, 8)
    places = rng.sample([(r, bg, ba) for r in range(2) for bg in range(4, 8) for ba in range(4)], count)
    lines = [config.encode(*place, rng.randrange(1 << config.row_bits), rng.randrange(128)) for place in places]
    writes = [env.write(line_addr(line), rng.randbytes(64), wid=0x30 + index, part=writer)
              for index, line in enumerate(lines)]
    await env.wait(writes, limit=WRITE_B_BOUND + 2 * count)
    for write in writes:
        assert write.responses == [RESP_OKAY]
        assert write.b_cycle - write.accept_cycle <= WRITE_B_BOUND, \
            f"B of a write of partition 3 came {write.b_cycle - write.accept_cycle} cycles after its handshake"

    # No read can be served, so a batch starts at once. The bound takes four ACTs per tFAW, WRs tCCD_L apart and
    # one REFab.
    t = config.timing
    bound = ISSUE_CYCLES + cycles_of(count * t.t_faw // 4 + t.t_rcd + count * t.t_ccd_l) + refresh_delay(t)
    last_accept = max(write.accept_cycle for write in writes)
    await run_until(env, last_accept + bound + 1)
    latencies = []
    for write, line in zip(writes, lines):
        wr = column_command(env, line, CMD_WR, write.accept_cycle)
        latencies.append(None if wr is None else wr.cycle - write.accept_cycle)
    cocotb.log.info("%d writes of partition 3: WR latencies %s, bound %d", count, latencies, bound)
    late = [index for index, latency in enumerate(latencies) if latency is None or latency > bound]
    assert not late, f"writes {late} of partition 3 had no WR within {bound} cycles of their handshake " \
        f"(latencies {latencies}) while partition 2's reads waited for their ACTs"
    assert not any(read.done.is_set() for read in held), "a read of ACT-limited partition 2 answered within its window"

    await held_reads_wait_for_window(env, held, window, "reads of ACT-limited partition 2")
    await writes_reach_dram(env, lines)
    return max(read.r_cycle for read in held)


@cocotb.test()
async def test_limits_act_limited_misses_leave_write_batch(dut):
    config = Config(timing=Timing(**REFRESH_TIMING))
    acct = AcctCfg(act_window=ACT_WINDOW)
    env = TopEnv(dut, config, SEED)
    await env.start()
    bracket = await bring_up_bracketed(env, {2: PartCfg(act_limit=1, reserve=4)}, acct)
    await env.cycles(SETTLE_CYCLES)

    # Each traffic seed starts early in an ACT window of its own
    for seed in (SEED * 1000 + 3300 + index for index in range(3)):
        cocotb.log.info("traffic seed %d from cycle %d", seed, env.cycle)
        last = await misses_then_writes(env, random.Random(seed), bracket)
        _, latest = window_end_after(bracket, last)
        await run_until(env, latest + SETTLE_CYCLES)


@cocotb.test()
async def test_limits_act_limited_miss_leaves_hit_streak(dut):
    config = Config(timing=Timing(**REFRESH_TIMING), hit_cap=4)
    acct = AcctCfg(act_window=ACT_WINDOW)
    limited, reader = 1, 3
    env = TopEnv(dut, config, SEED)
    await env.start()
    bracket = await bring_up_bracketed(env, {limited: PartCfg(act_limit=1, reserve=4)}, acct)
    await env.cycles(SETTLE_CYCLES)
    rng = random.Random(SEED + 3400)
    bank, row = (0, 5, 2), 300

    # Partition 1 spends its one ACT, and partition 3 opens row 300
    first = env.read(line_addr(config.encode(0, 0, 0, rng.randrange(1 << config.row_bits), rng.randrange(128))),
                     rid=0x10, part=limited)
    await env.wait([first], limit=500)
    window = window_end_after(bracket, first.accept_cycle)
    opener = env.read(line_addr(config.encode(*bank, row, 0)), rid=0x30, part=reader)
    await env.wait([opener], limit=500)

    # Row miss that the limit holds, then 24 hits of the open row
    miss = env.read(line_addr(config.encode(*bank, row + 1, rng.randrange(128))), rid=0x11, part=limited)
    await env.cycles(20)
    hits = [env.read(line_addr(config.encode(*bank, row, col)), rid=0x30 + col % 4, part=reader)
            for col in range(1, 25)]
    await wait_until(env, lambda: all(read.record is not None for read in hits), 200, "ARs of the 24 hits")

    # RDs of one bank go tCCD_L apart, so they fall behind ARs taken one a cycle
    t = config.timing
    lag = cycles_of((len(hits) - 1) * t.t_ccd_l) - (len(hits) - 1)
    bound = ISSUE_CYCLES + lag + cycles_of(t.cl + 8) + t.phy_rd_lat + refresh_delay(t)
    last_accept = max(read.accept_cycle for read in hits)
    while env.cycle <= last_accept + bound and not all(read.done.is_set() for read in hits):
        await env.cycles(1)
    answered = [read.r_cycle for read in hits if read.done.is_set()]
    cocotb.log.info("24 hits of partition 3 taken in cycles %d to %d, %d answered by cycle %s, bound %d",
                    hits[0].accept_cycle, last_accept, len(answered), max(answered, default=None), last_accept + bound)
    assert len(answered) == len(hits), f"{len(answered)} of the 24 hits of row {row} answered within {bound} " \
        "cycles of the last one's handshake, while the row miss of ACT-limited partition 1 waited"
    assert all(read.responses == [RESP_OKAY] for read in hits)
    assert not miss.done.is_set(), "the row miss of ACT-limited partition 1 answered within its window"

    await held_reads_wait_for_window(env, [miss], window, "row miss of ACT-limited partition 1")


# ACT-LIMITED WRITE MISSES BESIDE A READ STREAM


STREAM_DEPTH = 24
STREAM_SPAN = 600  # cycles of RDs measured while the writes are held


async def read_stream(env, lines, part, state, depth=STREAM_DEPTH):
    outstanding = []
    index = 0
    while not state["stop"]:
        outstanding = [read for read in outstanding if not read.done.is_set()]
        while len(outstanding) < depth:
            outstanding.append(env.read(line_addr(lines[index % len(lines)]), rid=0x50 + index % 16, part=part))
            index += 1
        await env.cycles(1)
    await env.wait(outstanding, limit=2000)


def commands_between(env, code, first, last, rank=None):
    return [command for command in env.device.trace if command.code == code and first <= command.cycle < last
            and (rank is None or command.rank == rank)]


@cocotb.test()
async def test_limits_act_limited_write_misses_start_no_batch(dut):
    config = Config(timing=Timing(t_refi=QUIET_REFI), wm_high=8, wm_low=2, min_wr_batch=1)
    t = config.timing
    acct = AcctCfg(act_window=ACT_WINDOW)
    limited, reader = 2, 5
    env = TopEnv(dut, config, SEED)
    await env.start()
    bracket = await bring_up_bracketed(env, {limited: PartCfg(act_limit=1, reserve=16)}, acct)
    await env.cycles(SETTLE_CYCLES)
    rng = random.Random(SEED + 3500)

    # Partition 2 spends its one ACT on rank 1
    first = env.read(line_addr(config.encode(1, 0, 0, rng.randrange(1 << config.row_bits), rng.randrange(128))),
                     rid=0x20, part=limited)
    await env.wait([first], limit=500)
    window = window_end_after(bracket, first.accept_cycle)

    # Partition 5 streams row hits over the eight bank groups of rank 0
    rows = [rng.randrange(1 << config.row_bits) for _ in range(8)]
    read_lines = [config.encode(0, bg, 1, rows[bg], col) for col in range(128) for bg in range(8)]
    state = {"stop": False}
    stream = cocotb.start_soon(read_stream(env, read_lines, reader, state))
    await env.cycles(100)

    # WM_HIGH + 4 write misses of partition 2 to one closed row of rank 1
    count = config.wm_high + 4
    row = rng.randrange(1 << config.row_bits)
    held_lines = [config.encode(1, 5, 2, row, col) for col in rng.sample(range(128), count)]
    writes = [env.write(line_addr(line), rng.randbytes(64), wid=0x30 + index % 8, part=limited)
              for index, line in enumerate(held_lines)]
    await env.wait(writes, limit=WRITE_B_BOUND + 2 * count)
    span_start = max(write.accept_cycle for write in writes) + ISSUE_CYCLES
    span_end = span_start + STREAM_SPAN
    assert window[0] - span_end > 200, f"measured span ends in cycle {span_end}, too near the end of the ACT " \
        f"window at {window[0]}"

    # Hits of eight bank groups are queued, so some RD always has its bank group's tCCD_L behind it. A longer gap
    # means that the scheduler left read mode for the held writes.
    await run_until(env, span_end)
    rd_cycles = sorted({command.cycle for command in commands_between(env, CMD_RD, span_start, span_end, rank=0)})
    gaps = [later - earlier for earlier, later in zip([span_start] + rd_cycles, rd_cycles + [span_end])]
    spacing = cycles_of(t.t_ccd_l)
    wrs = commands_between(env, CMD_WR, span_start, span_end)
    cocotb.log.info("%d RDs of partition 5 in cycles %d to %d, longest gap %d cycles, %d WRs", len(rd_cycles),
                    span_start, span_end, max(gaps), len(wrs))
    assert max(gaps) <= spacing, f"{len(rd_cycles)} RDs of partition 5 in {STREAM_SPAN} cycles from cycle " \
        f"{span_start}, a gap of {max(gaps)} cycles against {spacing}, while {count} write misses of ACT-limited " \
        "partition 2 were held"
    assert not wrs, f"WR in cycle {wrs[0].cycle} while every queued write was held"

    # After the ACT window, one ACT and two batches, the second after 2 x WM_HIGH RDs
    turnaround = cycles_of(t.t_rtw) + cycles_of(t.cwl + 8 + t.t_wtr_l)
    bound = ISSUE_CYCLES + cycles_of(t.t_rcd + count * t.t_ccd_l) + 2 * config.wm_high + 2 * turnaround
    earliest, latest = window
    await run_until(env, latest + bound + 1)
    state["stop"] = True
    await stream
    held_wrs = [column_command(env, line, CMD_WR, span_start) for line in held_lines]
    wr_cycles = sorted(wr.cycle for wr in held_wrs if wr is not None)
    cocotb.log.info("WRs of partition 2 in cycles %s, ACT window ends in cycles %d to %d, bound %d", wr_cycles,
                    earliest, latest, latest + bound)
    assert len(wr_cycles) == count, f"{count - len(wr_cycles)} of {count} writes of partition 2 had no WR by " \
        f"cycle {latest + bound}"
    assert wr_cycles[0] >= earliest, f"WR of partition 2 in cycle {wr_cycles[0]}, before its ACT window ends"
    await writes_reach_dram(env, held_lines)


# HELD REQUESTS AND REFRESH


def refresh_leads(env, rank, first, last):
    """REFabs of the rank less tREFI boundaries since t0 between two DRAM clocks: the lowest, and each just before a
    boundary."""
    t = env.config.timing
    t0 = env.device.first_clock
    refs = [command.clock for command in env.device.trace if command.code == CMD_REFAB and command.rank == rank]

    def lead(clock):
        return sum(1 for ref in refs if ref <= clock) - (clock - t0) // t.t_refi

    boundaries = [t0 + index * t.t_refi for index in range((first - t0) // t.t_refi + 1, (last - t0) // t.t_refi + 1)]
    lowest = min([lead(first)] + [lead(boundary) for boundary in boundaries])
    return lowest, [lead(boundary - 1) for boundary in boundaries]


@cocotb.test()
async def test_limits_held_requests_postpone_no_refresh(dut):
    timing = Timing(**REFRESH_TIMING, pullin_max=2)
    config = Config(timing=timing)
    acct = AcctCfg(window_len=8000, act_window=4000, act_cost=255, pre_cost=255)
    limited, capped = 2, 4
    parts = {limited: PartCfg(act_limit=1, reserve=8), capped: PartCfg(ceil_pct=1, reserve=8)}
    env = TopEnv(dut, config, SEED)
    await env.start()
    bracket = await bring_up_bracketed(env, parts, acct)
    await env.cycles(SETTLE_CYCLES)
    rng = random.Random(SEED + 3600)

    def line_of(rank, bg, ba, row):
        return line_addr(config.encode(rank, bg, ba, row, rng.randrange(128)))

    # Partition 2 spends its ACT on rank 0, and partition 4 reaches its ceiling on rank 1
    first = env.read(line_of(0, 0, 0, rng.randrange(1 << config.row_bits)), rid=0x20, part=limited)
    await env.wait([first], limit=500)
    misses = 0
    while not await env.reg_read(capped_cycles_addr(capped)):
        assert misses < 16, f"partition 4 not capped after {misses} row misses"
        read = env.read(line_of(1, misses % 8, misses // 8, rng.randrange(1 << config.row_bits)), rid=0x40,
                        part=capped)
        await env.wait([read], limit=500)
        misses += 1

    # Reads of one closed row each, on rank 0 for partition 2 and on rank 1 for partition 4, and nothing else
    row = rng.randrange(1 << config.row_bits)
    held_limited = [env.read(line_of(0, 3, 2, row), rid=0x21, part=limited) for _ in range(4)]
    held_capped = [env.read(line_of(1, 3, 2, row), rid=0x41, part=capped) for _ in range(4)]
    held = held_limited + held_capped
    await wait_until(env, lambda: all(read.record is not None for read in held), 200, "ARs of the held reads")
    queued = max(read.accept_cycle for read in held)
    act_window = (bracket[0] + acct.act_window, bracket[1] + acct.act_window)
    cocotb.log.info("partition 4 capped after %d row misses, held reads queued by cycle %d", misses, queued)

    # Refreshes owed at the queueing and those pulled in issue tRFC apart, once write recovery and tRP allow
    t = timing
    settle = refresh_delay(t) + (1 + t.postpone_max + t.pullin_max) * cycles_of(t.t_rfc + t.t_rp)
    first_cycle, last_cycle = queued + settle, act_window[0] - ISSUE_CYCLES
    assert last_cycle - first_cycle >= 6 * cycles_of(t.t_refi), \
        f"only cycles {first_cycle} to {last_cycle} left before the ACT window ends"
    await run_until(env, last_cycle + 1)
    assert not any(read.done.is_set() for read in held), "a held read answered within its window"
    holders = ((0, "ACT-limited partition 2"), (1, "capped partition 4"))
    leads = {rank: refresh_leads(env, rank, SLOTS * first_cycle, SLOTS * last_cycle) for rank, _ in holders}
    for rank, what in holders:
        lowest, before = leads[rank]
        cocotb.log.info("rank %d, reads of %s held: refreshes ahead of tREFI %s before each boundary from cycle "
                        "%d to %d, at least %d", rank, what, before, first_cycle, last_cycle, lowest)
    for rank, what in holders:
        lowest, before = leads[rank]
        assert lowest >= 0, f"rank {rank} fell {-lowest} refreshes behind tREFI while only reads of {what} " \
            "were queued there"
        assert all(lead == 1 + t.pullin_max for lead in before), f"rank {rank} was {before} refreshes ahead " \
            f"before each tREFI boundary, PULLIN_MAX {t.pullin_max}, while only reads of {what} were queued there"

    await held_reads_wait_for_window(env, held_limited, act_window, "row misses of ACT-limited partition 2")
    window = (bracket[0] + acct.window_len, bracket[1] + acct.window_len)
    await held_reads_wait_for_window(env, held_capped, window, "reads of capped partition 4", "accounting window")


# HELD PARTITIONS UNDER RANDOM TRAFFIC

# The known issues of review row RV-17 are kept out of this traffic where the stimulus can do it. Each limited
# partition owns its lines and read IDs, and the unlimited partitions share the other lines, so no write of an
# unlimited partition waits on a capped or ACT-limited partition's read of its line or merges into its entry, and no
# read follows a held read in AR order. The unlimited partitions keep the reset ACT_LIMIT of 255, which they can
# reach in a long ACT window, so the watch counts their ACTs from the trace and holds a partition at its limit, and
# the writes behind it on a line, until the window ends.
# Floors stay 0, so no read is urgent and a forced batch that does not yield to urgent reads is never met.

TRAFFIC_CYCLES = 5000
HELD_DEPTH = 2  # requests of each limited partition in flight
GRANT_WAIT = 64  # cycles a request can wait on grants of other requests to its bank
LOW_ACT_LIMIT = 3  # highest ACT_LIMIT of the ACT-limited partitions, taken as reached in every window
LONG_ACT_WINDOW = (2000, 5000)


def column_gap_bound(t):
    """Cycles an unlimited partition's request can wait with no RD or WR at all: the pick, one refresh at its budget
    behind write recovery, one wait on another request's grant, a row miss behind the bank's last command and one
    turn of the data bus."""
    row_miss = cycles_of(max(t.t_ras, t.cwl + 8 + t.t_wr) + t.t_rp + t.t_rcd)
    turn = cycles_of(t.t_rtw) + cycles_of(t.cwl + 8 + t.t_wtr_l)
    return ISSUE_CYCLES + refresh_delay(t) + GRANT_WAIT + row_miss + turn


def unlimited_bound(config, depth):
    """Cycles from handshake to R, or to B and WR: one column gap for each request that can go ahead of it, and the
    column commands of a full hit streak and of the RDs that may go before a write batch."""
    t = config.timing
    streaks = (config.hit_cap + 2 * config.wm_high) * cycles_of(t.t_ccd_l)
    return (depth + 1) * column_gap_bound(t) + streaks + cycles_of(t.cl + 8) + t.phy_rd_lat


def random_setup(rng):
    """SCHED_WM, SCHED_PAGE, refresh mode, the accounting registers and the partitions of one traffic seed."""
    config = Config(timing=Timing(**REFRESH_TIMING), ref_same_bank=rng.random() < 0.5,
                    auto_precharge=rng.random() < 0.25, hit_cap=rng.randint(1, 63), idle_timeout=rng.randint(1, 64))
    config.wm_high = rng.randint(1, 63)
    config.wm_low = rng.randrange(config.wm_high)
    config.min_wr_batch = rng.randint(0, config.wm_high - config.wm_low)
    acct = AcctCfg(window_len=rng.randint(256, 1024), act_window=rng.randint(*LONG_ACT_WINDOW),
                   act_cost=rng.randint(128, 255), pre_cost=rng.randint(128, 255))

    chosen = rng.sample(range(NUM_PART), rng.randint(5, 8))
    limited = chosen[:rng.randint(2, 4)]
    parts = {}
    for part in limited:
        kind = rng.choice(("cap", "act", "both"))
        parts[part] = PartCfg(ceil_pct=rng.randint(1, 8) if kind != "act" else 100,
                              act_limit=rng.randint(1, LOW_ACT_LIMIT) if kind != "cap" else 255,
                              reserve=rng.randint(1, 4))
    for part in chosen[len(limited):]:
        parts[part] = PartCfg(reserve=rng.randint(0, 6))
    depths = {part: rng.randint(1, 6) for part in chosen[len(limited):]}
    return config, acct, parts, limited, depths


def split_footprint(config, rng, limited):
    """Lines over 4 banks of both ranks x 3 rows x 6 columns, a few of them for each limited partition and the rest
    shared by the unlimited ones, so the two kinds meet on banks and rows but never on a line."""
    banks = rng.sample([(rank, bg, ba) for rank in range(2) for bg in range(8) for ba in range(4)], 4)
    rows = rng.sample(range(1 << config.row_bits), 3)
    cols = rng.sample(range(128), 6)
    lines = [config.encode(*bank, row, col) for bank in banks for row in rows for col in cols]
    rng.shuffle(lines)
    own = {}
    for part in limited:
        own[part] = [lines.pop() for _ in range(rng.randint(2, 6))]
    return own, lines


def new_request(env, rng, line, part, tag):
    roll = rng.random()
    if roll < 0.5:
        return env.read(line_addr(line), rid=tag, part=part)
    strb = STRB_ALL if roll < 0.8 else (rng.getrandbits(64) or 1)
    return env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=tag, part=part)


@dataclass
class ActRecord:
    cycle: int
    index: int  # place in HeldWatch.acts
    parts: set  # partitions it is counted for
    served: set = field(default_factory=set)  # partitions whose requests used its row


class HeldWatch:
    """Per-cycle view of the requests of one traffic seed: which wait, which line got its last WR when, and which
    rule broke first."""

    def __init__(self, env, parts, limited, first_window, acct):
        self.env = env
        self.parts = {part: parts.get(part, PartCfg()) for part in range(NUM_PART)}
        self.limited = set(limited)
        self.first_window = first_window
        self.acct = acct
        self.requests = []
        self.last_wr = {}
        self.scanned = len(env.device.trace)
        self.last_column = env.cycle
        self.busy_since = None
        self.longest_gap = 0
        self.worst = {"unlimited": 0, "limited": 0}
        self.traffic_end = None

        # ACT counts
        self.acts = []  # ActRecord of every ACT, in trace order
        self.open_rows = {}  # bank -> ActRecord of its open row
        self.act_start = 0  # first of self.acts inside the current ACT window
        self.window_acts = Counter()
        self.at_limit = set()
        self.limit_reached = {}  # partition -> cycles in which its ACT count reached ACT_LIMIT
        self.followed = {part for part in range(NUM_PART) if self.parts[part].act_limit > LOW_ACT_LIMIT}
        self.unknown_acts = 0
        self.held_unlimited = 0

    def open_parts(self, cycle, accepted_before, match):
        """Partitions of the requests that match, accepted before accepted_before and still open in cycle."""
        parts = set()
        for request in self.requests:
            if request.record is None or request.accept_cycle >= accepted_before:
                continue
            finish = getattr(request, "finish_cycle", None)
            if finish is None:
                finish = self.finished(request)
            if (finish is None or finish >= cycle) and match(request):
                parts.add(request.part)
        return parts

    def settle_act(self, act, parts):
        if act.index >= self.act_start:
            self.window_acts.subtract(act.parts)
            self.window_acts.update(parts)
        act.parts = parts

    def window_floor(self, cycle):
        """Earliest start of the ACT window that holds cycle, over the bracket of the first window's start."""
        lo, hi = self.first_window
        length = self.acct.act_window
        if (cycle - hi) // length != (cycle - lo) // length:
            return cycle - length + 1
        return cycle - (cycle - lo) % length

    def update_limits(self, cycle):
        floor = self.window_floor(cycle)
        while self.act_start < len(self.acts) and self.acts[self.act_start].cycle < floor:
            self.window_acts.subtract(self.acts[self.act_start].parts)
            self.act_start += 1
        at_limit = {part for part, count in self.window_acts.items()
                    if part in self.followed and count >= self.parts[part].act_limit}
        for part in at_limit - self.at_limit:
            self.limit_reached.setdefault(part, []).append(cycle)
        self.at_limit = at_limit

    def scan(self):
        config = self.env.config
        trace = self.env.device.trace
        for command in trace[self.scanned:]:
            bank = (command.rank, command.bg, command.ba)
            if command.code == CMD_ACT:
                # Counted for every partition with an open request to the row until the row closes
                self.close_row(bank)
                row = bank + (command.row,)
                parts = self.open_parts(command.cycle, command.cycle,
                                        lambda request: config.decode(request.addr >> 6)[:4] == row)
                act = ActRecord(command.cycle, len(self.acts), parts or self.followed)
                self.acts.append(act)
                self.window_acts.update(act.parts)
                self.open_rows[bank] = act
            elif command.code in (CMD_RD, CMD_WR):
                line = config.encode(*bank, command.row, command.col >> 4)
                act = self.open_rows.get(bank)
                if act is not None:
                    act.served |= self.open_parts(command.cycle, act.cycle,
                                                  lambda request: request.addr >> 6 == line)
                if command.ap:
                    self.close_row(bank)
                self.last_column = max(self.last_column, command.cycle)
                if command.code == CMD_WR:
                    self.last_wr[line] = command.cycle
            elif command.code == CMD_PRE:
                self.close_row(bank)
            elif command.code in (CMD_PREAB, CMD_PRESB):
                for closed in [key for key in self.open_rows if key[0] == command.rank
                               and (command.code == CMD_PREAB or key[2] == command.ba)]:
                    self.close_row(closed)
        self.scanned = len(trace)

    def close_row(self, bank):
        """The ACT goes to every partition that had a request open when it issued and got a RD or WR from the row.
        The first column command alone is not enough, because another partition's hit can go ahead of the request
        that took the ACT. With no such partition, every followed partition is counted."""
        act = self.open_rows.pop(bank, None)
        if act is None:
            return
        served = act.served & act.parts
        if not served:
            self.unknown_acts += 1
            served = act.parts | self.followed
        self.settle_act(act, served)

    def finished(self, request):
        if not request.done.is_set():
            return None
        if not request.write:
            return request.r_cycle
        wr = self.last_wr.get(request.addr >> 6)
        return wr if wr is not None and wr > request.accept_cycle else None

    def window_end(self, part, cycle):
        """Latest end of the window in which part is held for the rest of it, past cycle."""
        cfg = self.parts[part]
        lengths = []
        if cfg.act_limit <= LOW_ACT_LIMIT:
            lengths.append(self.acct.act_window)
        if cfg.ceil_pct < 100:
            lengths.append(self.acct.window_len)
        return max(self.first_window[1] + ((cycle - self.first_window[0]) // length + 1) * length
                   for length in lengths)

    def limited_deadline(self, request, bound):
        """A limited partition's request is bounded only once its partition stops sending. From the window that then
        holds it, each later window gives its partition at least one ACT, and a partial write can need two, one for
        its fill and one for its WR, because its row is not kept open while the fill returns."""
        if self.traffic_end is None:
            return None
        cfg = self.parts[request.part]
        end = self.window_end(request.part, max(request.accept_cycle, self.traffic_end, self.held_through(request)))
        if cfg.act_limit <= LOW_ACT_LIMIT:
            end += 2 * HELD_DEPTH * self.acct.act_window
        if cfg.ceil_pct < 100:
            end += 2 * HELD_DEPTH * self.acct.window_len
        return end + bound

    @staticmethod
    def held_through(request):
        return getattr(request, "held_through", request.accept_cycle)

    def is_held(self, request, behind):
        """A partition at its ACT limit is held like a limited one, and so is a write that waits on an older
        request of such a partition to its line (review row RV-17)."""
        if request.part in self.at_limit:
            return True
        line = request.addr >> 6
        return request.write and line in behind and behind[line] < request.accept_cycle

    def check(self, bound, gap_bound):
        self.scan()
        cycle = self.env.cycle
        self.update_limits(cycle)

        # Oldest open request of a partition at its ACT limit, per line
        behind = {}
        for request in self.requests:
            if request.part in self.at_limit and request.record is not None \
                    and getattr(request, "finish_cycle", None) is None:
                line = request.addr >> 6
                behind[line] = min(behind.get(line, request.accept_cycle), request.accept_cycle)

        waiting = []
        for request in self.requests:
            if getattr(request, "finish_cycle", None) is not None or request.record is None:
                continue
            finish = self.finished(request)
            kind = "limited" if request.part in self.limited else "unlimited"
            if finish is not None:
                request.finish_cycle = finish
                self.worst[kind] = max(self.worst[kind], finish - self.held_through(request))
                continue
            if self.is_held(request, behind):
                if kind == "unlimited" and not hasattr(request, "held_through"):
                    self.held_unlimited += 1
                request.held_through = cycle
                continue
            if kind == "unlimited":
                waiting.append(request)
                if cycle - self.held_through(request) > bound:
                    self.fail(f"{describe(self.env, request)} not finished {bound} cycles after its handshake or the "
                              f"end of its ACT-limit hold")
            else:
                deadline = self.limited_deadline(request, bound)
                if deadline is not None and cycle > deadline:
                    self.fail(f"{describe(self.env, request)} of a limited partition not finished by cycle {deadline}, "
                              f"traffic ended in cycle {self.traffic_end}")

        if not waiting:
            self.busy_since = None
            return
        if self.busy_since is None:
            self.busy_since = cycle
        gap_start = max(self.busy_since, self.last_column)
        self.longest_gap = max(self.longest_gap, cycle - gap_start)
        if cycle - gap_start > gap_bound:
            oldest = min(waiting, key=lambda request: request.accept_cycle)
            self.fail(f"no RD or WR from cycle {gap_start} to {cycle} while {len(waiting)} requests of unlimited "
                      f"partitions waited, the oldest {describe(self.env, oldest)}")

    def fail(self, message):
        env = self.env
        cycle = env.cycle
        waiting = [describe(env, request) for request in self.requests
                   if request.record is not None and getattr(request, "finish_cycle", None) is None]
        around = [str(command) for command in env.device.trace if command.cycle >= cycle - 300][-24:]
        counts = {part: count for part, count in sorted(self.window_acts.items()) if count}
        raise AssertionError(f"{message}\nwaiting: " + "; ".join(waiting) + f"\nACTs per partition in the ACT window "
                             f"from cycle {self.window_floor(cycle)}: {counts}\nlast commands:\n  "
                             + "\n  ".join(around))


def describe(env, request):
    rank, bg, ba, row, col = env.config.decode(request.addr >> 6)
    kind = "write" if request.write else "read"
    if request.write and request.strb != STRB_ALL:
        kind = "partial write"
    state = "B seen" if request.done.is_set() else "open"
    return (f"{kind} of partition {request.part} id {request.rid:#x} to rank {rank} bg {bg} ba {ba} row {row:#x} "
            f"col {col} taken in cycle {request.accept_cycle} ({state})")


async def held_traffic(env, rng, watch, own, shared, depths, cycles):
    config = env.config
    bound = unlimited_bound(config, sum(depths.values()) + HELD_DEPTH * len(own))
    gap_bound = column_gap_bound(config.timing)
    tags = {part: 0 for part in list(own) + list(depths)}

    def open_count(part):
        return sum(1 for request in watch.requests
                   if request.part == part and getattr(request, "finish_cycle", None) is None)

    def issue(part, line):
        tag = 16 * part + tags[part] % 16
        tags[part] += 1
        watch.requests.append(new_request(env, rng, line, part, tag))

    start = env.cycle
    while env.cycle < start + cycles:
        for part, depth in depths.items():
            if open_count(part) < depth and rng.random() < 0.5:
                issue(part, rng.choice(shared))
        for part, lines in own.items():
            if open_count(part) < HELD_DEPTH and rng.random() < 0.1:
                issue(part, rng.choice(lines))
        await env.cycles(1)
        watch.check(bound, gap_bound)

    # Drain, each request under its own deadline, and none left waiting for its handshake
    watch.traffic_end = env.cycle
    acct = watch.acct
    last = env.cycle + (2 * HELD_DEPTH + 1) * (acct.act_window + acct.window_len) + bound
    while any(getattr(request, "finish_cycle", None) is None for request in watch.requests):
        await env.cycles(1)
        watch.check(bound, gap_bound)
        if env.cycle > last:
            watch.fail(f"requests still open in cycle {env.cycle}")
    return bound, gap_bound


def held_traffic_seeds():
    """In traffic seed 8001 partition 10 reaches ACT_LIMIT 255 and its row misses wait for the ACT window's end, and in
    seed 29000 a read of an ACT-limited partition waits on its own partial write's fill across ACT windows, so the
    default run keeps both. Other values of QDC_SEED give two new seeds each."""
    if SEED == 1:
        return (8000, 8001, 29000)
    return (SEED * 1000 + 7000, SEED * 1000 + 7001)


@cocotb.test()
async def test_limits_held_partitions_random(dut):
    env = None
    for index, seed in enumerate(held_traffic_seeds()):
        rng = random.Random(seed)
        config, acct, parts, limited, depths = random_setup(rng)
        if env is None:
            env = TopEnv(dut, config, SEED)
            await env.start()
        else:
            kept = {line: env.tlm.newest(line) for line, state in env.tlm.lines.items() if state.accepted}
            await env.core_reset()
            env.tlm = Tlm(env.log)
            for line, data in kept.items():
                env.tlm.preload(line, data)
            env.config = config
        first_window = await bring_up_bracketed(env, parts, acct)
        await env.cycles(SETTLE_CYCLES)

        own, shared = split_footprint(config, rng, limited)
        watch = HeldWatch(env, parts, limited, first_window, acct)
        cocotb.log.info("traffic seed %d: HIT_CAP %d, IDLE_TIMEOUT %d, SCHED_WM %d/%d/%d, %s refresh%s, "
                        "WINDOW_LEN %d, ACT window %d, costs %d/%d, limited %s, unlimited depths %s", seed,
                        config.hit_cap, config.idle_timeout, config.wm_high, config.wm_low, config.min_wr_batch,
                        "same-bank" if config.ref_same_bank else "all-bank",
                        ", auto-precharge" if config.auto_precharge else "", acct.window_len, acct.act_window,
                        acct.act_cost, acct.pre_cost, {part: parts[part] for part in limited}, depths)
        try:
            bound, gap_bound = await held_traffic(env, rng, watch, own, shared, depths, TRAFFIC_CYCLES)
        except AssertionError as error:
            raise AssertionError(f"traffic seed {seed} (run {index}): {error}") from None
        await writes_reach_dram(env, [line for line, state in env.tlm.lines.items() if state.accepted])
        cocotb.log.info("traffic seed %d: %d requests, longest wait without RD or WR %d cycles (bound %d), slowest "
                        "unlimited request %d cycles (bound %d), slowest limited request %d cycles", seed,
                        len(watch.requests), watch.longest_gap, gap_bound, watch.worst["unlimited"], bound,
                        watch.worst["limited"])
        cocotb.log.info("traffic seed %d: ACT_LIMIT reached by partitions %s, %d requests of unlimited partitions "
                        "held, %d ACTs whose request was not seen", seed,
                        {part: cycles[:4] for part, cycles in watch.limit_reached.items()}, watch.held_unlimited,
                        watch.unknown_acts)
