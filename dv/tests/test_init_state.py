import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from qdc_tb import ecc_ref
from qdc_tb.device_model import CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, Timing
from qdc_tb.env import (
    CTRL_ENABLE,
    INT_PHY_FATAL,
    REG_CTRL,
    REG_INT_STATUS,
    REG_STATUS,
    STATUS_PHY_FATAL,
    Config,
    value_of,
)
from qdc_tb.obs_model import REG_SCRUB_CTRL, REG_SCRUB_INTERVAL, REG_SCRUB_POS, SCRUB_ENABLE, apb_read, \
    apb_transfer, configure, flip_stored, start_env
from qdc_tb.part_model import AcctCfg, PartCfg
from qdc_tb.tlm import RESP_OKAY, RESP_SLVERR, STRB_ALL
from test_phy_ready import first_after_low, low_bursts
from test_refresh import FatalTlm

SEED = int(os.environ.get("QDC_SEED", "1"))
COMMAND_LOG = os.environ.get("QDC_COMMAND_LOG")  # summary line, then every command issued
RESPONSE_LOG = os.environ.get("QDC_RESPONSE_LOG")  # summary line, then every B and R handshake

# Same-bank refresh at about 200 cycles per tREFI and a low RH_THRESHOLD, so refreshes, postponement and RFMs all
# fall inside the run. Windows of 2,000 cycles put several boundaries in it.
TIMING = Timing(t_refi=1606, t_rfc=200, t_rfcsb=100, pullin_max=1, rh_threshold=12)
ACCT = AcctCfg(window_len=2000)
PARTS = [PartCfg(weight=3, floor_pct=20, reserve=4),
         PartCfg(weight=1, reserve=4),
         PartCfg(weight=2, reserve=4, act_limit=6),
         PartCfg(weight=4, reserve=4),
         PartCfg(weight=6, ceil_pct=30, reserve=4),
         PartCfg(weight=15, reserve=4)] + [PartCfg() for _ in range(10)]
TRAFFIC_PARTS = range(6)
TRAFFIC_CYCLES = 14000
QUEUED = 16  # requests kept waiting for the mesh
WATCHDOG_CYCLES = 6000


def line_addr(line):
    return line << 6


def write_log(path, summary, lines):
    with open(path, "w") as handle:
        handle.write(summary + "\n")
        handle.writelines(f"{line}\n" for line in lines)


class MixedRequests:
    """Reads and writes of six partitions over hot lines, hammered rows, lines shared with the scrub walk and a
    spread over the whole capacity. Builds the pools and plants soft errors where the walk starts.
    """

    def __init__(self, env, rng):
        config = env.config
        self.env = env
        self.rng = rng
        self.requests = []

        # Scrub walks part of a row of rank 1 bank 2 and shares every other line with the host
        self.scrub_base = config.encode(1, 3, 2, 0x155, 0)
        self.scrub_only = range(self.scrub_base, self.scrub_base + 64, 2)
        self.scrub_shared = list(range(self.scrub_base + 1, self.scrub_base + 64, 2))
        for line in rng.sample(self.scrub_only[:12], 6) + rng.sample(self.scrub_shared, 6):
            flip_stored(env.device, config.decode(line), rng.randrange(10), rng.randrange(1, 1 << 64))

        # Hot lines, two hammered rows per rank and a spread over the whole capacity
        self.hot = [config.encode(rng.randrange(2), rng.randrange(8), rng.randrange(4), rng.randrange(4),
                                  rng.randrange(4)) for _ in range(12)]
        hammer_rows = {(0, 2, 1): (0x0A3, 0x1B4), (1, 7, 3): (0x2C5, 0x3D6)}
        self.hammer = [config.encode(*bank, row, col) for bank, rows in hammer_rows.items() for row in rows
                       for col in range(0, 128, 11)]
        self.spread = [line for line in (rng.randrange(config.capacity) for _ in range(1500))
                       if line not in self.scrub_only]

    def make(self):
        env = self.env
        rng = self.rng
        choice = rng.random()
        pool = (self.hot if choice < 0.15 else self.hammer if choice < 0.35
                else self.scrub_shared if choice < 0.4 else self.spread)
        line = rng.choice(pool)
        part = rng.choice(TRAFFIC_PARTS)
        if rng.random() < 0.4:
            kind = rng.random()
            strb = rng.randrange(1, STRB_ALL) if kind < 0.3 else 0 if kind < 0.33 else STRB_ALL
            self.requests.append(env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(16),
                                           part=part))
        else:
            self.requests.append(env.read(line_addr(line), rid=rng.randrange(16), part=part))

    def top_up(self):
        while len(self.env.pending_ar) + len(self.env.pending_aw) < QUEUED:
            self.make()

    async def scrub_from_start(self):
        await self.env.reg_write(REG_SCRUB_INTERVAL, 0)
        await self.env.reg_write(REG_SCRUB_POS, self.scrub_base)
        await self.env.reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE)


