from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from . import ecc_ref
from .env import INT_CE_THRESHOLD, INT_POISONED_FILL, INT_UE, REG_INT_ENABLE, REG_INT_STATUS, value_of
from .obs_model import (REG_ECC_CE_ADDR, REG_ECC_CE_COUNT, REG_ECC_CE_INFO, REG_ECC_CE_THRESHOLD, REG_ECC_LOG_CLEAR,
                        REG_ECC_UE_ADDR, REG_ECC_UE_COUNT, REG_ECC_UE_INFO, REG_SCRUB_CTRL, REG_SCRUB_INTERVAL,
                        REG_SCRUB_PASSES, REG_SCRUB_POS)

# ERROR LOG FIELDS
CLEAR_CE_COUNT = 1 << 0
CLEAR_UE_COUNT = 1 << 1
CLEAR_CE_LOG = 1 << 2
CLEAR_UE_LOG = 1 << 3
CLEAR_ALL = 0xF

SOURCE_HOST = 0
SOURCE_FILL = 1
SOURCE_SCRUB = 2

COUNT_MAX = 0xFFFF

LOG_REGISTERS = {
    "ce_count": REG_ECC_CE_COUNT,
    "ue_count": REG_ECC_UE_COUNT,
    "ce_addr": REG_ECC_CE_ADDR,
    "ce_info": REG_ECC_CE_INFO,
    "ue_addr": REG_ECC_UE_ADDR,
    "ue_info": REG_ECC_UE_INFO,
    "int_status": REG_INT_STATUS,
}
CE_PARTS = ("ce_count", "ce_addr", "ce_info")
UE_PARTS = ("ue_count", "ue_addr", "ue_info", "int_status")

# LOGGED ADDRESS


def parity(value):
    return bin(value).count("1") & 1


def log_address(key):
    """Logged DRAM address word of (rank, bg, ba, row, line column)."""
    rank, bg, ba, row, col = key
    return col | row << 7 | ba << 23 | bg << 25 | rank << 28


def line_of_log_address(word, config):
    """Line address from a logged DRAM address, undoing the hash with the masks of config."""
    col = word & 0x7F
    row = (word >> 7) & 0xFFFF
    ba = (word >> 23) & 3
    bg = (word >> 25) & 7
    rank = (word >> 28) & 1
    raw_bg = 0
    for bit in range(3):
        raw_bg |= (((bg >> bit) & 1) ^ parity(row & config.hash_bg[bit])) << bit
    raw_ba = 0
    for bit in range(2):
        raw_ba |= (((ba >> bit) & 1) ^ parity(row & config.hash_ba[bit])) << bit
    line = raw_bg | col << 3 | raw_ba << 10 | row << 12
    if config.two_ranks:
        line |= (rank ^ parity(row & config.hash_rank)) << (12 + config.row_bits)
    return line


def ce_info(source, device, syndrome):
    return 1 | source << 1 | device << 4 | syndrome << 16


def ue_info(source, syndrome, overflow=False, lost=False):
    return 1 | source << 1 | int(overflow) << 3 | int(lost) << 4 | syndrome << 16


# READ RECORDER


@dataclass
class BurstRead:
    cycle: int
    key: tuple
    burst: int  # None when the device model drops it
    due: int = None  # cycle the burst is presented
    result: ecc_ref.DecodeResult = None


class ReadRecorder:
    """Every RD the device model takes, with the burst it returns, and every WR, in issue order."""

    def __init__(self, device):
        self.device = device
        self.reads = []
        self.writes = []  # (cycle, key)
        self.taken = 0
        device.observers.append(self)

    def read_issued(self, command, key, burst, due):
        self.reads.append(BurstRead(command.cycle, key, burst, due))

    def write_issued(self, command, key):
        self.writes.append((command.cycle, key))

    def new_reads(self, until=None):
        """Reads issued since the last call, or those issued before cycle until, each with its reference decode."""
        end = len(self.reads)
        if until is not None:
            end = next((index for index in range(self.taken, end) if self.reads[index].cycle >= until), end)
        reads = self.reads[self.taken : end]
        self.taken = end
        for read in reads:
            if read.burst is not None:
                read.result = ecc_ref.decode_burst(read.burst)
        return reads

    def writes_of(self, key, since_cycle=0):
        return [cycle for cycle, written in self.writes if written == key and cycle >= since_cycle]

    def reads_of(self, key, since_cycle=0):
        return [read for read in self.reads if read.key == key and read.cycle >= since_cycle]


# LOG MODEL


