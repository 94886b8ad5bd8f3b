import os
import random

import cocotb

from qdc_tb import ecc_ref
from qdc_tb.device_model import (
    CMD_PREAB,
    CMD_PRESB,
    CMD_RD,
    CMD_REFAB,
    CMD_REFSB,
    CMD_RFMAB,
    CMD_RFMSB,
    CMD_WR,
    NUM_BA,
    SLOTS,
    Timing,
)
from qdc_tb.env import Config
from qdc_tb.obs_model import REG_SCRUB_CTRL, REG_SCRUB_INTERVAL, REG_SCRUB_POS, SCRUB_ENABLE, apb_read, flip_stored, \
    start_env
from qdc_tb.part_model import PartCfg
from qdc_tb.tlm import STRB_ALL

SEED = int(os.environ.get("QDC_SEED", "1"))

WATCHDOG_CYCLES = 6000

# Random traffic. tREFI of about 200 cycles brings refresh to its budget under load within the run, and a low
# RH_THRESHOLD brings RFMs from the hammered rows.
RANDOM_TIMING = Timing(t_refi=1606, t_rfc=200, t_rfcsb=100, pullin_max=1, rh_threshold=12)
TRAFFIC_CYCLES = 6000
LOW_SHARE = 0.2
LONGEST_LOW = 8
RANDOM_PARTS = range(6)

# Single low cycles. tREFI is a whole number of cycles, so every refresh falls due at the same point of its cycle.
SINGLE_TIMING = Timing(t_refi=1600, t_rfc=200, t_rfcsb=100, rh_threshold=4)
BOUNDARY_SWEEP = range(-8, 8)  # low cycle against the command's cycle without a drop
PRECHARGE_SWEEP = range(-8, 11)  # reaches past the refresh that follows the precharge
PENDING_SWEEP = range(1, 17)  # low cycle after the ACT that makes a bank RFM-pending
OPEN_LEAD = 80  # cycles before a refresh falls due at which a read opens a bank
SETTLE_CYCLES = 100  # cycles after the boundary by which every refresh due there has gone

# Scrub write-back. Refresh is pushed to the longest tREFI the register holds.
QUIET_REFI = 65535
SCRUB_INTERVAL = 100  # the walk is stopped well within this many cycles of each write-back install
WRITE_BACK_LOW = 8
HOST_SWEEP = range(-3, 8)  # host write's cycle against the first dropped cycle


def line_addr(line):
    return line << 6


async def run_until(env, cycle):
    while env.cycle < cycle:
        await env.cycles(1)


async def wait_until(env, condition, limit, what):
    start = env.cycle
    while not condition():
        await env.cycles(1)
        assert env.cycle - start <= limit, f"{what} not seen within {limit} cycles (cycle {env.cycle})"


def column_key(command):
    return (command.rank, command.bg, command.ba, command.row, command.col >> 4)


def columns(env, code, first_cycle, key):
    return [command for command in env.device.trace
            if command.code == code and command.cycle >= first_cycle and column_key(command) == key]


def low_bursts(rng, first, end):
    """Bursts of 1 to LONGEST_LOW low cycles about LOW_SHARE of the time, with at least one high cycle between."""
    longest_gap = round((1 + LONGEST_LOW) * (1 - LOW_SHARE) / LOW_SHARE) - 1
    cycles = set()
    cycle = first
    while True:
        cycle += rng.randint(1, longest_gap)
        length = rng.randint(1, LONGEST_LOW)
        if cycle + length > end:
            return cycles
        cycles.update(range(cycle, cycle + length))
        cycle += length


def refresh_bounds(env):
    """Smallest and largest lead of any rank or bank set over the run, checked against the refresh rule."""
    timing = env.config.timing
    low = min(env.device.lead_low.values())
    high = max(env.device.lead_high.values())
    assert low >= -timing.postpone_max, f"a rank or bank set fell {-low} refreshes behind"
    assert high <= 1 + timing.pullin_max, f"a rank or bank set ran {high} refreshes ahead"
    return low, high


