import os
import random
from bisect import bisect_left, bisect_right

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from qdc_tb import ecc_ref
from qdc_tb.device_model import (
    CMD_ACT,
    CMD_PRE,
    CMD_RD,
    CMD_RFMAB,
    CMD_RFMSB,
    CMD_WR,
    NUM_BG,
    Timing,
)
from qdc_tb.env import (
    REG_PART_CFG0,
    REG_PART_COMMIT,
    REG_SCHED_PAGE,
    REG_STATUS,
    STATUS_PHY_FATAL,
    Config,
    TopEnv,
    value_of,
)
from qdc_tb.tlm import RESP_OKAY, merge

SEED = int(os.environ.get("QDC_SEED", "1"))

REG_RH_CFG = 0x064
RH_THRESHOLD_RESET = 4096
RH_TABLE_ENTRIES = 16

# Refresh is pushed to the longest tREFI the register holds, so that no REFab lands in a measured stretch. The
# refresh owed at bring-up is let go before the stimulus starts (tRFC is under 100 cycles).
QUIET_REFI = 65535
REFRESH_SETTLE_CYCLES = 200

# Cycles from a request's handshake through the front end, the queues, S1a, S1b, S2 and S3 to its command, and from
# the burst through the decoder and the return buffer to the R beat. Both figures are generous upper bounds.
REQUEST_PIPELINE_CYCLES = 12
RETURN_PIPELINE_CYCLES = 12


def line_addr(line):
    return line << 6


