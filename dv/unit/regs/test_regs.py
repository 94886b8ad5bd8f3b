"""Unit tests of the register file and its APB crossing, checked against the register table."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbHost

sys.path.insert(0, str(Path(__file__).resolve().parent))
import regs_model as rm  # noqa: E402

DEC_INPUTS = ("dec_valid", "dec_ce", "dec_ue", "dec_lost", "dec_kind", "dec_device", "dec_syndrome",
              "dec_addr")
PERF_INPUTS = ("rd_accept", "rd_part", "wr_accept", "wr_part", "capped", "issue_valid", "issue_cmd",
               "issue_part", "issue_charged", "issue_kind", "issue_idx")
LATENCY_INPUTS = ("ar_handshake", "alloc_valid", "alloc_idx", "r_done", "r_done_idx", "r_done_part")
SCRUB_INPUTS = ("scrub_step", "scrub_passes")
NUM_LANE = 4
PERF_LOAD_VALID_BIT = 4 + 3 + 48  # top bit of the packed preset struct
CLK_PS = 3080
PCLK_PS = int(os.environ.get("QDC_PCLK_PS", "10000"))
SEED = int(os.environ.get("QDC_SEED", "1"))


class Env:
    def __init__(self, dut, window_end=1):
        self.dut = dut
        self.model = rm.RegModel()
        self.window_tied = window_end == 1
        Clock(dut.clk, CLK_PS, unit="ps").start()
        Clock(dut.pclk, PCLK_PS, unit="ps").start()
        for name in (("init_done", "phy_fatal", "ue_event", "poisoned_fill") + DEC_INPUTS + PERF_INPUTS
                     + LATENCY_INPUTS + SCRUB_INPUTS):
            getattr(dut, name).value = 0
        dut.window_end.value = window_end
        dut.s_apb_pprot.value = 0
        self.apb = ApbHost(ApbBus.from_prefix(dut, "s_apb"), dut.pclk)
        self.apb.log.setLevel("WARNING")
        self.last_slverr = None
        cocotb.start_soon(self._watch_completions())

    async def _watch_completions(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.pclk)
            if dut.s_apb_psel.value == 1 and dut.s_apb_penable.value == 1 and dut.s_apb_pready.value == 1:
                self.last_slverr = int(dut.s_apb_pslverr.value)

    async def reset_both(self):
        self.dut.rst_ni.value = 0
        self.dut.prst_ni.value = 0
        await ClockCycles(self.dut.clk, 10)
        await ClockCycles(self.dut.pclk, 4)
        self.dut.rst_ni.value = 1
        self.dut.prst_ni.value = 1
        self.model.reset_core()
        await ClockCycles(self.dut.pclk, 2)

    # ACCESSES
    async def write(self, offset, data, strb=0xF):
        expect_error = self.model.write(offset, data, strb)
        await self.apb.write(offset, data, strb=strb, error_expected=expect_error)
        if offset == rm.BY_NAME["PART_COMMIT"].offset and self.window_tied and not expect_error:
            self.model.window_end()
        return expect_error

    async def read(self, offset):
        expected, expect_error = self.model.read(offset)
        value = await self.apb.read(offset, error_expected=expect_error)
        value = int.from_bytes(value, "little")
        if not expect_error:
            assert value == expected, f"read 0x{offset:03x}: 0x{value:08x}, expected 0x{expected:08x}"
        return value

    async def read_all(self):
        for reg in rm.REGISTERS:
            await self.read(reg.offset)

    # OUTPUTS
    def check_outputs(self):
        cfg = rm.unpack(int(self.dut.cfg.value), rm.CFG_FIELDS)
        expected = self.model.expected_cfg()
        for name, value in expected.items():
            assert cfg[name] == value, f"cfg.{name} = {cfg[name]}, expected {value}"
        parts = int(self.dut.part_cfg.value)
        for part in range(rm.NUM_PART):
            word = (parts >> (part * rm.PART_WIDTH)) & ((1 << rm.PART_WIDTH) - 1)
            got = rm.unpack(word, rm.PART_LAYOUT)
            assert got == self.model.expected_part(part), f"part_cfg[{part}] = {got}"
        scrub = self.model.expected_scrub()
        assert int(self.dut.scrub_enable.value) == scrub["enable"], "scrub enable"
        assert int(self.dut.scrub_interval.value) == scrub["interval"], "scrub interval"

    def cfg_snapshot(self):
        return int(self.dut.cfg.value), int(self.dut.part_cfg.value)

    # ABANDONED TRANSFERS
    def drop_master(self):
        """Stop the master as its own reset would, leaving the bus idle."""
        self.apb._run_coroutine_obj.kill()
        self.apb.clear()
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
            getattr(self.dut, "s_apb_" + name).value = 0

    def restart_master(self):
        self.apb._restart()
        self.apb._idle.set()


def legal_value(reg, rng):
    value = rng.getrandbits(32)
    if reg.name == "TIM_CAS":
        value = (value & ~0xFFFF) | rng.randint(*rm.CWL_RANGE) << 8 | rng.randint(*rm.CL_RANGE)
    if reg.name == "ADDR_MAP":
        value = (value & ~0x1F) | rng.randint(*rm.ROW_BITS_RANGE)
    if reg.name == "RH_CFG":
        value = (value & ~0x3FFF) | rng.randint(*rm.RH_THRESHOLD_RANGE)
    if reg.name == "SCHED_WM":
        high = rng.randint(*rm.WM_HIGH_RANGE)
        low = rng.randint(0, high - 1)
        value = (value & ~0x7F7F7F) | rng.randint(0, high - low) << 16 | low << 8 | high
    if reg.name == "CTRL":
        value &= ~1
    if reg.name.startswith("PART_CFG"):
        value &= ~(0x3F << 18)
        if not rm.part_limits_legal(value):
            value |= 1 << 24 | 1 << 11
    return value


# REGISTER TESTS
@cocotb.test()
async def reset_values(dut):
    env = Env(dut)
    await env.reset_both()
    await env.read_all()
    env.check_outputs()


@cocotb.test()
async def register_access(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED)
    for reg in rm.REGISTERS:
        if reg.access in ("RW", "RWL", "STAGED"):
            for pattern in (0xFFFF_FFFF, 0, legal_value(reg, rng)):
                if reg.name == "CTRL":
                    pattern &= ~1
                await env.write(reg.offset, pattern)
                await env.read(reg.offset)
                env.check_outputs()
            await env.write(reg.offset, legal_value(reg, rng))
        elif reg.access == "RO":
            await env.write(reg.offset, 0xFFFF_FFFF)
            await env.read(reg.offset)
    await env.read_all()
    env.check_outputs()


@cocotb.test()
async def slave_errors(dut):
    env = Env(dut)
    await env.reset_both()

    # Unmapped and misaligned offsets
    for offset in (0x014, 0x018, 0x01C, 0x03C, 0x044 + 1, 0x058, 0x05C, 0x068, 0x0C0, 0x0FC, 0x130,
                   0x1FC, 0x204, 0x3FC, 0x428, 0x430, 0x434, 0x438, 0x43C, 0x402, 0x7F0, 0x7FC, 0x800, 0xFFC):
        assert await env.write(offset, 0x1234_5678)
        await env.read(offset)

    # Partial strobes have no effect
    for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
        assert await env.write(rm.BY_NAME["SCHED_WM"].offset, 0x0011_2233, strb=strb)
        assert await env.write(rm.BY_NAME["TIM_ACT"].offset, 0x0102_0304, strb=strb)
    await env.read(rm.BY_NAME["SCHED_WM"].offset)

    # CL, CWL and ROW_BITS limits
    cas = rm.BY_NAME["TIM_CAS"].offset
    for cl, cwl in ((31, 40), (81, 40), (42, 31), (42, 73), (0, 0), (255, 255), (32, 32), (80, 72)):
        error = await env.write(cas, (20 << 24) | (78 << 16) | (cwl << 8) | cl)
        assert error == (not (32 <= cl <= 80 and 32 <= cwl <= 72))
        await env.read(cas)
    amap = rm.BY_NAME["ADDR_MAP"].offset
    for row_bits in (9, 17, 31, 0, 10, 16):
        await env.write(amap, 0x100 | row_bits)
        await env.read(amap)

    # RH_THRESHOLD limits
    rh_cfg = rm.BY_NAME["RH_CFG"].offset
    for value in (0, 16384, 0xFFFF, 1, 2, 16383, 0xFFFF_C001, 0x4002, 4096):
        error = await env.write(rh_cfg, value)
        assert error == (not 2 <= value & 0x3FFF <= 16383)
        await env.read(rh_cfg)
    # Watermark ranges: WM_HIGH 1 to 63, WM_LOW below it, MIN_WR_BATCH up to WM_HIGH - WM_LOW
    wm = rm.BY_NAME["SCHED_WM"].offset
    cases = [
        (0, 0, 0, True), (1, 0, 0, False), (1, 0, 1, False), (1, 0, 2, True), (63, 0, 63, False),
        (64, 0, 8, True), (127, 16, 8, True), (40, 40, 0, True), (40, 41, 0, True),
        (40, 16, 24, False), (40, 16, 25, True), (63, 62, 1, False), (63, 62, 2, True), (63, 127, 0, True),
    ]
    for high, low, batch, illegal in cases:
        env.check_outputs()
        error = await env.write(wm, (batch << 16) | (low << 8) | high)
        assert error == illegal, f"SCHED_WM {high}/{low}/{batch}: PSLVERR expected {illegal}"
        await env.read(wm)
        env.check_outputs()

    # Locked while enabled
    await env.write(rm.BY_NAME["CTRL"].offset, 1)
    for reg in rm.REGISTERS:
        if reg.access == "RWL":
            assert await env.write(reg.offset, legal_value(reg, random.Random(1)))
    await env.write(rm.BY_NAME["SCHED_PAGE"].offset, 0x0000_0A05)
    await env.write(rm.BY_NAME["PART_CFG0"].offset, 0x1234_5678 & ~(0x3F << 18))
    await env.write(rm.BY_NAME["CTRL"].offset, 0)
    await env.write(rm.BY_NAME["TIM_REFI"].offset, 5000)
    await env.read_all()
    env.check_outputs()


@cocotb.test()
async def interrupts(dut):
    env = Env(dut)
    await env.reset_both()
    int_status = rm.BY_NAME["INT_STATUS"].offset
    int_enable = rm.BY_NAME["INT_ENABLE"].offset
    # Each event sets its own bit and nothing else
    events = [(dut.ue_event, 1 << 0), (dut.poisoned_fill, 1 << 2)]

    for signal, bits in events:
        await RisingEdge(dut.clk)
        signal.value = 1
        await RisingEdge(dut.clk)
        signal.value = 0
        env.model.int_status |= bits
        await env.read(int_status)
        await ClockCycles(dut.clk, 3)
        assert dut.irq.value == 0

    await env.write(int_enable, 0x4)
    await ClockCycles(dut.clk, 3)
    assert dut.irq.value == 1
    await env.write(int_status, 0x4)
    await ClockCycles(dut.clk, 3)
    assert dut.irq.value == 0
    await env.read(int_status)

    # PHY fatal is a level and sets its status bit once
    await RisingEdge(dut.clk)
    dut.phy_fatal.value = 1
    env.model.phy_fatal = 1
    env.model.int_status |= 1 << 3
    await ClockCycles(dut.clk, 2)
    await env.read(rm.BY_NAME["STATUS"].offset)
    await env.read(int_status)
    await env.write(int_enable, 0x8)
    await ClockCycles(dut.clk, 3)
    assert dut.irq.value == 1
    await env.write(int_status, 0x8)
    await env.read(int_status)
    await ClockCycles(dut.clk, 3)
    assert dut.irq.value == 0

    # An event in the cycle of the clear wins
    await env.write(int_enable, 0xF)
    dut.init_done.value = 1
    env.model.init_done = 1
    await env.read(rm.BY_NAME["STATUS"].offset)
    await env.write(int_status, 0xF)
    await env.read(int_status)


@cocotb.test()
async def partition_commit(dut):
    env = Env(dut, window_end=0)
    await env.reset_both()
    commit = rm.BY_NAME["PART_COMMIT"].offset
    status = rm.BY_NAME["STATUS"].offset

    async def window_end():
        await RisingEdge(dut.clk)
        dut.window_end.value = 1
        await RisingEdge(dut.clk)
        dut.window_end.value = 0
        env.model.window_end()
        await ClockCycles(dut.clk, 2)

    # Accepted commit of staged values
    for part in range(rm.NUM_PART):
        word = (200 - part) << 24 | (3 << 18) | (90 << 11) | (part << 4) | (part % 15 + 1)
        await env.write(rm.BY_NAME[f"PART_CFG{part}"].offset, word)
    env.check_outputs()
    await env.write(commit, 1)
    await env.read(commit)
    await env.read(status)
    await ClockCycles(dut.clk, 20)
    env.check_outputs()
    await window_end()
    env.check_outputs()
    await env.read(commit)
    await env.read(status)

    # Reserves above the limit are refused
    await env.write(rm.BY_NAME["PART_CFG5"].offset, (255 << 24) | (16 << 18) | (100 << 11) | 1)
    assert env.model.staged_reserve_sum() == 61
    await env.write(commit, 1)
    await window_end()
    env.check_outputs()
    await env.read(status)
    await env.read(commit)

    # A floor above the ceiling is refused, while a floor equal to it is accepted
    await env.write(rm.BY_NAME["PART_CFG5"].offset, (255 << 24) | (15 << 18) | (100 << 11) | (40 << 4) | 1)
    await env.write(rm.BY_NAME["PART_CFG9"].offset, (255 << 24) | (3 << 18) | (30 << 11) | (31 << 4) | 10)
    assert env.model.staged_floor_above_ceiling()
    await env.write(commit, 1)
    await window_end()
    env.check_outputs()
    await env.read(status)
    await env.write(rm.BY_NAME["PART_CFG9"].offset, (255 << 24) | (3 << 18) | (30 << 11) | (30 << 4) | 10)
    assert not env.model.staged_floor_above_ceiling()

    # A write of zero does not start a commit
    await env.write(commit, 0)
    await env.read(commit)

    # CEIL_PCT 0 and ACT_LIMIT 0 are refused, and the staged word keeps its value
    part9 = rm.BY_NAME["PART_CFG9"].offset
    assert await env.write(part9, (255 << 24) | (3 << 18) | (0 << 11) | 10)
    assert await env.write(part9, (0 << 24) | (3 << 18) | (30 << 11) | (30 << 4) | 10)
    await env.read(part9)
    assert not await env.write(part9, (1 << 24) | (3 << 18) | (1 << 11) | 10)
    await env.write(part9, (255 << 24) | (3 << 18) | (30 << 11) | (30 << 4) | 10)

    # Exactly the limit is accepted and clears the refusal
    await env.write(rm.BY_NAME["PART_CFG5"].offset, (255 << 24) | (15 << 18) | (100 << 11) | 1)
    assert env.model.staged_reserve_sum() == 60
    await env.write(commit, 1)
    await window_end()
    env.check_outputs()
    await env.read(status)


@cocotb.test()
async def random_traffic(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED + 7)
    offsets = [reg.offset for reg in rm.REGISTERS] + [0x014, 0x03C, 0x0C0, 0x7FC, 0x022]
    for _ in range(400):
        offset = rng.choice(offsets)
        reg = rm.BY_OFFSET.get(offset)
        if rng.random() < 0.5:
            await env.read(offset)
            continue
        data = legal_value(reg, rng) if reg is not None and rng.random() < 0.8 else rng.getrandbits(32)
        if reg is not None and reg.name == "CTRL":
            data = rng.getrandbits(4)
        if reg is not None and reg.name.startswith("PART_CFG"):
            data |= rng.choice((0, 3, 4, 5)) << 18
        strb = 0xF if rng.random() < 0.9 else rng.getrandbits(4)
        await env.write(offset, data, strb)
        env.check_outputs()
    await env.read_all()


# ERROR LOG TESTS
async def decode(env, ce=0, ue=0, source=0, device=0, syndrome=0, addr=0, lost=0):
    """Present one decoder output for one cycle and apply it to the model."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.dec_valid.value = 1
    dut.dec_ce.value = ce
    dut.dec_ue.value = ue
    dut.dec_kind.value = source
    dut.dec_device.value = device
    dut.dec_syndrome.value = syndrome
    dut.dec_addr.value = addr
    dut.dec_lost.value = lost
    await RisingEdge(dut.clk)
    for name in DEC_INPUTS:
        getattr(dut, name).value = 0
    env.model.decode(ce, ue, source, device, syndrome, addr, bool(lost))
    await ClockCycles(dut.clk, 3)