async def mixed_traffic(env, rng):
    """Returns the run's summary."""
    env.set_backpressure(r_ready_percent=70, b_ready_percent=60)
    traffic = MixedRequests(env, rng)
    scrub_base = traffic.scrub_base
    scrub_shared = traffic.scrub_shared
    requests = traffic.requests

    await traffic.scrub_from_start()
    end = env.cycle + TRAFFIC_CYCLES
    while env.cycle < end:
        traffic.top_up()
        await env.cycles(1)
    await env.drain(limit=WATCHDOG_CYCLES)
    position = await apb_read(env, REG_SCRUB_POS)
    await env.reg_write(REG_SCRUB_CTRL, 0)
    await env.cycles(300)

    # Read-back of every line written and every line scrub shares with the host
    env.set_backpressure()
    lines = sorted({request.addr >> 6 for request in requests if request.write} | set(scrub_shared))
    reads = [env.read(line_addr(line), rid=0x80, part=rng.choice(TRAFFIC_PARTS)) for line in lines]
    await env.wait(reads, limit=WATCHDOG_CYCLES)
    await env.drain(limit=WATCHDOG_CYCLES)
    env.tlm.check_drained()
    unfinished = [request for request in requests + reads if not request.done.is_set()]
    assert not unfinished, f"{len(unfinished)} requests never completed"
    for line, read in zip(lines, reads):
        assert read.data == env.tlm.newest(line), f"final contents of line {line:#x}"

    refreshes = [entry for entry in env.device.refresh_log if entry[1] == CMD_REFSB]
    mitigations = [entry for entry in env.device.mitigations if entry[1] == CMD_RFMSB]
    partial = sum(1 for request in requests if request.write and request.strb != STRB_ALL)
    summary = (f"{env.tlm.completed_reads} reads, {env.tlm.completed_writes} writes ({partial} partial), "
               f"{len(env.command_log)} commands, {len(env.device.column_cycles)} bursts, {len(refreshes)} REFsb, "
               f"{len(mitigations)} RFMsb, scrub walk at {position:#x}, last cycle {env.cycle}")
    cocotb.log.info("initial-state mix: %s", summary)
    assert refreshes, "no same-bank refresh in the run"
    assert mitigations, "no RFM under the hammered rows"
    assert position > scrub_base + 64, f"the scrub walk only reached {position:#x}"
    return summary


# The logs are written when the run fails too, as they show where two initial states part.
async def run_logged(env, traffic, rng):
    summary = None
    try:
        summary = await traffic(env, rng)
    finally:
        summary = summary or f"run failed in cycle {env.cycle}"
        if COMMAND_LOG:
            write_log(COMMAND_LOG, summary, env.command_log)
        if RESPONSE_LOG:
            write_log(RESPONSE_LOG, summary, env.response_log)


@cocotb.test()
async def test_init_state_mix(dut):
    config = Config(timing=TIMING, ref_same_bank=True, hit_cap=8)
    env = await start_env(dut, config, parts=PARTS, acct=ACCT, seed=SEED, logged=True)
    await run_logged(env, mixed_traffic, random.Random(SEED + 5000))


# EVENTS

# All-bank refresh and RFM with the mix's timing, and phy_ready low in bursts throughout. The spans are traffic
# cycles between the events.
EVENT_CONFIG = Config(timing=TIMING, rfm_all_bank=True, hit_cap=8)
SPAN_BEFORE_DISABLE = 2500
ENABLE_OFF_CYCLES = 400  # after every accepted request has completed, two refreshes per rank
SPAN_BEFORE_APB_RESET = 600
SPAN_BEFORE_CORE_RESET = 1000
SPAN_AFTER_CORE_RESET = 3000
SPAN_BEFORE_FATAL = 600
READ_BACK_LINES = 96
FATAL_REQUESTS = 80
LOW_BURST_CYCLES = 20000  # reaches past the end of the run


def count_commands(env, code, first_cycle=0):
    return sum(1 for command in env.command_log if command.code == code and command.cycle >= first_cycle)


