import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from qdc_tb.device_model import CMD_PREAB, CMD_RFMAB, Timing
from qdc_tb.env import (
    CLK_PERIOD_PS,
    CTRL_ENABLE,
    REG_CTRL,
    REG_RH_CFG,
    REG_STATUS,
    REG_VERSION,
    STATUS_INIT_DONE,
    VERSION_VALUE,
    Config,
    TopEnv,
    value_of,
)
from qdc_tb.tlm import RESP_OKAY, RESP_SLVERR, STRB_ALL

SEED = int(os.environ.get("QDC_SEED", "1"))

RD_HOST_ENTRIES = 60
B_SLOTS = 16
ALL_PARTS = 0xFFFF
REG_SCRUB_INTERVAL = 0x124
RH_THRESHOLD_MAX = 16383

# Whole-test watchdogs in core cycles
POOL_CYCLES = 6000
APB_RESET_CYCLES = 120000
ERROR_WRITE_CYCLES = 12000
RFM_CYCLES = 16000
TRAFFIC_CYCLES = 8000
RH_CFG_CYCLES = 4000


def cycles_ns(cycles):
    return cycles * CLK_PERIOD_PS / 1000


def line_addr(line):
    return line << 6


async def start(dut, config, enable=True):
    env = TopEnv(dut, config, SEED)
    await env.start()
    await env.bring_up(enable)
    return env


async def wait_until(env, predicate, limit, what):
    for _ in range(limit):
        if predicate():
            return
        await env.cycles(1)
    raise AssertionError(f"{what} not seen within {limit} cycles (cycle {env.cycle})")


# POOL BITS ON A RESERVE TAKE


@cocotb.test(timeout_time=cycles_ns(POOL_CYCLES), timeout_unit="ns")
async def test_pool_bits_on_reserve_take(dut):
    reserves = (16, 14, 16, 13) + (0,) * 12
    env = await start(dut, Config(reserves=reserves))
    rng = random.Random(SEED + 1100)
    lines = rng.sample(range(env.config.capacity), RD_HOST_ENTRIES)

    # R held, so every read keeps its entry. The reserves leave a pool of one entry.
    env.set_backpressure(r_ready_percent=0)
    env.ready_trace = []
    reads = []
    for part in (0, 3, 2):
        reads += [env.read(line_addr(lines.pop()), rid=part, part=part) for _ in range(reserves[part])]
    await wait_until(env, lambda: all(read.record for read in reads), 400, "reads of partitions 0, 2 and 3 taken")
    await env.cycles(4)

    # Partition 1 takes 13 of its 14 reserved entries one at a time. None of them changes the pool.
    for _ in range(reserves[1] - 1):
        read = env.read(line_addr(lines.pop()), rid=1, part=1)
        reads.append(read)
        await wait_until(env, lambda: read.record is not None, 40, "read of partition 1 taken")
        await env.cycles(4)

    # Every bit stays set, because entries are free and the pool is one throughout
    clear = [(cycle, rd_ready) for cycle, _, _, _, rd_ready, _ in env.ready_trace if rd_ready != ALL_PARTS]
    cocotb.log.info("%d cycles with a bit of rd_part_ready clear", len(clear))
    assert not clear, (
        f"rd_part_ready {clear[0][1]:#06x} in cycle {clear[0][0]} with the pool at one entry, "
        f"{len(clear)} such cycles in all: {[cycle for cycle, _ in clear[:8]]}"
    )
    env.ready_trace = None

    # Partition 5 takes the pool entry, which leaves partition 1 its last reserved entry
    read = env.read(line_addr(lines.pop()), rid=5, part=5)
    reads.append(read)
    await wait_until(env, lambda: read.record is not None, 40, "read of partition 5 taken")
    await env.cycles(4)
    ready = value_of(dut.rd_part_ready)
    assert ready == 1 << 1, f"rd_part_ready {ready:#06x} with the pool empty and one entry reserved for partition 1"

    env.set_backpressure()
    await env.wait(reads, limit=2000)
    assert all(read.responses == [RESP_OKAY] for read in reads)
    await env.drain(limit=2000)


# FIRST APB ACCESS AFTER A SHORT CORE RESET


class VariablePclk:
    """pclk whose period can change between accesses, which also moves its phase against clk."""

    def __init__(self, signal, period_ps):
        self.signal = signal
        self.period_ps = period_ps

    async def run(self):
        while True:
            high = self.period_ps // 2
            low = self.period_ps - high
            self.signal.value = 1
            await Timer(high, unit="ps")
            self.signal.value = 0
            await Timer(low, unit="ps")