def random_addr(rng):
    return rm.dram_addr(rng.getrandbits(1), rng.getrandbits(3), rng.getrandbits(2), rng.getrandbits(16),
                        rng.getrandbits(7))


async def read_log(env):
    for name in ("ECC_CE_COUNT", "ECC_UE_COUNT", "ECC_CE_ADDR", "ECC_CE_INFO", "ECC_UE_ADDR", "ECC_UE_INFO",
                 "INT_STATUS"):
        await env.read(rm.BY_NAME[name].offset)


@cocotb.test()
async def error_log_capture(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED + 19)
    clear = rm.BY_NAME["ECC_LOG_CLEAR"].offset
    await read_log(env)

    # Every CE replaces the last one, only the first UE is kept
    for _ in range(6):
        await decode(env, ce=1, source=rng.choice((0, 1)), device=rng.randrange(10),
                     syndrome=rng.getrandbits(16), addr=random_addr(rng))
        await read_log(env)
    for lost in (0, 0, 1):
        await decode(env, ue=1, source=rng.choice((0, 1)), syndrome=rng.getrandbits(16) | 1,
                     addr=random_addr(rng), lost=lost)
        await read_log(env)

    # A decoder output with neither flag changes nothing
    await decode(env, syndrome=0x1234, addr=random_addr(rng))
    await read_log(env)

    # Each clear bit alone
    for bits in (1, 2, 4, 8):
        await env.write(clear, bits)
        await read_log(env)
    await env.read(clear)

    # A lost burst is logged with a zero syndrome, and a scrub source is kept as given
    await decode(env, ue=1, source=2, syndrome=0xBEEF, addr=random_addr(rng), lost=1)
    await decode(env, ce=1, source=2, device=9, syndrome=0x0102, addr=random_addr(rng))
    await read_log(env)
    await env.write(clear, 0xF)
    await read_log(env)