def first_after_low(env):
    """Commands in the first cycle after a low burst, where phy_ready was high again."""
    low = env.phy_ready_low
    return sum(1 for command in env.device.trace if command.cycle - 1 not in low and command.cycle - 2 in low)


# MIXED TRAFFIC


async def random_traffic(dut, same_bank):
    config = Config(timing=RANDOM_TIMING, ref_same_bank=same_bank, rfm_all_bank=not same_bank,
                    auto_precharge=same_bank)
    parts = [PartCfg(weight=1 + part, reserve=4) if part in RANDOM_PARTS else PartCfg() for part in range(16)]
    env = await start_env(dut, config, parts=parts, seed=SEED)
    rng = random.Random(SEED + 3000 + same_bank)

    # Scrub walks a row of rank 0 bank 3. Host traffic shares every other line of its first 64.
    scrub_base = config.encode(0, 0, 3, 0x77, 0)
    scrub_only = range(scrub_base, scrub_base + 64, 2)
    scrub_shared = list(range(scrub_base + 1, scrub_base + 64, 2))
    damaged = rng.sample(scrub_only[:12], 8) + rng.sample(scrub_shared, 10)
    for line in damaged:
        flip_stored(env.device, config.decode(line), rng.randrange(10), rng.randrange(1, 1 << 64))

    # Two rows in turn in one bank of each rank, so their ACT counts climb to the threshold
    hammer_rows = {(0, 6, 0): (0x1A0, 0x2B1), (1, 5, 2): (0x0C4, 0x3D5)}
    hammer = [config.encode(*bank, row, col) for bank, rows in hammer_rows.items() for row in rows
              for col in range(0, 128, 9)]
    spread = [line for line in (rng.randrange(config.capacity) for _ in range(2000)) if line not in scrub_only]
    requests = []

    def make():
        choice = rng.random()
        line = rng.choice(hammer if choice < 0.2 else scrub_shared if choice < 0.25 else spread)
        part = rng.choice(RANDOM_PARTS)
        if rng.random() < 0.35:
            strb = rng.randrange(1, STRB_ALL) if rng.random() < 0.3 else STRB_ALL
            requests.append(env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(16),
                                      part=part))
        else:
            requests.append(env.read(line_addr(line), rid=rng.randrange(16), part=part))

    await env.reg_write(REG_SCRUB_INTERVAL, 0)
    await env.reg_write(REG_SCRUB_POS, scrub_base)
    await env.reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE)
    first = env.cycle + 2
    end = first + TRAFFIC_CYCLES
    env.phy_ready_low.update(low_bursts(rng, first, end + WATCHDOG_CYCLES))
    while env.cycle < end:
        while len(env.pending_ar) + len(env.pending_aw) < 16:
            make()
        await env.cycles(1)
    await env.drain(limit=WATCHDOG_CYCLES)
    position = await apb_read(env, REG_SCRUB_POS)
    await env.reg_write(REG_SCRUB_CTRL, 0)
    await env.cycles(300)

    # Read-back of a sample of the lines, every line the scrub walk shares with the host and the hammered rows
    written = sorted({request.addr >> 6 for request in requests if request.write})
    lines = sorted(set(rng.sample(written, min(128, len(written))) + scrub_shared + hammer))
    reads = [env.read(line_addr(line), rid=0x80, part=0) for line in lines]
    requests += reads
    await env.wait(reads, limit=WATCHDOG_CYCLES)
    await env.drain(limit=WATCHDOG_CYCLES)
    env.tlm.check_drained()
    unfinished = [request for request in requests if not request.done.is_set()]
    assert not unfinished, f"{len(unfinished)} requests never completed"

    # Lines behind the walk that only scrub touched are clean again
    passed = [line for line in damaged if line in scrub_only and line < position]
    for line in passed:
        assert env.device.stored_burst(config.decode(line)) == ecc_ref.encode_line(env.tlm.newest(line)), \
            f"line {line:#x} behind the scrub walk is not repaired"

    low, high = refresh_bounds(env)
    refresh_code = CMD_REFSB if same_bank else CMD_REFAB
    rfm_code = CMD_RFMAB if not same_bank else CMD_RFMSB
    refreshes = [entry for entry in env.device.refresh_log if entry[1] == refresh_code]
    mitigations = [entry for entry in env.device.mitigations if entry[1] == rfm_code]
    low_cycles = len([cycle for cycle in env.phy_ready_low if first <= cycle < env.cycle])
    cocotb.log.info(
        "%s: %d reads and %d writes, %d commands, phy_ready low in %d of %d cycles, %d commands in the first cycle "
        "after a low burst, refresh lead %d to %d, %d refreshes, %d RFMs, %d most ACTs of a row, scrub walk at "
        "%#x with %d repaired lines behind it",
        "same-bank" if same_bank else "all-bank", env.tlm.completed_reads, env.tlm.completed_writes,
        len(env.device.trace), low_cycles, env.cycle - first, first_after_low(env), low, high, len(refreshes),
        len(mitigations), env.device.max_row_acts, position, len(passed))
    assert low <= 1 - RANDOM_TIMING.postpone_max, "refresh never reached its budget under the load"
    assert mitigations, "no RFM under the hammered rows"
    assert first_after_low(env), "no command went out as phy_ready rose"
    assert len(passed) >= 4, f"the scrub walk repaired only {len(passed)} lines"


