from collections import defaultdict

from . import ecc_ref
from .device_model import CMD_ACT, CMD_PRE, CMD_RD, CMD_WR
from .tlm import RESP_OKAY

NUM_PART = 16
COLUMN_COST = 8

# REGISTERS
REG_ECC_CE_COUNT = 0x100
REG_ECC_UE_COUNT = 0x104
REG_ECC_CE_THRESHOLD = 0x108
REG_ECC_LOG_CLEAR = 0x10C
REG_ECC_CE_ADDR = 0x110
REG_ECC_CE_INFO = 0x114
REG_ECC_UE_ADDR = 0x118
REG_ECC_UE_INFO = 0x11C
REG_SCRUB_CTRL = 0x120
REG_SCRUB_INTERVAL = 0x124
REG_SCRUB_POS = 0x128
REG_SCRUB_PASSES = 0x12C
REG_PERF_CTRL = 0x200
REG_PERF_BASE = 0x400

PERF_PART_STRIDE = 64
PERF_COUNTER_STRIDE = 8
PERF_CLEAR = 1 << 0
SCRUB_ENABLE = 1 << 0
LOG_CLEAR_ALL = 0xF

# COUNTERS
READS = 0
WRITES = 1
DRAM_TIME = 2
ACTS = 3
CAPPED = 4
MAX_RD_LAT = 5
NUM_COUNTER_WORDS = 8  # counters 6 and 7 are holes in each partition's block
COUNTER_NAMES = ("READS", "WRITES", "DRAM_TIME", "ACTS", "CAPPED", "MAX_RD_LAT")
COUNTER_MASK = (1 << 48) - 1
MAX_RD_LAT_LIMIT = 65535

# ERROR LOG SOURCES
SOURCE_HOST = 0
SOURCE_FILL = 1
SOURCE_SCRUB = 2


def perf_low(part, counter):
    return REG_PERF_BASE + PERF_PART_STRIDE * part + PERF_COUNTER_STRIDE * counter


def perf_high(part, counter):
    return perf_low(part, counter) + 4


# ERROR LOG FIELDS


def log_address(rank, bg, ba, row, col):
    """ECC_CE_ADDR and ECC_UE_ADDR of a line, from the DRAM address sent with its RD."""
    return col | row << 7 | ba << 23 | bg << 25 | rank << 28


def ce_info(device, syndrome, source):
    return 1 | source << 1 | device << 4 | syndrome << 16


def ue_info(syndrome, source, overflow=False, lost=False):
    return 1 | source << 1 | int(overflow) << 3 | int(lost) << 4 | syndrome << 16


def flip_stored(device_model, key, device, mask):
    """A soft error: flips bits of one device's slice of the stored line, so a write of the line repairs it."""
    slices = device_model.load(key)
    slices[device] ^= mask & ecc_ref.DEVICE_MASK
    device_model.storage[key] = slices


def stored_decode(device_model, key):
    return ecc_ref.decode_burst(device_model.stored_burst(key))


# HOST COUNTS


def handshake_counts(requests, first_cycle=0, end_cycle=None):
    """READS and WRITES per partition: every AR and AW handshake in the span, error requests included."""
    reads = defaultdict(int)
    writes = defaultdict(int)
    for request in requests:
        cycle = request.accept_cycle
        if cycle < first_cycle or (end_cycle is not None and cycle >= end_cycle):
            continue
        (writes if request.write else reads)[request.part] += 1
    return reads, writes


def max_read_latency(requests):
    """Largest AR-to-R handshake distance per partition, saturating like MAX_RD_LAT."""
    worst = defaultdict(int)
    for request in requests:
        if request.write or getattr(request, "r_cycle", None) is None:
            continue
        latency = min(MAX_RD_LAT_LIMIT, request.r_cycle - request.accept_cycle)
        worst[request.part] = max(worst[request.part], latency)
    return worst


# DRAM TIME FROM THE TRACE


class ArrangementError(AssertionError):
    """The traffic left a command whose charge cannot be told at the ports, so the test proves nothing."""