@cocotb.test()
async def ce_threshold_interrupt(dut):
    env = Env(dut)
    await env.reset_both()
    threshold = rm.BY_NAME["ECC_CE_THRESHOLD"].offset
    int_status = rm.BY_NAME["INT_STATUS"].offset
    int_enable = rm.BY_NAME["INT_ENABLE"].offset
    clear = rm.BY_NAME["ECC_LOG_CLEAR"].offset

    # A zero threshold never fires
    for _ in range(3):
        await decode(env, ce=1, device=2)
    await read_log(env)

    # Fires once, on the CE that reaches the threshold
    await env.write(clear, 1)
    await env.write(threshold, 3)
    await env.write(int_enable, 0x2)
    for _ in range(2):
        await decode(env, ce=1, device=3)
    await env.read(int_status)
    assert dut.irq.value == 0
    await decode(env, ce=1, device=3)
    await env.read(int_status)
    await ClockCycles(dut.clk, 3)
    assert dut.irq.value == 1
    await env.write(int_status, 0x2)
    await ClockCycles(dut.clk, 3)
    assert dut.irq.value == 0
    await decode(env, ce=1, device=3)
    await env.read(int_status)

    # A threshold below the count waits for a clear
    await env.write(threshold, 2)
    await decode(env, ce=1)
    await env.read(int_status)
    await env.write(clear, 1)
    await decode(env, ce=1)
    await decode(env, ce=1)
    await env.read(int_status)
    await env.write(int_status, 0xF)

    # UE sets its own bit
    await decode(env, ue=1, syndrome=0x00FF)
    await env.read(int_status)