@cocotb.test()
async def test_phy_ready_random_all_bank(dut):
    await random_traffic(dut, same_bank=False)


@cocotb.test()
async def test_phy_ready_random_same_bank(dut):
    await random_traffic(dut, same_bank=True)


# SINGLE LOW CYCLES


def units(env):
    return [(rank, ba) for rank in range(2) for ba in range(NUM_BA)]


def check_refreshed(env, what):
    """On an idle controller each rank and bank set is exactly one refresh ahead once its refresh has gone."""
    device = env.device
    elapsed = (SLOTS * env.cycle - device.first_clock) // env.config.timing.t_refi
    for rank, ba in units(env):
        count = device.set_refreshes(rank, ba)
        assert count == elapsed + 1, f"{what}: rank {rank} set {ba} has {count} refreshes after {elapsed} tREFI"


async def aim_at_boundaries(env, codes, sweep, what, prepare=None):
    """One low cycle per refresh interval, swept around the first command of codes that follows the boundary.

    The first interval has no low cycle and gives the command's cycle after the boundary. prepare(boundary) runs
    before each boundary. Returns (offset, delay) for each interval, where delay is how much later the command came.
    """
    device = env.device
    t_refi = env.config.timing.t_refi
    index = (SLOTS * env.cycle - device.first_clock) // t_refi + 2
    settled = None
    delays = []
    for offset in [None] + list(sweep):
        boundary = (device.first_clock + index * t_refi) // SLOTS
        if prepare is not None:
            await prepare(boundary)
        if offset is not None:
            low = boundary + settled + offset
            assert low > env.cycle, f"{what}: the low cycle for offset {offset} has passed"
            env.phy_ready_low.add(low)
        await run_until(env, boundary + SETTLE_CYCLES)
        found = [command for command in device.trace
                 if command.code in codes and boundary - 20 <= command.cycle < boundary + SETTLE_CYCLES]
        assert found, f"{what}: nothing due at the boundary in cycle {boundary} went out"
        check_refreshed(env, f"{what}, low at {offset}")
        if offset is None:
            settled = found[0].cycle - boundary
        else:
            delays.append((offset, found[0].cycle - boundary - settled))
        index += 1
    cocotb.log.info("%s: command %d cycles after the boundary, delay for each low cycle offset %s", what, settled,
                    delays)
    return delays