@dataclass
class LogModel:
    """Error log, counts and INT_STATUS as the specification defines them, fed with reference decodes."""

    ce_count: int = 0
    ue_count: int = 0
    ce_addr: int = 0
    ce_info: int = 0
    ue_addr: int = 0
    ue_info: int = 0
    int_status: int = 0
    int_enable: int = 0
    threshold: int = 0
    events: list = field(default_factory=list)

    def decoded(self, read, source, fill=None):
        """One classified burst. A fill defaults to SOURCE 1. An uncorrectable fill poisons its line."""
        fill = source == SOURCE_FILL if fill is None else fill
        result = read.result
        if result is None:
            self._uncorrectable(read.key, source, 0, True, False)
        elif result.ue:
            self._uncorrectable(read.key, source, result.syndrome, False, fill)
        elif result.ce:
            count = min(self.ce_count + 1, COUNT_MAX)
            if self.threshold and count == self.threshold and count != self.ce_count:
                self.int_status |= INT_CE_THRESHOLD
            self.ce_count = count
            self.ce_addr = log_address(read.key)
            self.ce_info = ce_info(source, result.device, result.syndrome)
        self.events.append((read.cycle, read.key, source, result))

    def _uncorrectable(self, key, source, syndrome, lost, poisons):
        self.ue_count = min(self.ue_count + 1, COUNT_MAX)
        if self.ue_info & 1:
            self.ue_info |= 1 << 3
        else:
            self.ue_addr = log_address(key)
            self.ue_info = ue_info(source, syndrome, lost=lost)
        self.int_status |= INT_UE
        if poisons:
            self.int_status |= INT_POISONED_FILL

    def clear(self, parts):
        if parts & CLEAR_CE_COUNT:
            self.ce_count = 0
        if parts & CLEAR_UE_COUNT:
            self.ue_count = 0
        if parts & CLEAR_CE_LOG:
            self.ce_addr = 0
            self.ce_info = 0
        if parts & CLEAR_UE_LOG:
            self.ue_addr = 0
            self.ue_info = 0

    def reset(self):
        self.ce_count = self.ue_count = 0
        self.ce_addr = self.ce_info = self.ue_addr = self.ue_info = 0
        self.int_status = self.int_enable = self.threshold = 0

    @property
    def irq(self):
        return int(bool(self.int_status & self.int_enable))


# IRQ MONITOR


class IrqMonitor:
    """irq as sampled at every rising edge of clk, kept as (cycle, value) changes."""

    def __init__(self, env):
        self.env = env
        self.changes = []
        self.value = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            value = value_of(dut.irq)
            if value != self.value:
                self.value = value
                self.changes.append((self.env.cycle, value))

    def changes_since(self, cycle):
        return [change for change in self.changes if change[0] >= cycle]

    def high_since(self, cycle):
        """True when irq was high in any cycle from cycle on."""
        before = [value for at, value in self.changes if at < cycle]
        return bool(before and before[-1]) or any(value for at, value in self.changes if at >= cycle)


# CHECKER


class EccChecks:
    """Reads the error log through APB and compares it with the log model."""

    def __init__(self, env):
        self.env = env
        self.recorder = ReadRecorder(env.device)
        self.model = LogModel(int_enable=0xF)
        self.irq = IrqMonitor(env)

    def take(self, source, key=None, count=None, fill=None, until=None):
        """Feeds the reads issued since the last take, or before cycle until, to the model as reads of one source.

        With key, every one of them must be a read of that line, and with count, there must be that many.
        """
        reads = self.recorder.new_reads(until)
        if key is not None:
            stray = [read for read in reads if read.key != key]
            assert not stray, f"reads of other lines {[read.key for read in stray]} where only {key} was expected"
        if count is not None:
            assert len(reads) == count, f"{len(reads)} reads of {key} where {count} were expected"
        for read in reads:
            self.model.decoded(read, source, fill)
        return reads

    async def read_log(self, parts=tuple(LOG_REGISTERS)):
        return {name: await self.env.reg_read(LOG_REGISTERS[name]) for name in parts}

    async def check(self, parts=tuple(LOG_REGISTERS), what=""):
        seen = await self.read_log(parts)
        expected = {name: getattr(self.model, name) for name in parts}
        wrong = {name: (f"{seen[name]:#x}", f"{expected[name]:#x}") for name in parts if seen[name] != expected[name]}
        assert not wrong, f"{what}: registers differ from the log model (seen, expected): {wrong}"
        return seen

    async def check_irq(self, what=""):
        await self.env.cycles(2)
        seen = value_of(self.env.dut.irq)
        assert seen == self.model.irq, (
            f"{what}: irq {seen} with INT_STATUS {self.model.int_status:#x} and INT_ENABLE {self.model.int_enable:#x}"
        )

    async def set_enable(self, value):
        await self.env.reg_write(REG_INT_ENABLE, value)
        self.model.int_enable = value

    async def set_threshold(self, value):
        await self.env.reg_write(REG_ECC_CE_THRESHOLD, value)
        self.model.threshold = value

    async def clear_status(self, bits):
        await self.env.reg_write(REG_INT_STATUS, bits)
        self.model.int_status &= ~bits

    async def clear_log(self, parts):
        await self.env.reg_write(REG_ECC_LOG_CLEAR, parts)
        self.model.clear(parts)

    async def wait_until(self, condition, limit, what):
        start = self.env.cycle
        while not condition():
            if self.env.cycle - start > limit:
                raise AssertionError(f"{what} not seen within {limit} cycles (cycle {self.env.cycle})")
            await self.env.cycles(1)

    async def wait_for_write(self, key, since_cycle, limit=3000):
        """Waits for a WR of key and for its burst to reach the device model."""
        await self.wait_until(lambda: self.recorder.writes_of(key, since_cycle), limit, f"WR of {key}")
        await self.env.cycles(16)
        return self.recorder.writes_of(key, since_cycle)[0]