@cocotb.test()
async def error_counts_saturate(dut):
    env = Env(dut)
    await env.reset_both()
    await env.write(rm.BY_NAME["ECC_CE_THRESHOLD"].offset, 0xFFFF)
    for flag in ("dec_ce", "dec_ue"):
        await RisingEdge(dut.clk)
        dut.dec_valid.value = 1
        getattr(dut, flag).value = 1
        await ClockCycles(dut.clk, rm.ECC_COUNT_MAX + 5)
        dut.dec_valid.value = 0
        getattr(dut, flag).value = 0
        for _ in range(rm.ECC_COUNT_MAX + 5):
            env.model.decode(flag == "dec_ce", flag == "dec_ue")
        await ClockCycles(dut.clk, 3)
        await read_log(env)


# COUNTER TESTS
def drive_perf(dut, events):
    """Drive one cycle of counter events, as taken by PerfCounters.cycle."""
    dut.rd_accept.value = int(events["rd"] is not None)
    dut.rd_part.value = events["rd"] or 0
    dut.wr_accept.value = int(events["wr"] is not None)
    dut.wr_part.value = events["wr"] or 0
    dut.capped.value = events["capped"]
    valid = cmd = part = charged = kind = idx = 0
    for lane, lane_cmd, lane_part, lane_charged, lane_kind, lane_idx in events["lanes"]:
        valid |= 1 << lane
        cmd |= lane_cmd << (4 * lane)
        part |= lane_part << (4 * lane)
        charged |= lane_charged << lane
        kind |= lane_kind << (2 * lane)
        idx |= lane_idx << (6 * lane)
    dut.issue_valid.value = valid
    dut.issue_cmd.value = cmd
    dut.issue_part.value = part
    dut.issue_charged.value = charged
    dut.issue_kind.value = kind
    dut.issue_idx.value = idx


def random_events(rng):
    lanes = []
    for lane in range(NUM_LANE):
        if rng.random() < 0.6:
            cmd = rng.choice((rm.CMD_RD, rm.CMD_WR) if lane == 0 else (rm.CMD_ACT, rm.CMD_PRE, 5, 7))
            idx = rm.WQ_SCRUB_IDX if rng.random() < 0.1 else rng.randrange(64)
            lanes.append((lane, cmd, rng.randrange(16), rng.getrandbits(1), rng.randrange(3), idx))
    return {
        "rd": rng.randrange(16) if rng.random() < 0.5 else None,
        "wr": rng.randrange(16) if rng.random() < 0.5 else None,
        "capped": rng.getrandbits(16) if rng.random() < 0.3 else 0,
        "lanes": lanes,
    }


async def run_perf(env, rng, cycles):
    dut = env.dut
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        events = random_events(rng)
        drive_perf(dut, events)
        env.model.perf.cycle(events["rd"], events["wr"], events["lanes"], events["capped"], **env.model.costs())
    await FallingEdge(dut.clk)
    drive_perf(dut, {"rd": None, "wr": None, "capped": 0, "lanes": []})
    await ClockCycles(dut.clk, 4)


async def read_counters(env):
    for part in range(rm.NUM_PART):
        for index in range(rm.PERF_WORDS):
            await env.read(rm.perf_offset(part, index))
            await env.read(rm.perf_offset(part, index, high=True))


@cocotb.test()
async def partition_counters(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED + 23)
    await read_counters(env)
    await run_perf(env, rng, 400)
    await read_counters(env)

    # Other costs apply from the next window boundary, every cycle here
    await env.write(rm.BY_NAME["ACCT_COST"].offset, (3 << 8) | 200)
    await ClockCycles(dut.clk, 3)
    await run_perf(env, rng, 300)
    await read_counters(env)

    # Writes to the maximum fail, the clear zeroes every counter
    assert await env.write(rm.perf_offset(4, rm.PERF_MAX_RD_LAT), 0)
    assert await env.write(rm.perf_offset(4, rm.PERF_MAX_RD_LAT, high=True), 0)
    await env.write(rm.BY_NAME["PERF_CTRL"].offset, 0)
    await env.read(rm.perf_offset(4, 2))
    await env.write(rm.BY_NAME["PERF_CTRL"].offset, 1)
    await read_counters(env)
    await env.read(rm.BY_NAME["PERF_CTRL"].offset)