class Feeder:
    """Keeps the mix's requests queued for the mesh in the background until stopped."""

    def __init__(self, traffic):
        self.traffic = traffic
        self.running = False
        self.task = None

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._feed())

    async def stop(self):
        self.running = False
        await self.task

    async def _feed(self):
        while self.running:
            self.traffic.top_up()
            await self.traffic.env.cycles(1)


async def clear_and_set_enable(env):
    """CTRL.ENABLE cleared under traffic, every accepted request completes, then ENABLE is set again."""
    config = env.config
    error, _ = await apb_transfer(env, REG_CTRL, True, config.ctrl & ~CTRL_ENABLE)
    assert not error, "CTRL write clearing ENABLE got PSLVERR"
    env.axi_may_accept = False
    cleared = env.cycle
    in_flight = env.tlm.outstanding()
    assert in_flight, "nothing was in flight when ENABLE was cleared"
    while env.tlm.outstanding():
        await env.cycles(1)
        assert env.cycle - cleared < WATCHDOG_CYCLES, f"{env.tlm.outstanding()} requests open with ENABLE clear"
    drained = env.cycle
    await env.cycles(ENABLE_OFF_CYCLES)
    refreshes = count_commands(env, CMD_REFAB, drained)
    assert refreshes, f"no refresh in {ENABLE_OFF_CYCLES} cycles with ENABLE clear"
    env.axi_may_accept = True
    error, _ = await apb_transfer(env, REG_CTRL, True, config.ctrl)
    assert not error, "CTRL write setting ENABLE got PSLVERR"
    env.last_progress = env.cycle
    return f"ENABLE clear from cycle {cleared} with {in_flight} open, {refreshes} REFab while idle"


async def apb_reset_in_read(env):
    """APB reset in the middle of a STATUS read, then a read and a write in the first cycles after it."""
    cut = {"now": False}
    access = cocotb.start_soon(env.apb_access(REG_STATUS, False, abort=lambda: cut["now"]))
    for _ in range(3):
        await RisingEdge(env.dut.pclk)
    cut["now"] = True
    await env.apb_reset()
    await access
    reset_cycle = env.cycle
    result = await env.apb_access(REG_CTRL, False)
    assert result == (0, env.config.ctrl), f"first APB access after the APB reset gave {result}"
    result = await env.apb_access(REG_SCRUB_INTERVAL, True, 0)
    assert result[0] == 0, "APB write after the APB reset got PSLVERR"
    return f"APB reset in cycle {reset_cycle}"


async def core_reset_in_traffic(env, traffic, feeder):
    """Core reset with requests queued and in flight, then bring-up again. Lines keep what the DRAM holds."""
    await feeder.stop()
    lost = env.tlm.outstanding()
    known = set(env.tlm.lines) | set(traffic.scrub_shared)
    await env.core_reset()
    reset_cycle = env.cycle
    env.tlm = FatalTlm(env.log)
    for line in sorted(known):
        stored = ecc_ref.decode_burst(env.device.stored_burst(env.config.decode(line)))
        assert not stored.ue, f"line {line:#x} is uncorrectable in the DRAM after the core reset"
        env.tlm.preload(line, stored.data)
    await configure(env)
    await traffic.scrub_from_start()
    traffic.requests = []
    feeder.start()
    return f"core reset in cycle {reset_cycle} with {lost} open"


async def fatal_error_at_end(env, traffic, rng):
    """A read burst goes missing with reads and writes open.

    Requests open at the error may end with OKAY or SLVERR, and every request after it must get SLVERR.
    """
    either = {RESP_OKAY, RESP_SLVERR}
    env.tlm.either.update(write.number for write in env.tlm.writes)
    for queue in env.tlm.reads.values():
        for read in queue:
            read.resp = set(either)
    open_requests = env.tlm.outstanding()
    env.device.drop_read(0)
    start = env.cycle
    while not env.device.fault_cycles:
        await env.cycles(1)
        assert env.cycle - start < WATCHDOG_CYCLES, "no RD issued after the burst drop was set"
    fault = env.device.fault_cycles[0]
    env.device.stop_refresh()
    while env.cycle <= fault + 2:
        await env.cycles(1)

    after = []
    for index in range(FATAL_REQUESTS):
        line = rng.choice(traffic.spread + traffic.hammer)
        part = rng.choice(TRAFFIC_PARTS)
        if index % 3 == 0:
            strb = (STRB_ALL, rng.randrange(1, STRB_ALL), 0)[index % 9 // 3]
            after.append(env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(16), part=part,
                                   resp={RESP_SLVERR}))
        else:
            after.append(env.read(line_addr(line), rid=rng.randrange(16), part=part, resp={RESP_SLVERR}))
    await env.wait(after, limit=WATCHDOG_CYCLES)
    await env.drain(limit=WATCHDOG_CYCLES)

    # No command after the error, SLVERR on every later R beat, the status bits and irq
    late_commands = [cycle for cycle in env.command_cycles if cycle > fault + 4]
    assert not late_commands, f"commands issued after the fatal error: cycles {late_commands[:8]}"
    late_okay = [(cycle, resp) for cycle, resp in env.r_beats if cycle > fault + 8 and resp == RESP_OKAY]
    assert not late_okay, f"R beats with OKAY after the fatal error (due cycle {fault}): {late_okay[:4]}"
    assert await apb_read(env, REG_STATUS) & STATUS_PHY_FATAL, "STATUS.PHY_FATAL not set"
    assert await apb_read(env, REG_INT_STATUS) & INT_PHY_FATAL, "INT_STATUS.PHY_FATAL not set"
    assert value_of(env.dut.irq) == 1, "irq low with INT_STATUS.PHY_FATAL enabled"
    return after, f"burst missing in cycle {fault} with {open_requests} open"