class BankCharges:
    """DRAM_TIME and ACTS per partition from the command trace, for traffic in which every bank has one owner.

    bank_owner(rank, bg, ba) gives the partition of a bank, or None for a bank no partition uses (scrub only). A
    row-lane PRE is an idle-timeout PRE when at least IDLE_TIMEOUT cycles passed since the bank's last ACT or
    column command, and a forced one otherwise. A PRE that passes the timeout while a request for another row of the
    bank was accepted after its last use could be either, and is refused as an arrangement error.
    """

    def __init__(self, bank_owner, act_cost, pre_cost, idle_timeout, cost_changes=()):
        self.bank_owner = bank_owner
        self.costs = [(0, act_cost, pre_cost)] + sorted(cost_changes)  # (first cycle, ACT_COST, PRE_COST)
        self.idle_timeout = idle_timeout
        self.charges = []  # (cycle, part, clocks, code)
        self.idle_pres = 0
        self.forced_pres = 0
        self.unowned = 0  # commands to banks without an owner

    def replay(self, trace, requests, decode):
        accepts = defaultdict(list)
        for request in requests:
            if request.resp == {RESP_OKAY}:
                key = decode(request.addr >> 6)
                accepts[key[:3]].append((request.accept_cycle, key[3]))
        last_use = {}
        open_row = {}
        for command in sorted(trace, key=lambda item: (item.cycle, item.slot)):
            if command.lane == 3:
                continue
            bank = (command.rank, command.bg, command.ba)
            part = self.bank_owner(*bank)
            if part is None:
                self.unowned += 1
            if command.code in (CMD_RD, CMD_WR):
                last_use[bank] = command.cycle
                self._charge(command, part, COLUMN_COST)
            elif command.code == CMD_ACT:
                last_use[bank] = command.cycle
                open_row[bank] = command.row
                self._charge(command, part, self.cost(command.cycle)[0])
            elif command.code == CMD_PRE:
                since = last_use.get(bank)
                idle = since is not None and command.cycle - since >= self.idle_timeout
                if idle:
                    late = [cycle for cycle, row in accepts[bank]
                            if since < cycle <= command.cycle and row != open_row.get(bank)]
                    if late and part is not None:
                        raise ArrangementError(
                            f"PRE to bank {bank} in cycle {command.cycle}, {command.cycle - since} cycles after its "
                            f"last use, with a request accepted in cycle {late[0]}: forced or idle cannot be told"
                        )
                    self.idle_pres += 1
                else:
                    self.forced_pres += 1
                    self._charge(command, part, self.cost(command.cycle)[1])

    def cost(self, cycle):
        """(ACT_COST, PRE_COST) in force in a cycle."""
        return next((act, pre) for first, act, pre in reversed(self.costs) if cycle >= first)

    def _charge(self, command, part, clocks):
        if part is not None:
            self.charges.append((command.cycle, part, clocks, command.code))

    def dram_time(self, first_cycle=0, end_cycle=None):
        totals = defaultdict(int)
        for cycle, part, clocks, _ in self.charges:
            if cycle >= first_cycle and (end_cycle is None or cycle < end_cycle):
                totals[part] += clocks
        return totals

    def acts(self, first_cycle=0, end_cycle=None):
        totals = defaultdict(int)
        for cycle, part, _, code in self.charges:
            if code == CMD_ACT and cycle >= first_cycle and (end_cycle is None or cycle < end_cycle):
                totals[part] += 1
        return totals

    def cap_cycle(self, part, ceiling, first_cycle, end_cycle):
        """Cycle of the command that brings the partition's usage in the window to the ceiling, or None."""
        usage = 0
        for cycle, owner, clocks, _ in sorted(self.charges):
            if owner != part or not first_cycle <= cycle < end_cycle:
                continue
            usage += clocks
            if usage >= ceiling:
                return cycle
        return None

    def capped_cycles(self, part, ceiling, window_starts, window_len):
        """Cycles capped in each window, counted from the capping command's cycle to the window's end."""
        counts = []
        for start in window_starts:
            cap = self.cap_cycle(part, ceiling, start, start + window_len)
            counts.append(0 if cap is None else start + window_len - cap)
        return counts