@cocotb.test()
async def counter_snapshot(dut):
    env = Env(dut)
    await env.reset_both()
    part, index = 5, rm.PERF_NAMES.index("dram_time")

    # Start one counter just below a carry into the high half
    start = (0x1234 << 32) | 0xFFFF_FF00
    await env.write(rm.perf_offset(part, index, high=True), start >> 32)
    await env.write(rm.perf_offset(part, index), start & 0xFFFF_FFFF)
    assert env.model.perf.counts[part][index] == start

    # The high half read after the carry still belongs to the low half read before it
    await env.read(rm.perf_offset(part, index))
    for _ in range(40):
        await FallingEdge(dut.clk)
        events = {"rd": None, "wr": None, "capped": 0, "lanes": [(0, rm.CMD_RD, part, 0, 0, 0)]}
        drive_perf(dut, events)
        env.model.perf.cycle(None, None, events["lanes"], 0, **env.model.costs())
    await FallingEdge(dut.clk)
    drive_perf(dut, {"rd": None, "wr": None, "capped": 0, "lanes": []})
    await ClockCycles(dut.clk, 4)
    assert env.model.perf.counts[part][index] >> 32 == 0x1235
    value = await env.read(rm.perf_offset(part, index, high=True))
    assert value == 0x1234

    # Any low half read moves the snapshot
    await env.read(rm.perf_offset(part, index))
    await env.read(rm.perf_offset(part, index, high=True))
    await env.read(rm.perf_offset(0, 0))
    await env.read(rm.perf_offset(part, index, high=True))


async def preset(env, part, index, value):
    await env.write(rm.perf_offset(part, index, high=True), value >> 32)
    await env.write(rm.perf_offset(part, index), value & 0xFFFF_FFFF)


async def drive_column_commands(env, part, cycles):
    """One charged RD of the partition per cycle, 8 DRAM clocks each."""
    dut = env.dut
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        events = {"rd": part, "wr": None, "capped": 0, "lanes": [(0, rm.CMD_RD, part, 0, 0, 0)]}
        drive_perf(dut, events)
        env.model.perf.cycle(events["rd"], None, events["lanes"], 0, **env.model.costs())
    await FallingEdge(dut.clk)
    drive_perf(dut, {"rd": None, "wr": None, "capped": 0, "lanes": []})
    await ClockCycles(dut.clk, 4)


@cocotb.test()
async def counter_preset(dut):
    env = Env(dut)
    await env.reset_both()
    reads, dram_time = rm.PERF_NAMES.index("reads"), rm.PERF_NAMES.index("dram_time")

    # Both halves, then counting on from the preset across bit 32 and across the wrap at 2^48
    await preset(env, 3, reads, (0x00AB << 32) | 0xFFFF_FFF0)
    await preset(env, 3, dram_time, (1 << 48) - 0x40)
    await drive_column_commands(env, 3, 20)
    assert env.model.perf.counts[3][reads] == (0x00AC << 32) | 0x4
    assert env.model.perf.counts[3][dram_time] == 20 * rm.RD_WR_COST - 0x40
    await read_counters(env)

    # A low half alone loads a value below 2^32, because the staged half returns to zero
    await env.write(rm.perf_offset(3, reads), 0x55)
    await env.read(rm.perf_offset(3, reads))
    assert await env.read(rm.perf_offset(3, reads, high=True)) == 0

    # The staged half is shared, and the next low-half write of any counter takes it
    await env.write(rm.perf_offset(9, rm.PERF_NAMES.index("capped"), high=True), 0xFFFF_0077)
    await env.write(rm.perf_offset(12, rm.PERF_NAMES.index("acts")), 0x1000)
    assert env.model.perf.counts[12][rm.PERF_NAMES.index("acts")] == (0x77 << 32) | 0x1000
    await env.write(rm.perf_offset(12, rm.PERF_NAMES.index("writes")), 0x2000)
    await read_counters(env)

    # Writes leave the read snapshot alone
    await env.read(rm.perf_offset(3, dram_time))
    await preset(env, 7, reads, 0x4321_0000_0001)
    await env.write(rm.perf_offset(3, dram_time, high=True), 0x9)
    await env.read(rm.perf_offset(3, dram_time, high=True))
    await env.write(rm.perf_offset(3, dram_time), 0)
    await env.read(rm.perf_offset(7, reads, high=True))

    # Partial strobes, the maximum and the holes refuse writes and change nothing
    assert await env.write(rm.perf_offset(7, reads), 0x1, strb=0x3)
    assert await env.write(rm.perf_offset(7, reads, high=True), 0x1, strb=0x1)
    assert await env.write(rm.perf_offset(7, rm.PERF_MAX_RD_LAT), 0x1)
    for hole in (6, 7):
        assert await env.write(rm.PERF_BASE + 64 * 7 + 8 * hole, 0x1)
    await env.write(rm.perf_offset(7, reads), 0x2)
    await read_counters(env)

    # CLEAR zeroes a preset counter
    await env.write(rm.BY_NAME["PERF_CTRL"].offset, 1)
    await read_counters(env)


@cocotb.test()
async def counter_preset_meets_events(dut):
    """Events counted in the cycle of the load add to the loaded value, and earlier ones are overwritten."""
    env = Env(dut)
    await env.reset_both()
    await ClockCycles(dut.clk, 4)  # the core reset leaves its synchronizer
    rng = random.Random(SEED + 31)
    part, reads, dram_time = 6, rm.PERF_NAMES.index("reads"), rm.PERF_NAMES.index("dram_time")
    load = dut.regs_perf_load
    for trial in range(6):
        value = rng.getrandbits(48)
        driven = []  # partitions with a READS event and their charge, by cycle
        stop = Event()
        loads = []

        async def events():
            cycle = 0
            while not stop.is_set():
                await FallingEdge(dut.clk)
                if int(load.value) >> PERF_LOAD_VALID_BIT & 1:
                    loads.append(cycle)
                hit = rng.random() < 0.7
                drive_perf(dut, {"rd": part if hit else None, "wr": None, "capped": 0,
                                 "lanes": [(0, rm.CMD_RD, part, 0, 0, 0)] if hit else []})
                driven.append(hit)
                cycle += 1
            await FallingEdge(dut.clk)
            drive_perf(dut, {"rd": None, "wr": None, "capped": 0, "lanes": []})

        runner = cocotb.start_soon(events())
        await ClockCycles(dut.clk, rng.randrange(1, 12))
        before = list(env.model.perf.counts[part])
        await preset(env, part, reads, value)
        await ClockCycles(dut.clk, rng.randrange(1, 12))
        stop.set()
        await runner
        await ClockCycles(dut.clk, 4)

        # The load is seen in cycle L, and the events of cycle L - 1 are the ones counted with it
        assert len(loads) == 1, f"trial {trial}: {len(loads)} loads seen"
        first = loads[0] - 1
        expected = (value + sum(driven[first:])) % (1 << rm.PERF_WIDTH)
        counted_time = (before[dram_time] + rm.RD_WR_COST * sum(driven)) % (1 << rm.PERF_WIDTH)
        env.model.perf.counts[part][reads] = expected
        env.model.perf.counts[part][dram_time] = counted_time
        assert 0 < sum(driven[first:]) < sum(driven), f"trial {trial}: no events on both sides of the load"
        await env.read(rm.perf_offset(part, reads))
        await env.read(rm.perf_offset(part, reads, high=True))
        await env.read(rm.perf_offset(part, dram_time))
        await env.read(rm.perf_offset(part, dram_time, high=True))