def clocks_to_cycles(clocks):
    return -(-clocks // 8)


async def start(dut, config, enable=True):
    env = TopEnv(dut, config, SEED)
    await env.start()
    await env.bring_up(enable)
    return env


async def wait_until(env, predicate, limit, what):
    """Waits for predicate() under a cycle watchdog."""
    for _ in range(limit):
        if predicate():
            return
        await env.cycles(1)
    raise AssertionError(f"{what} not seen within {limit} cycles (cycle {env.cycle})")


async def apb_write_answer(env, addr, data, limit=2000):
    """One APB write that returns PSLVERR instead of raising. Sampled at the falling edge, as the APB master does."""
    dut = env.dut
    await FallingEdge(dut.pclk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 1
    dut.s_apb_paddr.value = addr
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = 0xF
    await RisingEdge(dut.pclk)
    dut.s_apb_penable.value = 1
    for _ in range(limit):
        await FallingEdge(dut.pclk)
        if value_of(dut.s_apb_pready):
            pslverr = value_of(dut.s_apb_pslverr)
            break
    else:
        raise AssertionError(f"APB write to {addr:#x} got no PREADY in {limit} cycles")
    await RisingEdge(dut.pclk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_pstrb.value = 0
    return pslverr


# TRACE HELPERS


def bank_of(command):
    return (command.rank, command.bg, command.ba)


def is_column(command):
    return command.code in (CMD_RD, CMD_WR)


def commands_to(env, bank, first_cycle=0):
    return [c for c in env.device.trace if c.cycle >= first_cycle and bank_of(c) == bank]


def location(config, line):
    rank, bg, ba, row, col = config.decode(line)
    return (rank, bg, ba), row, col << 4


def columns_at(env, config, line, code, first_cycle=0):
    bank, row, col = location(config, line)
    return [
        c
        for c in env.device.trace
        if c.cycle >= first_cycle and c.code == code and bank_of(c) == bank and c.row == row and c.col == col
    ]


class ReadStream:
    """Background reads of one partition that keep a fixed number waiting at the mesh."""

    def __init__(self, env, lines, part, depth=8, rid_base=0x80):
        self.env = env
        self.lines = lines
        self.part = part
        self.depth = depth
        self.rid_base = rid_base
        self.running = True
        self.requests = []

    async def run(self):
        env = self.env
        index = 0
        while self.running:
            waiting = sum(1 for request in env.pending_ar if request.part == self.part)
            while waiting < self.depth:
                line = self.lines[index % len(self.lines)]
                self.requests.append(env.read(line_addr(line), rid=self.rid_base + index % 32, part=self.part))
                index += 1
                waiting += 1
            await RisingEdge(env.dut.clk)


# HIT-STREAK CAP


async def hit_streak_run(dut, hot_floor):
    hit_cap = 6
    config = Config(timing=Timing(t_refi=QUIET_REFI), hit_cap=hit_cap)
    env = await start(dut, config, enable=False)
    if hot_floor:
        # Partition 1 is urgent throughout, so it stays ahead of partition 2 and only the cap lets the PRE go
        await env.reg_write(REG_PART_CFG0 + 4, 1 | hot_floor << 4 | 100 << 11 | 255 << 24)
        await env.reg_write(REG_PART_COMMIT, 1)
    await env.enable()
    await env.cycles(REFRESH_SETTLE_CYCLES)
    t = config.timing
    bank = (0, 2, 1)
    hot_row, other_row = 0x10, 0x20
    older_count, younger_count = 8, 50

    # Partition 1 streams hits to one row, one column each, so every RD names its request
    def hit(col):
        return env.read(line_addr(config.encode(*bank, hot_row, col)), rid=col % 16, part=1)

    hits = [hit(col) for col in range(older_count)]
    waiting = env.read(line_addr(config.encode(*bank, other_row, 0)), rid=0x40, part=2)
    hits += [hit(col) for col in range(older_count, older_count + younger_count)]
    await wait_until(env, lambda: waiting.record is not None, 200, "AR of the waiting read")
    arrived = waiting.record.cycle
    by_col = dict(enumerate(hits))

    # Bound on the waiting read. Every older hit and HIT_CAP younger ones at tCCD_L, then tRTP to the PRE, tRP,
    # tRCD, CL and the burst, PHY_RD_LAT, and the request and return pipelines.
    clocks = (older_count + hit_cap) * t.t_ccd_l + t.t_rtp + t.t_rp + t.t_rcd + t.cl + 8
    bound = clocks_to_cycles(clocks) + t.phy_rd_lat + REQUEST_PIPELINE_CYCLES + RETURN_PIPELINE_CYCLES
    await env.wait([waiting], limit=bound + 400)
    latency = waiting.r_cycle - arrived
    await env.wait(hits, limit=2000)
    await env.drain()

    # Younger hits in each opening of the hot row, from the waiting read's arrival to the ACT of its own row
    openings = []
    older_hits = 0
    for command in commands_to(env, bank, arrived):
        if command.code == CMD_ACT:
            if command.row != hot_row:
                break
            openings.append([])
        elif is_column(command) and command.row == hot_row:
            if not openings:
                openings.append([])
            if by_col[command.col >> 4].record.cycle > arrived:
                openings[-1].append(command)
            else:
                older_hits += 1
    cocotb.log.info(
        "waiting read arrived in cycle %d, %d older hits, younger hits per opening %s, latency %d cycles (bound %d)",
        arrived,
        older_hits,
        [len(opening) for opening in openings],
        latency,
        bound,
    )
    for command in commands_to(env, bank, arrived)[:40]:
        cocotb.log.info("bank command %s", command)
    for opening in openings:
        assert len(opening) <= hit_cap, (
            f"{len(opening)} column commands to the open row for requests younger than the waiting read, from "
            f"{opening[0]}, HIT_CAP {hit_cap}"
        )

    # Row of the first ACT after the arrival, and hot-row column commands after it
    commands = commands_to(env, bank, arrived)
    acts = [index for index, command in enumerate(commands) if command.code == CMD_ACT]
    first_act_row = commands[acts[0]].row if acts else None
    hot_after = sum(
        1 for command in commands[acts[0] :] if is_column(command) and command.row == hot_row
    ) if acts else 0
    return latency, bound, sum(len(opening) for opening in openings), first_act_row, hot_after


@cocotb.test()
async def test_hit_streak_cap(dut):
    latency, bound, _, _, _ = await hit_streak_run(dut, hot_floor=0)
    assert latency <= bound, f"waiting read took {latency} cycles, bound {bound}"


@cocotb.test()
async def test_hit_streak_cap_urgent(dut):
    # The cap lets the waiting read's PRE pass the urgent partition's hits, and the row-miss grant keeps the bank's
    # next ACT for that read, so the urgent partition reopens its row only after the read's own row.
    latency, bound, _, first_act_row, hot_after = await hit_streak_run(dut, hot_floor=100)
    assert first_act_row == 0x20, f"first ACT after the waiting read opened row {first_act_row!r}, not its row 0x20"
    assert hot_after > 0, "no hit of the urgent partition was left after the waiting read's ACT, so the cap was never reached"
    assert latency <= bound, f"waiting read took {latency} cycles, bound {bound}"


# FORCED WRITE MODE


async def forced_write_case(env, rng, line, stream, squeeze):
    """A partial write, a second partial write to the line once the first's WR is under way, then a read of it."""
    config = env.config
    t = config.timing
    first_strb = 0x0000_FFFF_0000_00FF
    second_strb = 0x00FF_0000_FFFF_FF00
    base = env.tlm.newest(line)
    first_data = rng.randbytes(64)
    second_data = rng.randbytes(64)
    expected = merge(merge(base, first_data, first_strb), second_data, second_strb)
    wrs_before = len(columns_at(env, config, line, CMD_WR))
    start_cycle = env.cycle

    first = env.write(line_addr(line), first_data, strb=first_strb, wid=0x31, part=3)
    if squeeze is not None:
        # Pull phy_ready low for five cycles about when the WR is picked (ten cycles after the fill's return when
        # nothing else runs). A WR picked then is dropped by S2, and the read stream turns the scheduler to reads,
        # so the entry stays locked with its WR unsent.
        await wait_until(
            env, lambda: columns_at(env, config, line, CMD_RD, start_cycle), 400, "fill RD of the first write"
        )
        fill = columns_at(env, config, line, CMD_RD, start_cycle)[0]
        due = fill.cycle + (fill.slot + t.cl) // 8 + t.phy_rd_lat
        env.phy_ready_low.update(range(due + squeeze, due + squeeze + 5))
        await wait_until(env, lambda: env.cycle >= due + squeeze, 100, "fill return")
        stream_task = cocotb.start_soon(stream.run())
        await env.cycles(2)
    else:
        await wait_until(
            env,
            lambda: len(columns_at(env, config, line, CMD_WR)) > wrs_before,
            600,
            "WR of the first write",
        )
        stream_task = cocotb.start_soon(stream.run())

    # The second write arrives while the first write's entry is locked, and the read right behind it
    second = env.write(line_addr(line), second_data, strb=second_strb, wid=0x32, part=3, raw=True)
    env._present_write(env.pending_aw.pop())
    await wait_until(env, lambda: hasattr(second, "accept_cycle"), 100, "handshake of the second write")
    read = env.read(line_addr(line), rid=0x33, part=3, raw=True)
    env._present_read(env.pending_ar.pop())
    await wait_until(env, lambda: read.record is not None, 200, "AR of the dependent read")

    # Bound on the dependent read. A read turnaround (tRTW), the first write's WR, write-to-read (CWL + 8 +
    # tWTR_L), the second write's fill RD with CL, the burst and PHY_RD_LAT, the merge and the forward, plus the
    # request and return pipelines twice for the WR and the fill. The read stream keeps going for far longer.
    clocks = t.t_rtw + t.cwl + 8 + t.t_wtr_l + t.cl + 8
    bound = clocks_to_cycles(clocks) + t.phy_rd_lat + 2 * (REQUEST_PIPELINE_CYCLES + RETURN_PIPELINE_CYCLES)
    await env.wait([first, second, read], limit=bound + 600)
    latency = read.r_cycle - read.record.cycle
    stream.running = False
    await stream_task
    await env.drain()

    bank, row, col = location(config, line)
    for command in commands_to(env, bank, start_cycle):
        if command.row == row and command.col == col:
            cocotb.log.info("line command %s", command)
    cocotb.log.info(
        "first write accepted in cycle %d, second in cycle %d, read in cycle %d",
        first.accept_cycle,
        second.accept_cycle,
        read.record.cycle,
    )
    wrs = columns_at(env, config, line, CMD_WR, start_cycle)
    unsent_predecessor = len(wrs) >= 2 and wrs[0].cycle > second.accept_cycle
    cocotb.log.info(
        "phy_ready squeeze %s: dependent read latency %d cycles (bound %d), %d WRs to the line, first WR after the "
        "second write's handshake: %s",
        squeeze,
        latency,
        bound,
        len(wrs),
        unsent_predecessor,
    )
    assert read.responses == [RESP_OKAY]
    if read.record.cycle > second.b_cycle:
        assert read.data == expected, "dependent read did not return both partial writes merged"
    assert latency <= bound, f"dependent read took {latency} cycles under read traffic, bound {bound}"

    # Both writes reach the DRAM once the read stream stops
    await env.cycles(300)
    key = config.decode(line)
    assert env.device.stored_burst(key) == ecc_ref.encode_line(expected), "line in the DRAM lacks a partial write"
    return unsent_predecessor


@cocotb.test()
async def test_forced_write_mode(dut):
    # CWL at its top value stretches the time from a WR to the read of its data, so the second write finds the
    # first write's entry still locked
    config = Config(timing=Timing(cwl=72, t_refi=QUIET_REFI))
    env = await start(dut, config)
    await env.cycles(REFRESH_SETTLE_CYCLES)
    rng = random.Random(SEED + 200)
    stream_lines = [config.encode(1, rng.randrange(8), rng.randrange(4), rng.randrange(64), rng.randrange(128))
                    for _ in range(256)]

    # The first case sends the second write once the first's WR is seen. The others sweep a short phy_ready drop
    # over the cycles in which the first write's WR can be picked.
    exercised = 0
    for index, squeeze in enumerate((None, 5, 6, 7, 8, 9)):
        line = config.encode(0, 3, 2, 0x40 + index, 5)
        base = rng.randbytes(64)
        await env.wait([env.write(line_addr(line), base, wid=0x30)])
        await env.cycles(200)
        stream = ReadStream(env, stream_lines, part=0)
        exercised += await forced_write_case(env, rng, line, stream, squeeze)
    cocotb.log.info("%d cases had the first write's WR still unsent when the second write arrived", exercised)


# PAGE POLICY

# The PRE may not come before IDLE_TIMEOUT cycles have passed. It may come up to 6 cycles later: one for the idle
# counter's register, S1a, S1b, S2 and S3, and one more when the PRE's slot passes slot 7 of its first cycle.
IDLE_SLACK_CYCLES = 6


def idle_precharge_gap(env, bank, last_column):
    after = [c for c in commands_to(env, bank, last_column.cycle) if c.clock > last_column.clock]
    assert after, f"bank {bank} not precharged after {last_column}"
    closing = after[0]
    assert closing.code == CMD_PRE, f"first command to bank {bank} after {last_column} is {closing}"
    return closing.cycle - last_column.cycle


@cocotb.test()
async def test_open_page_idle_timeout(dut):
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    env = await start(dut, config)
    await env.cycles(REFRESH_SETTLE_CYCLES)

    for timeout, bank, row in ((24, (0, 4, 3), 0x33), (60, (1, 6, 0), 0x1234)):
        await env.reg_write(REG_SCHED_PAGE, config.hit_cap | timeout << 8)
        mark = env.cycle

        # Lone read: the PRE follows its RD after IDLE_TIMEOUT cycles
        lone = env.read(line_addr(config.encode(*bank, row, 3)), rid=1)
        await env.wait([lone], limit=200)
        await env.cycles(timeout + 40)
        rd = [c for c in commands_to(env, bank, mark) if c.code == CMD_RD][0]
        gap = idle_precharge_gap(env, bank, rd)
        cocotb.log.info("IDLE_TIMEOUT %d: PRE %d cycles after the lone RD", timeout, gap)
        assert timeout <= gap <= timeout + IDLE_SLACK_CYCLES, f"PRE {gap} cycles after the RD, IDLE_TIMEOUT {timeout}"

        # A second hit half way through restarts the count
        mark = env.cycle
        first = env.read(line_addr(config.encode(*bank, row, 4)), rid=1)
        await wait_until(env, lambda: [c for c in commands_to(env, bank, mark) if c.code == CMD_RD], 200, "first RD")
        await env.cycles(timeout // 2)
        second = env.read(line_addr(config.encode(*bank, row, 5)), rid=1)
        await env.wait([first, second], limit=200)
        await env.cycles(timeout + 40)
        commands = commands_to(env, bank, mark)
        reads = [c for c in commands if c.code == CMD_RD]
        assert len(reads) == 2, f"two reads gave {[str(c) for c in commands]}"
        closed = [c for c in commands if c.code == CMD_PRE and c.clock < reads[1].clock]
        assert not closed, f"row closed between two hits {reads[1].cycle - reads[0].cycle} cycles apart: {closed[0]}"
        gap = idle_precharge_gap(env, bank, reads[1])
        cocotb.log.info("IDLE_TIMEOUT %d: PRE %d cycles after the second RD", timeout, gap)
        assert timeout <= gap <= timeout + IDLE_SLACK_CYCLES, f"PRE {gap} cycles after the second RD"
    await env.drain()


@cocotb.test()
async def test_auto_precharge(dut):
    config = Config(timing=Timing(t_refi=QUIET_REFI), auto_precharge=True)
    env = await start(dut, config)
    await env.cycles(REFRESH_SETTLE_CYCLES)
    rng = random.Random(SEED + 300)
    bank = (1, 5, 2)

    # A lone read carries auto-precharge, and no PRE follows it
    data = rng.randbytes(64)
    line = config.encode(*bank, 0x77, 9)
    await env.wait([env.write(line_addr(line), data, wid=2)], limit=200)
    await env.cycles(100)
    mark = env.cycle
    lone = env.read(line_addr(line), rid=3)
    await env.wait([lone], limit=200)
    assert lone.data == data
    await env.cycles(60)
    commands = commands_to(env, bank, mark)
    rds = [c for c in commands if c.code == CMD_RD]
    assert len(rds) == 1 and rds[0].ap == 1, f"lone read not sent with auto-precharge: {[str(c) for c in rds]}"
    assert not [c for c in commands if c.code == CMD_PRE], "explicit PRE after a read with auto-precharge"

    # Two reads of one row, presented back to back: only the last carries auto-precharge
    mark = env.cycle
    pair = [env.read(line_addr(config.encode(*bank, 0x78, col)), rid=4) for col in (10, 11)]
    await env.wait(pair, limit=300)
    await env.cycles(60)
    commands = commands_to(env, bank, mark)
    rds = [c for c in commands if c.code == CMD_RD]
    acts = [c for c in commands if c.code == CMD_ACT]
    cocotb.log.info("pair: %s", [str(c) for c in commands])
    assert len(rds) == 2 and len(acts) == 1, f"two reads of one row: {[str(c) for c in commands]}"
    assert not (rds[0].ap and rds[1].ap), "both reads of one row carried auto-precharge"
    assert rds[1].ap == 1, "last read of the row, with no other request queued, lacks auto-precharge"

    # A write alone carries it too, and the next ACT of the bank meets tRP after the automatic precharge
    mark = env.cycle
    write = env.write(line_addr(config.encode(*bank, 0x79, 1)), rng.randbytes(64), wid=5)
    await env.wait([write], limit=200)
    await env.cycles(100)
    follow = env.read(line_addr(config.encode(*bank, 0x7A, 1)), rid=6)
    await env.wait([follow], limit=300)
    wrs = [c for c in commands_to(env, bank, mark) if c.code == CMD_WR]
    assert len(wrs) == 1 and wrs[0].ap == 1, f"lone write not sent with auto-precharge: {[str(c) for c in wrs]}"
    await env.drain()


# WRITE BATCHES


def write_batches(env, first_cycle):
    """Runs of WRs on the column lane with no RD between them, as lists of commands."""
    batches = []
    current = []
    for command in env.device.trace:
        if command.cycle < first_cycle or not is_column(command):
            continue
        if command.code == CMD_WR:
            current.append(command)
        elif current:
            batches.append(current)
            current = []
    if current:
        batches.append(current)
    return batches


class Occupancy:
    """Writes queued and reads waiting for their RD, as the testbench sees them from the handshakes and the trace."""

    # A request shows to the scheduler at most this many cycles after its handshake, and a batch decision is taken
    # at most this many cycles before its first WR
    VISIBLE_CYCLES = 4
    DECISION_CYCLES = 4

    def __init__(self, env, writes, reads, first_cycle):
        trace = [c for c in env.device.trace if c.cycle >= first_cycle]
        self.write_accepts = sorted(request.accept_cycle for request in writes if hasattr(request, "accept_cycle"))
        self.read_accepts = sorted(request.record.cycle for request in reads if request.record is not None)
        self.wr_cycles = sorted(c.cycle for c in trace if c.code == CMD_WR)
        self.rd_cycles = sorted(c.cycle for c in trace if c.code == CMD_RD)

    def writes_at_most(self, cycle):
        """Upper bound on the queued writes the scheduler can count in this cycle."""
        return bisect_right(self.write_accepts, cycle) - bisect_left(self.wr_cycles, cycle)

    def writes_at_least(self, cycle):
        return bisect_right(self.write_accepts, cycle - self.VISIBLE_CYCLES) - bisect_right(self.wr_cycles, cycle)

    def reads_waiting_at_least(self, cycle):
        seen = cycle - self.VISIBLE_CYCLES - self.DECISION_CYCLES
        return bisect_right(self.read_accepts, seen) - bisect_left(self.rd_cycles, cycle)


def mixed_rows_traffic(env, rng, config, part_read, part_write, total, banks, depths=None):
    """2:1 reads and full writes. Reads sweep columns 0 to 63 and writes 64 to 127 of rows the reads keep open.

    Without depths the two share one limit of 12 requests waiting at the mesh. With depths (reads, writes) each
    channel keeps its own number waiting, so reads never stall at the mesh behind writes the write side holds back.
    """
    reads, writes = [], []
    read_lines = [config.encode(0, bg, ba, 0x5, col) for col in range(64) for ba in banks for bg in range(NUM_BG)]
    write_lines = [config.encode(0, bg, ba, 0x5, col) for col in range(64, 128) for ba in banks for bg in range(NUM_BG)]
    rng.shuffle(write_lines)

    def add_read():
        line = read_lines[len(reads) % len(read_lines)]
        reads.append(env.read(line_addr(line), rid=rng.randrange(16), part=part_read))

    def add_write():
        line = write_lines[len(writes) % len(write_lines)]
        writes.append(env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(16), part=part_write))

    async def run():
        if depths is None:
            index = 0
            while index < total:
                while len(env.pending_ar) + len(env.pending_aw) < 12 and index < total:
                    (add_write if index % 3 == 2 else add_read)()
                    index += 1
                await env.cycles(1)
            return
        read_total, write_total = total - total // 3, total // 3
        while len(reads) < read_total or len(writes) < write_total:
            while len(env.pending_ar) < depths[0] and len(reads) < read_total:
                add_read()
            while len(env.pending_aw) < depths[1] and len(writes) < write_total:
                add_write()
            await env.cycles(1)

    return reads, writes, run


async def batching_run(dut, floor_pct, depths=None):
    wm_high, wm_low, min_batch = 20, 8, 4
    config = Config(
        timing=Timing(t_refi=QUIET_REFI), wm_high=wm_high, wm_low=wm_low, min_wr_batch=min_batch, idle_timeout=255
    )
    env = await start(dut, config, enable=False)
    if floor_pct:
        # Partition 0 reads with a floor it can never reach, so it is urgent whenever it has a read waiting
        await env.reg_write(REG_PART_CFG0, 1 | floor_pct << 4 | 100 << 11 | 255 << 24)
        await env.reg_write(REG_PART_COMMIT, 1)
    await env.enable()
    await env.cycles(REFRESH_SETTLE_CYCLES)
    rng = random.Random(SEED + 400 + floor_pct)
    first_cycle = env.cycle
    reads, writes, run = mixed_rows_traffic(env, rng, config, 0, 1, 1800, banks=(0, 1), depths=depths)
    await run()
    await env.drain(limit=3000)

    batches = write_batches(env, first_cycle)
    occupancy = Occupancy(env, writes, reads, first_cycle)
    lengths = [len(batch) for batch in batches]
    cocotb.log.info("WRs per batch: %s", lengths)
    for batch in batches[:8]:
        cocotb.log.info(
            "batch at cycles %s, writes queued %d to %d at its start, %d to %d at its end",
            [c.cycle for c in batch],
            occupancy.writes_at_least(batch[0].cycle),
            occupancy.writes_at_most(batch[0].cycle),
            occupancy.writes_at_least(batch[-1].cycle),
            occupancy.writes_at_most(batch[-1].cycle),
        )
    assert len(batches) >= 5, f"only {len(batches)} write batches in the run"
    return env, config, batches, occupancy


@cocotb.test()
async def test_write_batches(dut):
    env, config, batches, occupancy = await batching_run(dut, floor_pct=0)
    wm_high, wm_low = config.wm_high, config.wm_low
    longest = wm_high - wm_low
    problems = []
    for batch in batches[:-1]:
        first, last = batch[0], batch[-1]

        # Start: writes at WM_HIGH, or no read waiting to be served
        if occupancy.writes_at_most(first.cycle) < wm_high and occupancy.reads_waiting_at_least(first.cycle) > 0:
            problems.append(
                f"batch from cycle {first.cycle} started with at most {occupancy.writes_at_most(first.cycle)} "
                f"writes queued and reads waiting"
            )

        # Length: a run past WM_HIGH - WM_LOW WRs is only a second batch started at WM_HIGH
        if len(batch) > longest:
            turn = batch[longest]
            if occupancy.writes_at_most(turn.cycle) < wm_high:
                problems.append(
                    f"batch from cycle {first.cycle} has {len(batch)} WRs, over {longest}, with at most "
                    f"{occupancy.writes_at_most(turn.cycle)} writes queued"
                )

        # End: at WM_LOW or after WM_HIGH - WM_LOW WRs. Every write is a row hit, so a write can always be picked.
        if len(batch) % longest and occupancy.writes_at_least(last.cycle) > wm_low + 2:
            problems.append(
                f"batch from cycle {first.cycle} ended after {len(batch)} WRs with at least "
                f"{occupancy.writes_at_least(last.cycle)} writes queued, WM_LOW {wm_low}"
            )
    assert not problems, "; ".join(problems[:6])


@cocotb.test()
async def test_min_write_batch(dut):
    # Reads and writes wait at the mesh on their own, so partition 0 keeps urgent reads queued while batches run
    env, config, batches, occupancy = await batching_run(dut, floor_pct=100, depths=(8, 8))
    min_batch, wm_low = config.min_wr_batch, config.wm_low
    problems = []
    counted = 0
    for batch in batches[:-1]:
        first, last = batch[0], batch[-1]

        # The end falls due at the first WR, from the MIN_WR_BATCH-th on, at which an urgent read is seen waiting.
        # Up to two more WRs are already picked when the end is seen. A batch that runs with no read waiting may
        # go on to WM_LOW.
        due = next((index for index in range(min_batch - 1, len(batch))
                    if occupancy.reads_waiting_at_least(batch[index].cycle) > 0), None)
        if due is not None:
            counted += 1
            if len(batch) > due + 3:
                problems.append(f"batch from cycle {first.cycle} has {len(batch)} WRs, an urgent read waiting from "
                                f"WR {due + 1}, MIN_WR_BATCH {min_batch}")
        if len(batch) < min_batch and occupancy.writes_at_least(last.cycle) > wm_low + 2:
            problems.append(f"batch from cycle {first.cycle} ended after {len(batch)} WRs, under MIN_WR_BATCH")
    cocotb.log.info("%d of %d batches had an urgent read waiting once MIN_WR_BATCH WRs had gone", counted,
                    len(batches))
    assert counted >= 5, f"only {counted} batches met an urgent read, so the rule was hardly exercised"
    assert not problems, "; ".join(problems[:6])


# ROW HAMMER


class SpaceSaving:
    """Per-bank space-saving table of the specification, fed from the trace."""

    def __init__(self):
        self.tables = {}

    def activate(self, bank, row):
        table = self.tables.setdefault(bank, [[0, 0] for _ in range(RH_TABLE_ENTRIES)])
        for entry in table:
            if entry[1] and entry[0] == row:
                entry[1] += 1
                return entry[1]
        victim = min(range(RH_TABLE_ENTRIES), key=lambda index: (table[index][1], index))
        table[victim][0] = row
        table[victim][1] += 1
        return table[victim][1]

    def clear(self, bank):
        self.tables.pop(bank, None)


def mitigated_banks(command):
    if command.code == CMD_RFMAB:
        return [(command.rank, bg, ba) for bg in range(NUM_BG) for ba in range(4)]
    if command.code == CMD_RFMSB:
        return [(command.rank, bg, command.ba) for bg in range(NUM_BG)]
    return []


@cocotb.test()
async def test_rh_threshold_two(dut):
    threshold = 2
    config = Config(timing=Timing(t_rcd=48, t_refi=QUIET_REFI), auto_precharge=True)
    env = await start(dut, config, enable=False)

    # RH_CFG range and lock. A wrong answer is noted and the run goes on to the traffic.
    problems = []

    async def refused_write(value, when):
        before = await env.reg_read(REG_RH_CFG)
        pslverr = await apb_write_answer(env, REG_RH_CFG, value)
        after = await env.reg_read(REG_RH_CFG)
        if not pslverr or after != before:
            problems.append(f"RH_CFG write of {value} {when}: PSLVERR {pslverr}, RH_CFG {before} then {after}")
            cocotb.log.warning(problems[-1])

    assert await env.reg_read(REG_RH_CFG) == RH_THRESHOLD_RESET
    for value in (0, 1):
        await refused_write(value, "with CTRL.ENABLE low")
    await env.reg_write(REG_RH_CFG, threshold)
    assert await env.reg_read(REG_RH_CFG) == threshold
    await env.enable()
    await refused_write(threshold + 1, "with CTRL.ENABLE set")
    await refused_write(1, "with CTRL.ENABLE set")
    if await env.reg_read(REG_RH_CFG) != threshold:
        # The lock did not hold, so the same path puts the threshold back
        await apb_write_answer(env, REG_RH_CFG, threshold)
        assert await env.reg_read(REG_RH_CFG) == threshold
    await env.cycles(REFRESH_SETTLE_CYCLES)

    # Reads of one row, one at a time, so that each opens the row again. Bound per read: tRAS, tRP and an RFMsb
    # with tRFCsb behind a pending bank, then tRP, tRCD, CL, the burst and the pipelines.
    t = config.timing
    clocks = t.t_ras + t.t_rp + t.t_rfcsb + t.t_rp + t.t_rcd + t.cl + 8
    bound = clocks_to_cycles(clocks) + t.phy_rd_lat + REQUEST_PIPELINE_CYCLES + RETURN_PIPELINE_CYCLES
    rng = random.Random(SEED + 500)
    bank = (0, 1, 2)
    line = config.encode(*bank, 0x99, 7)
    data = rng.randbytes(64)
    mark = env.cycle

    async def log_bank_commands():
        # Logged as they issue, because a bound checker stops the simulation at once
        seen = len(env.device.trace)
        while True:
            await RisingEdge(dut.clk)
            for command in env.device.trace[seen:]:
                if bank_of(command)[0] == bank[0] and (bank_of(command) == bank or command.code > CMD_PRE):
                    cocotb.log.info("command %s", command)
            seen = len(env.device.trace)

    logger = cocotb.start_soon(log_bank_commands())
    await env.wait([env.write(line_addr(line), data, wid=1)], limit=bound)
    latencies = []
    for index in range(10):
        read = env.read(line_addr(line), rid=2)
        await env.wait([read], limit=bound)
        latencies.append(read.r_cycle - read.record.cycle)
        assert read.data == data
    await env.cycles(100)
    logger.cancel()
    cocotb.log.info("read latencies %s, bound %d", latencies, bound)

    # Replay the trace through the table: no ACT or column command to a pending bank from the sixth cycle after
    # the ACT that made it pending, and no row over the threshold between mitigations
    table = SpaceSaving()
    pending = {}
    true_counts = {}
    acts = 0
    mitigations = 0
    for command in env.device.trace:
        if command.cycle < mark:
            continue
        for covered in mitigated_banks(command):
            table.clear(covered)
            pending.pop(covered, None)
            true_counts = {key: count for key, count in true_counts.items() if key[0] != covered}
        if mitigated_banks(command):
            mitigations += 1
        target = bank_of(command)
        if command.code == CMD_ACT or is_column(command):
            since = pending.get(target)
            assert since is None or command.cycle < since + 6, f"{command} to a bank RFM-pending since cycle {since}"
        if command.code == CMD_ACT:
            acts += 1
            key = (target, command.row)
            true_counts[key] = true_counts.get(key, 0) + 1
            assert true_counts[key] <= threshold, f"{command}: {true_counts[key]} ACTs of the row without mitigation"
            if table.activate(target, command.row) == threshold and target not in pending:
                pending[target] = command.cycle
    cocotb.log.info("%d ACTs and %d mitigations", acts, mitigations)
    assert mitigations >= 4, f"only {mitigations} RFMs for {acts} ACTs at RH_THRESHOLD {threshold}"
    assert not problems, "; ".join(problems)


# CORE RESET


async def short_core_reset(env):
    """rst_ni low for one cycle. The PHY keeps the read bursts already due, as a real PHY would."""
    due = [list(entry) for entry in env.device.pending_reads]
    env.in_reset = True
    env.axi_may_accept = False
    await FallingEdge(env.dut.clk)
    env.dut.rst_ni.value = 0
    await RisingEdge(env.dut.clk)
    env._drop_host_state()
    env.device.pending_reads.extend(due)
    await FallingEdge(env.dut.clk)
    env.dut.rst_ni.value = 1
    env.in_reset = False
    return due


@cocotb.test()
async def test_short_core_reset(dut):
    config = Config()
    env = await start(dut, config)
    rng = random.Random(SEED + 600)
    line = config.encode(1, 3, 0, 0x222, 17)
    data = rng.randbytes(64)
    await env.wait([env.write(line_addr(line), data, wid=1)], limit=300)
    await env.cycles(300)
    assert env.device.stored_burst(config.decode(line)) == ecc_ref.encode_line(data)

    # One read in flight, and the reset three cycles after its RD, so its burst comes back after the reset
    mark = env.cycle
    env.read(line_addr(line), rid=2)
    await wait_until(env, lambda: columns_at(env, config, line, CMD_RD, mark), 200, "RD of the read")
    rd = columns_at(env, config, line, CMD_RD, mark)[0]
    await wait_until(env, lambda: env.cycle >= rd.cycle + 3, 10, "three cycles after the RD")
    due = await short_core_reset(env)
    assert due, "the read's burst was not in flight at the reset"
    cocotb.log.info("RD in cycle %d, reset in cycle %d, burst due in cycle %d", rd.cycle, env.cycle, due[0][0])
    await env.cycles(40)
    assert not env.device.pending_reads, "the PHY model did not return the burst"

    # Bring-up again
    assert value_of(dut.s_axi_arready) == 0
    status = await env.reg_read(REG_STATUS)
    cocotb.log.info("STATUS %#x after the burst of the lost read came back", status)
    assert not status & STATUS_PHY_FATAL, f"STATUS {status:#x}: the burst of a read lost in the reset was fatal"
    await env.bring_up(enable=False)
    try:
        await env.enable(init_limit=2000)
    except AssertionError as error:
        status = await env.reg_read(REG_STATUS)
        raise AssertionError(f"{error}, STATUS {status:#x}") from None
    status = await env.reg_read(REG_STATUS)
    assert not status & STATUS_PHY_FATAL, f"STATUS {status:#x}: PHY_FATAL set by a burst of a read lost in the reset"
    read = env.read(line_addr(line), rid=2)
    await env.wait([read], limit=300)
    assert read.responses == [RESP_OKAY], f"read after the reset answered {read.responses}"
    assert read.data == data
    await env.drain()
