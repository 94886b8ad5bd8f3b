"""Unit tests of the register file and its APB crossing, checked against the register table."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbHost

sys.path.insert(0, str(Path(__file__).resolve().parent))
import regs_model as rm  # noqa: E402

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
        for name in ("init_done", "phy_fatal", "ue_event", "ce_event", "poisoned_fill"):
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
        value = (value & ~0xFFFF) | rng.randint(*rm.RH_THRESHOLD_RANGE)
    if reg.name == "SCHED_WM":
        high = rng.randint(*rm.WM_HIGH_RANGE)
        low = rng.randint(0, high - 1)
        value = (value & ~0x7F7F7F) | rng.randint(0, high - low) << 16 | low << 8 | high
    if reg.name == "CTRL":
        value &= ~1
    if reg.name.startswith("PART_CFG"):
        value &= ~(0x3F << 18)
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
    for offset in (0x014, 0x018, 0x01C, 0x03C, 0x044 + 1, 0x058, 0x05C, 0x068, 0x06C, 0x0C0, 0x100, 0xFFC):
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
    for threshold in (0, 16384, 0xFFFF, 1, 16383, 4096):
        error = await env.write(rh_cfg, threshold)
        assert error == (not 1 <= threshold <= 16383)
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
    # A corrected read raises nothing, the other events set their bit
    events = [(dut.ue_event, 1 << 0), (dut.ce_event, 0), (dut.poisoned_fill, 1 << 2)]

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

    # A write of zero does not start a commit
    await env.write(commit, 0)
    await env.read(commit)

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

    rtl = Path(os.environ.get("QDC_RTL_DIR", Path(__file__).resolve().parents[3] / "rtl"))
    build_root = Path(os.environ.get("QDC_BUILD_DIR", Path(__file__).resolve().parent / "sim_build"))
    sources = [
        rtl / "qdc_pkg.sv",
        rtl / "qdc_sync.sv",
        rtl / "qdc_reset_sync.sv",
        rtl / "qdc_apb_slave.sv",
        rtl / "qdc_regs.sv",
        rtl / "checkers" / "qdc_apb_slave_checker.sv",
        rtl / "checkers" / "qdc_regs_checker.sv",
        rtl / "checkers" / "qdc_regs_bind.sv",
        Path(__file__).resolve().parent / "qdc_regs_tb.sv",
    ]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="qdc_regs_tb",
        build_dir=build_root / "regs",
        build_args=["--assert", "-Wno-fatal", "-Wno-SYNCASYNCNET", "-Wno-UNUSEDPARAM"],
        timescale=("1ns", "1ps"),
    )
    failures = []
    for pclk_ps in (10000, 3300, 1250):
        results = runner.test(
            test_module="test_regs",
            hdl_toplevel="qdc_regs_tb",
            build_dir=build_root / "regs",
            test_dir=Path(__file__).resolve().parent,
            extra_env={"QDC_PCLK_PS": str(pclk_ps), "QDC_SEED": str(SEED)},
            results_xml=str(build_root / "regs" / f"results_pclk{pclk_ps}.xml"),
        )
        total, failed = get_results(results)
        if failed:
            failures.append(f"pclk {pclk_ps} ps: {failed} of {total} failed")
    assert not failures, "; ".join(failures)