# PATROL SCRUB REGISTER TESTS
@cocotb.test()
async def scrub_registers(dut):
    env = Env(dut)
    await env.reset_both()
    ctrl = rm.BY_NAME["SCRUB_CTRL"].offset
    interval = rm.BY_NAME["SCRUB_INTERVAL"].offset
    pos = rm.BY_NAME["SCRUB_POS"].offset
    passes = rm.BY_NAME["SCRUB_PASSES"].offset
    for name in ("SCRUB_CTRL", "SCRUB_INTERVAL", "SCRUB_POS", "SCRUB_PASSES"):
        await env.read(rm.BY_NAME[name].offset)

    pulses = []

    async def watch_pulses():
        while True:
            await RisingEdge(dut.clk)
            if dut.scrub_pos_write.value == 1:
                pulses.append(int(dut.scrub_pos_out.value))

    watcher = cocotb.start_soon(watch_pulses())

    # Enable and interval, reserved bits dropped
    await env.write(ctrl, 0xFFFF_FFFF)
    await env.write(interval, 0xFFFF_FFFF)
    await env.read(ctrl)
    await env.read(interval)
    env.check_outputs()
    await env.write(interval, 0x00AB_CDEF)
    await env.write(ctrl, 0x0000_0002)
    await env.read(interval)
    await env.read(ctrl)
    env.check_outputs()
    assert not pulses, "a write to another scrub register moved the position"

    # Each SCRUB_POS write is one pulse with the written line
    for line in (0x1234_5678, 0, rm.SCRUB_LINE_MASK, 0xE000_0001):
        await env.write(pos, line)
        await env.read(pos)
    assert pulses == [0x1234_5678 & rm.SCRUB_LINE_MASK, 0, rm.SCRUB_LINE_MASK, 1], f"pulses {pulses}"

    # SCRUB_POS reads the scrub unit's own position, not the last write
    for _ in range(5):
        await FallingEdge(dut.clk)
        dut.scrub_step.value = 1
        env.model.scrub_step()
    await FallingEdge(dut.clk)
    dut.scrub_step.value = 0
    await env.read(pos)

    # SCRUB_PASSES is read only and shows the unit's count
    for count in (1, 0x1234, 0xFFFF):
        dut.scrub_passes.value = count
        env.model.scrub_passes = count
        await env.read(passes)
        assert await env.write(passes, 0)
        await env.read(passes)
    assert len(pulses) == 4

    # A core reset zeroes every scrub register
    dut.rst_ni.value = 0
    dut.scrub_passes.value = 0
    await ClockCycles(dut.clk, 5)
    dut.rst_ni.value = 1
    env.model.reset_core()
    await ClockCycles(dut.clk, 5)
    await env.read_all()
    env.check_outputs()
    watcher.cancel()


# MAXIMUM READ LATENCY TESTS
def latency_schedule(rng, start, count):
    """Random reads as the front end hands them over: (AR cycle, hold, alloc cycle, done cycle, index, part).

    No AR is accepted while one is held, a read is allocated in the cycle after it leaves the hold
    stage, and an index is reused only after its read has completed.
    """
    reads = []
    free_from = [start] * 60
    done_cycles = set()
    cycle = start
    for _ in range(count):
        ar = cycle + rng.choice((0, 0, 0, 1, 2, 7))
        hold = rng.choice((0, 0, 0, 0, 1, 2, 9))
        alloc = ar + hold + 1
        idx = min(range(60), key=lambda index: free_from[index])
        if free_from[idx] > alloc:
            shift = free_from[idx] - alloc
            ar, alloc = ar + shift, alloc + shift
        done = alloc + rng.choice((2, 3, 5, 20, 70, 300, 1000))
        while done in done_cycles:
            done += 1
        done_cycles.add(done)
        free_from[idx] = done + 3
        reads.append((ar, alloc, done, idx, rng.randrange(16)))
        cycle = alloc
    return reads