# BRING-UP


async def start_env(dut, config=None, parts=None, acct=None, seed=1, streams=False, logged=False):
    """Bring-up with the accounting registers and every PART_CFG written before CTRL.ENABLE.

    The first window takes them, so every window of the test runs under one configuration. With logged, the
    command and response logs start before the first reset.
    """
    from .env import TopEnv
    from .part_model import AcctCfg, PartCfg

    env = TopEnv(dut, config, seed)
    env.acct = acct or AcctCfg()
    env.parts = parts or [PartCfg() for _ in range(NUM_PART)]
    if logged:
        env.command_log = []
        env.response_log = []
    await env.start()
    await configure(env)
    if streams:
        env.stream_map = {}
        env.use_streams(env.stream_map)
    return env


async def configure(env):
    """Writes the configuration, env.acct and env.parts, sets CTRL.ENABLE and waits for STATUS.INIT_DONE.

    A core reset clears every register, so a test calls this again after one.
    """
    from .env import REG_CTRL, REG_INT_ENABLE, REG_STATUS, STATUS_INIT_DONE
    from .part_model import REG_PART_CFG0, REG_PART_COMMIT

    for addr, data in env.config.register_writes() + env.acct.register_writes():
        await env.reg_write(addr, data)
    for part, cfg in enumerate(env.parts):
        await env.reg_write(REG_PART_CFG0 + 4 * part, cfg.word())
    await env.reg_write(REG_PART_COMMIT, 1)
    await env.reg_write(REG_INT_ENABLE, 0xF)
    env.axi_may_accept = True
    env.device.set_modes(env.config.ref_same_bank, env.config.rfm_all_bank)
    await env.reg_write(REG_CTRL, env.config.ctrl)
    first = env.cycle
    while not await env.reg_read(REG_STATUS) & STATUS_INIT_DONE:
        assert env.cycle - first < 4000, "STATUS.INIT_DONE not set 4000 cycles after CTRL.ENABLE"
    env.last_progress = env.cycle


async def apb_transfer(env, addr, write=False, data=0):
    """One APB transfer driven directly. Returns (pslverr, prdata).

    The APB master's own call returns before the rising edge that ends its transfer, and it releases PSEL only
    after that edge, so a direct transfer starts one full cycle later to leave the bus idle in between.
    """
    from cocotb.triggers import FallingEdge, RisingEdge

    await RisingEdge(env.dut.pclk)
    await FallingEdge(env.dut.pclk)
    return await env.apb_access(addr, write, data)


async def apb_read(env, addr):
    """A read that must complete without PSLVERR."""
    error, data = await apb_transfer(env, addr)
    assert not error, f"APB read of {addr:#x} gave PSLVERR"
    return data


async def read_counter(env, part, counter):
    """Low half, then high half of one counter, as software reads a consistent 48-bit value."""
    low = await apb_read(env, perf_low(part, counter))
    high = await apb_read(env, perf_high(part, counter))
    return low | (high & 0xFFFF) << 32, high


async def preset_counter(env, part, counter, value):
    """High half, then low half. Returns the cycles in which the low-half write started and ended."""
    error, _ = await apb_transfer(env, perf_high(part, counter), True, value >> 32)
    assert not error, f"preset of PERF[{part}][{counter}]: high half gave PSLVERR"
    issued = env.cycle
    error, _ = await apb_transfer(env, perf_low(part, counter), True, value & 0xFFFF_FFFF)
    assert not error, f"preset of PERF[{part}][{counter}]: low half gave PSLVERR"
    return issued, env.cycle


async def read_counters(env, parts=range(NUM_PART), counters=range(CAPPED + 1)):
    """{part: {counter: value}}, checking that every high half holds only bits [15:0]."""
    values = {}
    for part in parts:
        values[part] = {}
        for counter in counters:
            value, high = await read_counter(env, part, counter)
            assert high >> 16 == 0, f"PERF[{part}][{counter}] high half {high:#x} sets bits above 15"
            values[part][counter] = value
    return values