class PendingAim:
    """Puts one low cycle at the next offset after each ACT that turns a bank RFM-pending.

    The device model sees that ACT before phy_ready of the following cycle is driven, so offset 1 is the first
    cycle it can reach.
    """

    def __init__(self, env, offsets):
        self.offsets = list(offsets)
        self.events = []  # (ACT cycle, low cycle, bank)
        device = env.device
        track = device._track

        def aimed(command, key):
            before = key in device.rfm_pending
            track(command, key)
            if not before and key in device.rfm_pending and self.offsets:
                low = command.cycle + self.offsets.pop(0)
                env.phy_ready_low.add(low)
                self.events.append((command.cycle, low, key))

        device._track = aimed


async def single_low_cycles(dut, same_bank):
    config = Config(timing=SINGLE_TIMING, ref_same_bank=same_bank, rfm_all_bank=not same_bank, idle_timeout=255)
    env = await start_env(dut, config, seed=SEED)
    rng = random.Random(SEED + 3100 + same_bank)
    precharge = CMD_PRESB if same_bank else CMD_PREAB
    refresh = CMD_REFSB if same_bank else CMD_REFAB
    rfm = CMD_RFMSB if same_bank else CMD_RFMAB

    # Refresh due with every bank closed
    await aim_at_boundaries(env, {refresh}, BOUNDARY_SWEEP, "refresh of closed banks")

    # A read leaves a row open, so the precharge falls due first and the refresh after it. Each interval opens a
    # new row, so that no row reaches RH_THRESHOLD.
    open_bank = (0, 4, 2)
    opened = []

    async def open_row(boundary):
        assert env.cycle <= boundary - OPEN_LEAD, "the row opens too late for the refresh"
        await run_until(env, boundary - OPEN_LEAD)
        line = config.encode(*open_bank, 0x155 + len(opened), rng.randrange(128))
        opened.append(line)
        await env.wait([env.read(line_addr(line), rid=1, part=1)], limit=OPEN_LEAD - 10)

    await aim_at_boundaries(env, {precharge}, PRECHARGE_SWEEP, "precharge before refresh", open_row)

    # Reads of two rows in turn in one bank, one at a time, until each sweep step has met a pending bank
    hammer_bank = (0, 2, 1)
    aim = PendingAim(env, PENDING_SWEEP)
    mitigated = len(env.device.mitigations)
    turn = 0
    start = env.cycle
    while aim.offsets or len(env.device.mitigations) - mitigated < len(aim.events):
        row = (0x0A0, 0x1B0)[turn % 2]
        turn += 1
        line = config.encode(*hammer_bank, row, rng.randrange(128))
        await env.wait([env.read(line_addr(line), rid=2, part=2)], limit=WATCHDOG_CYCLES)
        assert env.cycle - start < 20 * WATCHDOG_CYCLES, "the RFM sweep did not finish"
    await env.drain(limit=WATCHDOG_CYCLES)
    await env.cycles(300)

    # Each pending bank was open, so a precharge of its set or rank went between the ACT and the RFM
    mitigations = env.device.mitigations[mitigated:]
    delays = []
    for act_cycle, low, key in aim.events:
        after = [entry for entry in mitigations if entry[0] > SLOTS * act_cycle and entry[2] == key[0]
                 and (entry[1] == CMD_RFMAB or entry[3] == key[2])]
        assert after, f"no RFM for the bank made pending in cycle {act_cycle}"
        assert after[0][1] == rfm, f"mitigation code {after[0][1]}, expected {rfm}"
        closing = [command for command in env.device.trace
                   if command.code == precharge and SLOTS * act_cycle < command.clock < after[0][0]
                   and command.rank == key[0] and (precharge == CMD_PREAB or command.ba == key[2])]
        assert closing, f"no {precharge} between the pending ACT in cycle {act_cycle} and its RFM"
        delays.append((low - act_cycle, closing[0].cycle - act_cycle, after[0][0] // SLOTS - act_cycle))
    cocotb.log.info("precharge and RFM after the pending ACT for each low cycle offset (offset, cycles, cycles): %s",
                    delays)

    low, high = refresh_bounds(env)
    cocotb.log.info("refresh lead %d to %d, %d single low cycles", low, high, len(env.phy_ready_low))
    env.tlm.check_drained()


@cocotb.test()
async def test_phy_ready_single_low_all_bank(dut):
    await single_low_cycles(dut, same_bank=False)


@cocotb.test()
async def test_phy_ready_single_low_same_bank(dut):
    await single_low_cycles(dut, same_bank=True)


# SCRUB WRITE-BACK


class StoreLog:
    """Every burst the device model stores, with its cycle."""

    def __init__(self, env):
        self.entries = []
        device = env.device
        store = device.store_burst

        def logged(key, burst):
            self.entries.append((device.last_cycle, key, burst))
            store(key, burst)

        device.store_burst = logged

    def of(self, key, first_cycle):
        return [(cycle, burst) for cycle, entry_key, burst in self.entries if entry_key == key and cycle >= first_cycle]


async def read_stream(env, rng, until, part=2):
    """Reads of rank 1 kept eight deep, so that write mode waits and scrub gets the bus only in gaps."""
    reads = []
    while env.cycle < until:
        while len(env.pending_ar) < 8:
            line = env.config.encode(1, rng.randrange(8), rng.randrange(4), rng.randrange(1 << 12), rng.randrange(128))
            reads.append(env.read(line_addr(line), rid=0x40 + rng.randrange(4), part=part))
        await env.cycles(1)
    await env.wait(reads, limit=WATCHDOG_CYCLES)


async def scrub_trial(env, rng, stores, index, settle=None, host_offset=None, partial=False, stream=False):
    """Scrubs a line with a soft error. With settle, a burst of low cycles starts where the write-back's WR went in
    the trial without a drop, and a host write to the line comes host_offset cycles after its start.
    """
    config = env.config
    line = config.encode(0, (3 * index) % 8, index % 4, 0x200 + 0x31 * index, (5 * index + 1) % 128)
    key = config.decode(line)
    old = rng.randbytes(64)
    env.device.storage[key] = ecc_ref.device_slices(ecc_ref.encode_line(old))
    env.tlm.preload(line, old)
    flip_stored(env.device, key, index % 10, rng.randrange(1, 1 << 64))

    first = env.cycle
    await env.reg_write(REG_SCRUB_INTERVAL, SCRUB_INTERVAL)
    await env.reg_write(REG_SCRUB_POS, line)
    await env.reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE)
    await wait_until(env, lambda: len(columns(env, CMD_RD, first, key)) >= 2, 3 * SCRUB_INTERVAL,
                     f"scrub RD and write-back fill of line {line:#x}")
    fill = columns(env, CMD_RD, first, key)[1]
    stopping = cocotb.start_soon(env.reg_write(REG_SCRUB_CTRL, 0))
    result = {"line": line, "fill": fill.cycle}
    if settle is None:
        await wait_until(env, lambda: columns(env, CMD_WR, first, key), 600, "the write-back's WR")
        result["wr"] = columns(env, CMD_WR, first, key)[0].cycle
        await stopping
        return result

    low_start = fill.cycle + settle - 1
    env.phy_ready_low.update(range(low_start, low_start + WRITE_BACK_LOW))
    await run_until(env, low_start + host_offset)
    data = rng.randbytes(64)
    strb = rng.randrange(1, STRB_ALL) if partial else STRB_ALL
    host = env.write(line_addr(line), data, strb=strb, wid=0x21, part=1)
    await env.cycles(1)
    behind = env.read(line_addr(line), rid=0x22, part=1)
    streamer = cocotb.start_soon(read_stream(env, rng, env.cycle + 400)) if stream else None
    await env.wait([host, behind], limit=WATCHDOG_CYCLES)
    newest = ecc_ref.encode_line(env.tlm.newest(line))
    await wait_until(env, lambda: env.device.stored_burst(key) == newest, WATCHDOG_CYCLES, "the host write's data")
    if streamer is not None:
        await streamer
    await stopping
    await env.drain(limit=WATCHDOG_CYCLES)
    await env.cycles(300)

    # The host bytes are the last to land, and a read after the write's B returns them
    landed = stores.of(key, first)
    assert landed and landed[-1][1] == newest, f"line {line:#x}: the last burst stored is not the host write's line"
    assert env.device.stored_burst(key) == newest, f"line {line:#x}: stored line is not the host write's line"
    after = env.read(line_addr(line), rid=0x22, part=1)
    await env.wait([after], limit=WATCHDOG_CYCLES)
    assert after.data == env.tlm.newest(line)

    writes = columns(env, CMD_WR, first, key)
    host_wr = next(command for command, (cycle, burst) in zip(writes, landed) if burst == newest)
    dropped = writes[0].cycle > fill.cycle + settle
    met = dropped and len(writes) >= 2 and host.accept_cycle < writes[0].cycle
    if met:
        assert landed[0][1] == ecc_ref.encode_line(old), \
            f"line {line:#x}: the write-back's WR did not carry the corrected line alone"
    result.update(
        host=host.accept_cycle, write_back=writes[0].cycle, wrs=len(writes), met=met, partial=partial, stream=stream,
        to_wr=host_wr.cycle - host.accept_cycle, to_b=host.b_cycle - host.accept_cycle,
        read=behind.r_cycle - behind.accept_cycle)
    return result


@cocotb.test()
async def test_phy_ready_scrub_write_back_dropped(dut):
    # The write-back's WR is picked once entry 63's fill has returned, so low cycles placed where it went in a
    # trial without a drop drop it, and a host write to the line then meets entry 63 locked with its WR unsent.
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    env = await start_env(dut, config, seed=SEED)
    rng = random.Random(SEED + 3200)
    stores = StoreLog(env)
    await env.cycles(200)

    settles = []
    for index in range(2):
        result = await scrub_trial(env, rng, stores, index)
        settles.append(result["wr"] - result["fill"])
    cocotb.log.info("write-back WR %s cycles after its fill RD without a drop", settles)
    assert settles[0] == settles[1], "the write-back's WR does not follow its fill at a fixed distance"
    settle = settles[0]

    results = []
    index = 2
    for stream in (False, True):
        for partial in (False, True):
            offsets = HOST_SWEEP if not stream else (0, 3, 6)
            for host_offset in offsets:
                results.append(await scrub_trial(env, rng, stores, index, settle, host_offset, partial, stream))
                index += 1
                await env.cycles(100)

    for result in results:
        cocotb.log.info(
            "line %#x, %s host write%s: taken in cycle %d, write-back WR in cycle %d, %d WRs, met the dropped WR %s, "
            "WR %d cycles and B %d cycles after its handshake, read behind it %d cycles",
            result["line"], "partial" if result["partial"] else "full", " beside reads" if result["stream"] else "",
            result["host"], result["write_back"], result["wrs"], result["met"], result["to_wr"], result["to_b"],
            result["read"])
    for partial in (False, True):
        for stream in (False, True):
            met = [result for result in results
                   if result["met"] and result["partial"] == partial and result["stream"] == stream]
            kind = f"{'partial' if partial else 'full'} host write{' beside reads' if stream else ''}"
            assert met, f"no {kind} met the write-back with its WR dropped"
            cocotb.log.info("RESULT %s after a dropped write-back WR: WR %d to %d cycles after the handshake, read "
                            "behind it %d to %d cycles", kind, min(r["to_wr"] for r in met),
                            max(r["to_wr"] for r in met), min(r["read"] for r in met), max(r["read"] for r in met))
    env.tlm.check_drained()