async def apb_bench(dut, pclk):
    """Clocks, resets and idle AXI and PHY inputs, with APB driven directly."""
    env = TopEnv(dut, Config(), SEED)
    dut.rst_ni.value = 0
    dut.prst_ni.value = 0
    Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start(start_high=False)
    cocotb.start_soon(pclk.run())
    dut.phy_ready.value = 1
    dut.phy_rddata_valid.value = 0
    dut.phy_rddata.value = 0
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
        getattr(dut, f"s_apb_{name}").value = 0
    for name in ("awvalid", "wvalid", "arvalid"):
        getattr(dut, f"s_axi_{name}").value = 0
    dut.s_axi_bready.value = 1
    dut.s_axi_rready.value = 1
    await env.reset_both()
    return env


async def enable_core(env, limit=400):
    error, _ = await env.apb_access(REG_CTRL, True, CTRL_ENABLE)
    assert not error, "CTRL write got PSLVERR"
    for _ in range(limit):
        error, status = await env.apb_access(REG_STATUS, False)
        if not error and status & STATUS_INIT_DONE:
            return
    raise AssertionError("STATUS.INIT_DONE not set after CTRL.ENABLE")


@cocotb.test(timeout_time=cycles_ns(APB_RESET_CYCLES), timeout_unit="ns")
async def test_apb_after_short_core_reset(dut):
    accesses = 120
    rng = random.Random(SEED + 1200)
    pclk = VariablePclk(dut.pclk, 10000)
    env = await apb_bench(dut, pclk)
    problems = []

    for index in range(accesses):
        pclk.period_ps = rng.randrange(2000, 14001, 2)
        for _ in range(3):
            await RisingEdge(dut.pclk)
        await enable_core(env)

        # rst_ni low for 2 to 7 core cycles, from a random phase of clk
        low_cycles = rng.randint(2, 7)
        await RisingEdge(dut.clk)
        await Timer(rng.randrange(1, CLK_PERIOD_PS), unit="ps")
        dut.rst_ni.value = 0
        await Timer(low_cycles * CLK_PERIOD_PS + rng.randrange(0, CLK_PERIOD_PS // 2), unit="ps")
        dut.rst_ni.value = 1

        # The access starts 0 to 2 pclk cycles after the release
        await Timer(rng.randrange(1, 2 * pclk.period_ps + 1), unit="ps")
        case = f"access {index} (pclk {pclk.period_ps} ps, reset {low_cycles} cycles)"
        if rng.randrange(2):
            error, data = await env.apb_access(REG_VERSION, False)
            if error or data != VERSION_VALUE:
                problems.append(f"{case}: read of VERSION gave PSLVERR {error}, data {data:#x}")
        else:
            value = rng.randrange(1, 1 << 24)
            error, _ = await env.apb_access(REG_SCRUB_INTERVAL, True, value)
            _, after = await env.apb_access(REG_SCRUB_INTERVAL, False)
            if error or after != value:
                problems.append(f"{case}: write of SCRUB_INTERVAL {value:#x} gave PSLVERR {error}, reads {after:#x}")
        if problems and problems[-1].startswith(case):
            cocotb.log.warning(problems[-1])

    assert not problems, f"{len(problems)} of {accesses} first accesses after a core reset failed: {problems[:3]}"


# ERROR-WRITE BEATS BEHIND FULL B SLOTS


@cocotb.test(timeout_time=cycles_ns(ERROR_WRITE_CYCLES), timeout_unit="ns")
async def test_error_write_beats_behind_full_b(dut):
    env = await start(dut, Config())
    rng = random.Random(SEED + 1300)
    problems = []

    # With a B slot free the beats go at once, which sets the pace the full case must keep
    for owed, length in [(B_SLOTS - 1, 4)] + [(B_SLOTS, length) for length in range(1, 5)]:
        env.set_backpressure(b_ready_percent=0)
        lines = rng.sample(range(env.config.capacity), owed + 1)
        fill = [env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(16)) for line in lines[:owed]]
        await wait_until(env, lambda: all(write.record for write in fill), 400, "writes owing B responses taken")
        if owed == B_SLOTS:
            await wait_until(env, lambda: value_of(dut.wr_part_ready) == 0, 20, "wr_part_ready clear")

        # An error write of AxLEN + 1 beats, AW and first W together
        env.ready_trace = []
        error = env.write(line_addr(lines[-1]), rng.randbytes(64), wid=0x60, part=1, length=length, raw=True)
        await wait_until(env, lambda: hasattr(error, "accept_cycle"), 40, "AW of the error write taken")
        first = error.accept_cycle
        await env.cycles(length + 4)

        # WREADY high and AWREADY low for the remaining beats, which the master shows back to back
        beats = [entry for entry in env.ready_trace if first < entry[0] <= first + length]
        wrong = [entry[0] for entry in beats if entry[2] or not entry[3]]
        if error.record is None or wrong:
            problems.append(
                f"{owed} B owed, AxLEN {length}: AW in cycle {first}, cycles with AWREADY high or WREADY low {wrong}, "
                f"{'beats still outstanding' if error.record is None else 'every beat taken'}"
            )
            cocotb.log.warning(problems[-1])
        env.ready_trace = None

        env.set_backpressure()
        await env.wait(fill + [error], limit=2000)
        assert error.responses == [RESP_SLVERR], f"AxLEN {length}: error write answered {error.responses}"
        await env.drain(limit=2000)

    assert not problems, "; ".join(problems)


# RFM AHEAD OF A SAME-BANK REFRESH DEADLINE


@cocotb.test(timeout_time=cycles_ns(RFM_CYCLES), timeout_unit="ns")
async def test_rfm_before_refresh_deadline(dut):
    timing = Timing(t_rfc=300, t_rfcsb=120, t_refi=640, postpone_max=0, pullin_max=0, rh_threshold=2)
    config = Config(timing=timing, ref_same_bank=True, rfm_all_bank=True)
    env = await start(dut, config)
    rng = random.Random(SEED + 1400)

    # Two rows in every bank, so that rows open again and again and RFMab follows RFMab on both ranks
    rows = {(rank, bg, ba): rng.sample(range(1 << 16), 2) for rank in range(2) for bg in range(8) for ba in range(4)}
    banks = list(rows)

    # Maintenance commands are logged as they issue, because the device model stops the run at once
    async def log_maintenance():
        seen = 0
        while True:
            await RisingEdge(dut.clk)
            for command in env.device.trace[seen:]:
                if command.code >= CMD_PREAB:
                    cocotb.log.info("clock %d: %s", command.clock, command)
            seen = len(env.device.trace)

    logger = cocotb.start_soon(log_maintenance())

    # Random traffic of eight partitions. The device model fails the run at the first late refresh.
    end = env.cycle + TRAFFIC_CYCLES
    while env.cycle < end:
        while len(env.pending_ar) + len(env.pending_aw) < 24:
            bank = rng.choice(banks)
            line = config.encode(*bank, rng.choice(rows[bank]), rng.randrange(128))
            part = rng.randrange(8)
            if rng.random() < 0.3:
                strb = rng.randrange(1, STRB_ALL) if rng.random() < 0.3 else STRB_ALL
                env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(16), part=part)
            else:
                env.read(line_addr(line), rid=rng.randrange(16), part=part)
        await env.cycles(1)
    await env.drain(limit=4000)
    logger.cancel()

    device = env.device
    rfms = sum(1 for mitigation in device.mitigations if mitigation[1] == CMD_RFMAB)
    cocotb.log.info("%d RFMab, %d refreshes, smallest lead %d", rfms, len(device.refresh_log),
                    min(device.lead_low.values()))
    assert rfms, "no RFMab under the traffic, so the case was not reached"


# RH_CFG RESERVED BITS


@cocotb.test(timeout_time=cycles_ns(RH_CFG_CYCLES), timeout_unit="ns")
async def test_rh_cfg_reserved_bits(dut):
    env = await start(dut, Config(), enable=False)
    problems = []

    # Bits above RH_THRESHOLD are ignored, and only the field's own range is checked
    for value, field in ((0xFFFF, RH_THRESHOLD_MAX), (0xFFFF_C002, 2), (0x4001, None), (0x8000, None)):
        before = await env.reg_read(REG_RH_CFG)
        await FallingEdge(dut.pclk)
        error, _ = await env.apb_access(REG_RH_CFG, True, value)
        after = await env.reg_read(REG_RH_CFG)
        expected = (0, field) if field is not None else (1, before)
        if (error, after) != expected:
            problems.append(f"RH_CFG write of {value:#x}: PSLVERR {error}, reads {after}, expected {expected}")
            cocotb.log.warning(problems[-1])
    assert not problems, "; ".join(problems)