async def events_traffic(env, rng):
    """Returns the run's summary."""
    env.set_backpressure(r_ready_percent=70, b_ready_percent=60)
    env.tlm = FatalTlm(env.log)
    traffic = MixedRequests(env, rng)
    await traffic.scrub_from_start()
    first = env.cycle + 2
    env.phy_ready_low.update(low_bursts(random.Random(SEED + 5200), first, first + LOW_BURST_CYCLES))
    feeder = Feeder(traffic)
    feeder.start()
    events = []

    await env.cycles(SPAN_BEFORE_DISABLE)
    events.append(await clear_and_set_enable(env))
    await env.cycles(SPAN_BEFORE_APB_RESET)
    events.append(await apb_reset_in_read(env))
    await env.cycles(SPAN_BEFORE_CORE_RESET)
    events.append(await core_reset_in_traffic(env, traffic, feeder))
    await env.cycles(SPAN_AFTER_CORE_RESET)
    await feeder.stop()
    await env.drain(limit=WATCHDOG_CYCLES)

    # Read-back of a sample of the lines written since the core reset and of every line scrub shares
    written = sorted({request.addr >> 6 for request in traffic.requests if request.write})
    lines = sorted(set(rng.sample(written, min(READ_BACK_LINES, len(written))) + traffic.scrub_shared))
    reads = [env.read(line_addr(line), rid=0x80, part=rng.choice(TRAFFIC_PARTS)) for line in lines]
    await env.wait(reads, limit=WATCHDOG_CYCLES)
    for line, read in zip(lines, reads):
        assert read.data == env.tlm.newest(line), f"final contents of line {line:#x}"
    requests = traffic.requests + reads

    # Traffic again, then the fatal error once the queued requests have been taken
    traffic.requests = []
    feeder.start()
    await env.cycles(SPAN_BEFORE_FATAL)
    await feeder.stop()
    while env.pending_ar or env.pending_aw or env.presented_ar or env.presented_aw:
        await env.cycles(1)
    after, fatal = await fatal_error_at_end(env, traffic, rng)
    events.append(fatal)
    env.tlm.check_drained()
    unfinished = [request for request in requests + traffic.requests + after if not request.done.is_set()]
    assert not unfinished, f"{len(unfinished)} requests never completed"

    refreshes = count_commands(env, CMD_REFAB)
    mitigations = count_commands(env, CMD_RFMAB)
    low_cycles = sum(1 for cycle in env.phy_ready_low if cycle < env.cycle)
    reads_seen = sum(1 for entry in env.response_log if " R " in entry)
    writes_seen = sum(1 for entry in env.response_log if " B " in entry)
    summary = (f"{reads_seen} R and {writes_seen} B, {len(env.command_log)} commands, {refreshes} REFab, "
               f"{mitigations} RFMab, phy_ready low in {low_cycles} cycles, {first_after_low(env)} commands as it "
               f"rose, {', '.join(events)}, last cycle {env.cycle}")
    cocotb.log.info("initial-state events: %s", summary)
    assert refreshes, "no all-bank refresh in the run"
    assert mitigations, "no RFMab under the hammered rows"
    assert first_after_low(env), "no command went out as phy_ready rose"
    return summary


@cocotb.test()
async def test_init_state_events(dut):
    env = await start_env(dut, EVENT_CONFIG, parts=PARTS, acct=ACCT, seed=SEED, logged=True)
    await run_logged(env, events_traffic, random.Random(SEED + 5100))