async def skip_cycles(dut, count):
    """Move on by count falling edges of clk, with a timer over long idle stretches."""
    if count > 16:
        await Timer(count * CLK_PS - CLK_PS // 4, unit="ps")
        await FallingEdge(dut.clk)
    else:
        await ClockCycles(dut.clk, count, FallingEdge)


async def run_reads(env, reads):
    """Drive the read events cycle by cycle from falling edges and apply each completion to the model."""
    dut = env.dut
    events = {}
    for ar, alloc, done, idx, part in reads:
        events.setdefault(ar, {})["ar"] = True
        events.setdefault(alloc, {})["alloc"] = idx
        events.setdefault(done, {})["done"] = (idx, part)
        assert "latency" not in events[done]
        events[done]["latency"] = (part, done - ar)
    now = 0
    await FallingEdge(dut.clk)
    for cycle in sorted(events):
        if cycle > now:
            await ClockCycles(dut.clk, 1, FallingEdge)
            now += 1
            for name in ("ar_handshake", "alloc_valid", "r_done"):
                getattr(dut, name).value = 0
            if cycle > now:
                await skip_cycles(dut, cycle - now)
                now = cycle
        event = events[cycle]
        dut.ar_handshake.value = int("ar" in event)
        dut.alloc_valid.value = int("alloc" in event)
        dut.alloc_idx.value = event.get("alloc", 0)
        dut.r_done.value = int("done" in event)
        dut.r_done_idx.value = event.get("done", (0, 0))[0]
        dut.r_done_part.value = event.get("done", (0, 0))[1]
        if "latency" in event:
            env.model.perf.read_done(*event["latency"])
    await ClockCycles(dut.clk, 1, FallingEdge)
    for name in ("ar_handshake", "alloc_valid", "r_done"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, 5)


async def read_max_latency(env):
    for part in range(rm.NUM_PART):
        await env.read(rm.perf_offset(part, rm.PERF_MAX_RD_LAT))
        await env.read(rm.perf_offset(part, rm.PERF_MAX_RD_LAT, high=True))


@cocotb.test()
async def max_read_latency(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED + 29)
    await read_max_latency(env)

    # Short reads in every partition, held and overlapping
    await run_reads(env, latency_schedule(rng, 10, 400))
    await read_max_latency(env)

    # The high half of the maximum is zero, and reading its low half latches zero
    part, index = 2, rm.PERF_NAMES.index("reads")
    await env.read(rm.perf_offset(part, index))
    await env.read(rm.perf_offset(part, rm.PERF_MAX_RD_LAT))
    value = await env.read(rm.perf_offset(part, rm.PERF_MAX_RD_LAT, high=True))
    assert value == 0

    # The clear zeroes every maximum, and the next read sets it again
    await env.write(rm.BY_NAME["PERF_CTRL"].offset, 1)
    await read_max_latency(env)
    await run_reads(env, [(5, 6, 47, 9, 13)])
    await read_max_latency(env)
    assert env.model.perf.max_rd_lat[13] == 42


@cocotb.test()
async def max_read_latency_saturates(dut):
    env = Env(dut)
    await env.reset_both()
    limit = rm.RD_LAT_MAX

    # Latencies around the 16-bit range and past two and three of its spans. The
    # long holds keep a read before its index across the stamp's wrap.
    reads = [
        (10, 11, 10 + limit, 0, 3),
        (11, 12, 11 + limit + 1, 1, 4),
        (12, 13, 12 + limit - 1, 2, 5),
        (13, 14, 13 + 3 * limit, 3, 6),
        (14, 15, 14 + 2 * limit + 2, 4, 7),
        (16, 17, 16 + 2 * limit + 1, 5, 8),
        (20, 20 + 30_001, 20 + 60_000, 6, 9),
        (40_000, 80_001, 110_000, 7, 10),
        (90_000, 160_001, 160_005, 8, 11),
        (160_001, 160_002, 160_012, 9, 3),
        (160_002, 160_003, 160_100, 10, 12),
    ]
    await run_reads(env, reads)
    assert env.model.perf.max_rd_lat[3:13] == [limit, limit, limit - 1, limit, limit, limit, 60_000, limit,
                                               limit, 98]
    await read_max_latency(env)


# RESET TESTS
async def few_transfers(env, count, rng):
    """Run count writes that each change a register, ending with CTRL.ENABLE set."""
    wm = rm.BY_NAME["SCHED_WM"].offset
    for index in range(count - 1):
        await env.write(wm, (4 << 16) | (16 << 8) | (24 + index + rng.randint(0, 9)))
    await env.write(rm.BY_NAME["CTRL"].offset, 1)


async def hold_and_watch(env, cycles):
    """Return True when the configuration outputs stayed still for the given core cycles."""
    before = env.cfg_snapshot()
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
        if env.cfg_snapshot() != before:
            return False
    return True


async def first_cycle_access(env, clock):
    """Start an access at the first clock edge after a reset release."""
    await RisingEdge(clock)
    await env.read(rm.BY_NAME["VERSION"].offset)
    await env.write(rm.BY_NAME["RH_CFG"].offset, 0x0000_1234)
    await env.read(rm.BY_NAME["RH_CFG"].offset)
    await env.read_all()
    env.check_outputs()


@cocotb.test()
async def core_reset_alone(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED + 11)
    for count in (1, 2, 3, 4):
        await few_transfers(env, count, rng)
        env.check_outputs()

        await Timer(rng.randint(1, 5000), unit="ps")
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk, rng.randint(2, 20))
        dut.rst_ni.value = 1
        env.model.reset_core()
        assert await hold_and_watch(env, 300), "a transfer was replayed after the core reset"
        env.check_outputs()
        await first_cycle_access(env, dut.pclk)


@cocotb.test()
async def core_reset_mid_transfer(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED + 13)
    request = dut.u_regs.u_apb_slave.req_q
    for count in (1, 2, 3, 4):
        await few_transfers(env, count, rng)
        await env.write(rm.BY_NAME["CTRL"].offset, 0)

        # Core reset while the request is on its way, so the answer must be PSLVERR
        env.apb.write_nowait(rm.BY_NAME["CTRL"].offset, 1, error_expected=True)
        await RisingEdge(request)
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk, rng.randint(2, 30))
        dut.rst_ni.value = 1
        await env.apb.wait()
        env.model.reset_core()
        assert await hold_and_watch(env, 300), "a transfer was replayed after the core reset"
        env.check_outputs()
        await first_cycle_access(env, dut.pclk)

    # Core reset at any point of a write. A write that waited out a short reset
    # may take effect after it, but one answered with PSLVERR must leave nothing.
    env.apb.pslverr_present = False
    for _ in range(12):
        env.apb.write_nowait(rm.BY_NAME["CTRL"].offset, 1)
        await ClockCycles(dut.pclk, rng.randint(0, 10))
        await Timer(rng.randint(1, CLK_PS - 1), unit="ps")
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk, rng.randint(1, 8))
        dut.rst_ni.value = 1
        await env.apb.wait()
        await ClockCycles(dut.pclk, 2)
        env.model.reset_core()
        enabled = rm.unpack(int(dut.cfg.value), rm.CFG_FIELDS)["enable"]
        if env.last_slverr:
            assert not enabled, "a write answered with PSLVERR took effect"
        env.model.values["CTRL"] = enabled
        assert await hold_and_watch(env, 200), "a transfer was replayed after the core reset"
        env.check_outputs()
        await env.write(rm.BY_NAME["CTRL"].offset, 0)
    env.apb.pslverr_present = True
    await first_cycle_access(env, dut.pclk)

    # Accesses while the core is held in reset fail and change nothing
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk, 5)
    await env.apb.read(rm.BY_NAME["VERSION"].offset, error_expected=True)
    await env.apb.write(rm.BY_NAME["CTRL"].offset, 1, error_expected=True)
    await env.apb.write(rm.BY_NAME["SCHED_WM"].offset, 0x1234, error_expected=True)
    dut.rst_ni.value = 1
    env.model.reset_core()
    assert await hold_and_watch(env, 200)
    await first_cycle_access(env, dut.pclk)


@cocotb.test()
async def short_core_reset_first_access(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED + 19)
    wm = rm.BY_NAME["SCHED_WM"].offset

    # A core reset of 2 to 7 cycles at a random phase, then an access 0 to 2 pclk
    # cycles after the release. It must complete normally, and a write must land.
    for trial in range(40):
        await Timer(rng.randint(1, PCLK_PS), unit="ps")
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk, rng.randint(2, 7))
        dut.rst_ni.value = 1
        env.model.reset_core()
        for _ in range(rng.randint(0, 2)):
            await RisingEdge(dut.pclk)
        if trial % 2:
            await env.read(rm.BY_NAME["VERSION"].offset)
        else:
            await env.write(wm, (4 << 16) | (16 << 8) | (30 + trial))
            await env.read(wm)
        env.check_outputs()
    await first_cycle_access(env, dut.pclk)


@cocotb.test()
async def apb_reset_alone(dut):
    env = Env(dut)
    await env.reset_both()
    rng = random.Random(SEED + 17)
    wm = rm.BY_NAME["SCHED_WM"].offset
    for count in list(range(1, 7)) + [rng.randint(1, 3) for _ in range(30)]:
        await few_transfers(env, count, rng)
        await env.write(rm.BY_NAME["CTRL"].offset, 0)
        env.check_outputs()

        # Reset the APB side at a random point of a write
        old = env.model.values["SCHED_WM"]
        new = (7 << 16) | (3 << 8) | (50 + count)
        env.apb.write_nowait(wm, new)
        await ClockCycles(dut.pclk, rng.randint(0, 12))
        await Timer(rng.randint(1, PCLK_PS - 1), unit="ps")
        env.drop_master()
        dut.prst_ni.value = 0
        await ClockCycles(dut.pclk, rng.randint(1, 3))
        await FallingEdge(dut.pclk)
        dut.prst_ni.value = 1
        env.restart_master()

        # The abandoned write took effect or not, and nothing else moved. Once
        # the first access is answered the link is rebuilt, so it has settled.
        await RisingEdge(dut.pclk)
        await env.read(rm.BY_NAME["VERSION"].offset)
        landed = rm.unpack(int(dut.cfg.value), rm.CFG_FIELDS)["sched.wm_high"] == (new & 0x7F)
        env.model.values["SCHED_WM"] = new if landed else old
        env.check_outputs()
        await first_cycle_access(env, dut.pclk)
        assert await hold_and_watch(env, 200), "an access was invented after the APB reset"
        env.check_outputs()

    # APB reset between transfers, after odd and even counts
    for count in (1, 2):
        await few_transfers(env, count, rng)
        await env.write(rm.BY_NAME["CTRL"].offset, 0)
        before = env.cfg_snapshot()
        dut.prst_ni.value = 0
        await ClockCycles(dut.pclk, 3)
        dut.prst_ni.value = 1
        assert await hold_and_watch(env, 200), "an access was invented after the APB reset"
        assert env.cfg_snapshot() == before
        await first_cycle_access(env, dut.pclk)


# RUNNER
def test_regs_unit():
    from cocotb_tools.runner import get_results, get_runner

    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    from unit_bench import BUILD_ROOT, COVERAGE, COVERAGE_ARGS, coverage_plusargs

    rtl = Path(os.environ.get("QDC_RTL_DIR", Path(__file__).resolve().parents[3] / "rtl"))
    build_root = BUILD_ROOT
    sources = [
        rtl / "qdc_pkg.sv",
        rtl / "qdc_obs_pkg.sv",
        rtl / "qdc_regs_pkg.sv",
        rtl / "qdc_sync.sv",
        rtl / "qdc_reset_sync.sv",
        rtl / "qdc_apb_slave.sv",
        rtl / "qdc_regs.sv",
        rtl / "qdc_regs_cfg.sv",
        rtl / "qdc_regs_obs.sv",
        rtl / "qdc_rd_latency.sv",
        rtl / "qdc_ecc_log.sv",
        rtl / "qdc_perf_counters.sv",
        rtl / "checkers" / "qdc_apb_slave_checker.sv",
        rtl / "checkers" / "qdc_regs_checker.sv",
        rtl / "checkers" / "qdc_regs_cfg_checker.sv",
        rtl / "checkers" / "qdc_regs_obs_checker.sv",
        rtl / "checkers" / "qdc_rd_latency_checker.sv",
        rtl / "checkers" / "qdc_ecc_log_checker.sv",
        rtl / "checkers" / "qdc_perf_counters_checker.sv",
        rtl / "checkers" / "qdc_regs_bind.sv",
        rtl / "checkers" / "qdc_obs_bind.sv",
        Path(__file__).resolve().parent / "qdc_regs_tb.sv",
    ]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="qdc_regs_tb",
        build_dir=build_root / "regs",
        build_args=["--assert", "-Wno-fatal", "-Wno-SYNCASYNCNET", "-Wno-UNUSEDPARAM"]
        + (COVERAGE_ARGS if COVERAGE else []),
        timescale=("1ns", "1ps"),
    )
    failures = []
    for pclk_ps in (10000, 3300, 1250):
        results_xml = build_root / "regs" / f"results_pclk{pclk_ps}.xml"
        results = runner.test(
            test_module="test_regs",
            hdl_toplevel="qdc_regs_tb",
            build_dir=build_root / "regs",
            test_dir=Path(__file__).resolve().parent,
            extra_env={"QDC_PCLK_PS": str(pclk_ps), "QDC_SEED": str(SEED)},
            results_xml=str(results_xml),
            plusargs=coverage_plusargs(results_xml),
        )
        total, failed = get_results(results)
        if failed:
            failures.append(f"pclk {pclk_ps} ps: {failed} of {total} failed")
    assert not failures, "; ".join(failures)
