import os
import random
from collections import deque
from types import SimpleNamespace

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.axi_channels import AxiAWTransaction, AxiWTransaction

from qdc_tb.env import REG_PART_CFG0, REG_PART_COMMIT, REG_STATUS, STATUS_PHY_FATAL, Config, TopEnv, value_of
from qdc_tb.tlm import RESP_OKAY, RESP_SLVERR, STRB_ALL

SEED = int(os.environ.get("QDC_SEED", "1"))

RD_HOST_ENTRIES = 60
B_SLOTS = 16
HOLD_CYCLES = 120  # cycles a held request is watched before its partition gets room
RESUME_LIMIT = 40  # cycles from the freeing handshake to the ready output rising again


class FrontendEnv(TopEnv):
    """TopEnv that can also present AW and its W beat in different cycles and pair them itself."""

    def __init__(self, dut, config=None, seed=1):
        super().__init__(dut, config, seed)
        self.split_aw = deque()  # (cycle, request) of AWs taken alone
        self.split_w = deque()  # cycles of W beats taken alone
        self.split_requests = deque()  # requests whose W is still to be presented
        self.quiet = SimpleNamespace(value=0)

    def count_unpromised(self):
        """Counts requests accepted in a cycle in which their partition's bit was clear."""
        self.unpromised = {"read": 0, "write": 0}
        cocotb.start_soon(self._count_unpromised())

    async def _count_unpromised(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if self.in_reset:
                continue
            if value_of(dut.s_axi_arvalid) and value_of(dut.s_axi_arready):
                if not (value_of(dut.rd_part_ready) >> value_of(dut.s_axi_aruser)) & 1:
                    self.unpromised["read"] += 1
            if value_of(dut.s_axi_awvalid) and value_of(dut.s_axi_awready):
                if not (value_of(dut.wr_part_ready) >> value_of(dut.s_axi_awuser)) & 1:
                    self.unpromised["write"] += 1

    def present_aw(self, request):
        self.presented_aw.append(request)
        self.split_requests.append(request)
        self.aw.send_nowait(
            AxiAWTransaction(
                awid=request.rid,
                awaddr=request.addr,
                awlen=0,
                awsize=request.size,
                awburst=request.burst,
                awuser=request.part,
            )
        )

    def present_w(self, request):
        data = int.from_bytes(request.data, "little")
        self.w.send_nowait(AxiWTransaction(wdata=data, wstrb=request.strb, wlast=1))

    def _host_handshakes(self, cycle):
        if not self.split_requests and not self.split_aw and not self.split_w:
            super()._host_handshakes(cycle)
            return
        h = self.handles
        if value_of(h.s_axi_awvalid) and value_of(h.s_axi_awready):
            self.split_aw.append((cycle, self.presented_aw.popleft()))
        if value_of(h.s_axi_wvalid) and value_of(h.s_axi_wready):
            self.split_w.append(cycle)
        if self.split_aw and self.split_w:
            aw_cycle, request = self.split_aw.popleft()
            w_cycle = self.split_w.popleft()
            self.split_requests.remove(request)
            resp = next(iter(request.resp))
            request.accept_cycle = max(aw_cycle, w_cycle)
            request.record = self.tlm.write_accepted(
                request.accept_cycle, request.rid, request.addr >> 6, request.data, request.strb, resp
            )
            request.record.request = request
            self.last_progress = cycle

        # The base class checks the other channels, and sees no AW or W while writes are split.
        handles = self.handles
        self.handles = SimpleNamespace(**vars(handles))
        self.handles.s_axi_awvalid = self.quiet
        self.handles.s_axi_wvalid = self.quiet
        try:
            super()._host_handshakes(cycle)
        finally:
            self.handles = handles


async def start(dut, config=None, seed=SEED):
    env = FrontendEnv(dut, config, seed)
    await env.start()
    await env.bring_up()
    return env


def line_addr(line):
    return line << 6


async def wait_until(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await env.cycles(1)
    raise AssertionError(f"{what} not seen within {limit} cycles (cycle {env.cycle})")


async def watch_ports(env, cycles, expect):
    """Checks expect() on the port values after every clock edge for a number of cycles."""
    for _ in range(cycles):
        await env.cycles(1)
        problem = expect()
        if problem:
            raise AssertionError(f"cycle {env.cycle}: {problem}")


def ports(dut):
    return SimpleNamespace(
        arready=value_of(dut.s_axi_arready),
        awready=value_of(dut.s_axi_awready),
        wready=value_of(dut.s_axi_wready),
        rd_part_ready=value_of(dut.rd_part_ready),
        wr_part_ready=value_of(dut.wr_part_ready),
    )


async def resume_delay(env, handshakes, ready_name):
    """Cycles from the first handshake that frees room to the ready output rising."""
    freed = None
    for _ in range(HOLD_CYCLES * 4):
        await env.cycles(1)
        if freed is None and handshakes():
            freed = env.cycle
        if freed is not None and getattr(ports(env.dut), ready_name):
            return env.cycle - freed
    raise AssertionError(f"{ready_name} did not rise again (cycle {env.cycle})")


# HELD REQUESTS


@cocotb.test()
async def test_held_read(dut):
    env = await start(dut)
    rng = random.Random(SEED + 200)
    lines = rng.sample(range(env.config.capacity), RD_HOST_ENTRIES + 2)

    # R held, so every host read entry stays taken
    env.set_backpressure(r_ready_percent=0)
    fill = [env.read(line_addr(line), rid=rng.randrange(16), part=0) for line in lines[:RD_HOST_ENTRIES]]
    await wait_until(env, lambda: all(read.record for read in fill), 2000, "all filling reads accepted")
    await wait_until(env, lambda: ports(dut).rd_part_ready == 0, 20, "rd_part_ready cleared with every entry taken")
    assert ports(dut).arready, "ARREADY low with no read held"

    # A read of a partition whose bit is clear is accepted and held, and the channel stops behind it
    held = env.read(line_addr(lines[-2]), rid=0x40, part=3, raw=True)
    behind = env.read(line_addr(lines[-1]), rid=0x41, part=4, raw=True)
    await wait_until(env, lambda: held.record is not None, 50, "held read accepted")
    await watch_ports(
        env,
        HOLD_CYCLES,
        lambda: (
            "ARREADY high while a read is held"
            if ports(dut).arready
            else "rd_part_ready set while a read is held"
            if ports(dut).rd_part_ready
            else "read behind the held one accepted"
            if behind.record is not None
            else None
        ),
    )

    # Once R moves, the held read takes the first free entry and the channel resumes
    env.set_backpressure()
    delay = await resume_delay(env, lambda: len(env.r_beats) > 0, "arready")
    cocotb.log.info("ARREADY rose %d cycles after the first R handshake", delay)
    assert delay <= RESUME_LIMIT
    await env.wait(fill + [held, behind])
    assert behind.record.cycle > held.record.cycle
    assert held.responses == [RESP_OKAY] and behind.responses == [RESP_OKAY]
    await env.drain()


@cocotb.test()
async def test_held_write(dut):
    env = await start(dut)
    rng = random.Random(SEED + 210)
    lines = rng.sample(range(env.config.capacity), B_SLOTS + 2)

    # B held, so every B slot stays taken
    env.set_backpressure(b_ready_percent=0)
    fill = [env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(16), part=0) for line in lines[:B_SLOTS]]
    await wait_until(env, lambda: all(write.record for write in fill), 2000, "all filling writes accepted")
    await wait_until(env, lambda: ports(dut).wr_part_ready == 0, 20, "wr_part_ready cleared with every B slot taken")
    assert ports(dut).awready and ports(dut).wready, "AWREADY and WREADY low with no write held"

    # A write is accepted and held with its data, and both ready outputs stay low behind it
    held = env.write(line_addr(lines[-2]), rng.randbytes(64), strb=rng.randrange(1, STRB_ALL), wid=0x50, part=5,
                     raw=True)
    behind = env.write(line_addr(lines[-1]), rng.randbytes(64), wid=0x51, part=6, raw=True)
    await wait_until(env, lambda: held.record is not None, 50, "held write accepted")
    await watch_ports(
        env,
        HOLD_CYCLES,
        lambda: (
            "AWREADY or WREADY high while a write is held"
            if ports(dut).awready or ports(dut).wready
            else "wr_part_ready set while a write is held"
            if ports(dut).wr_part_ready
            else "write behind the held one accepted"
            if behind.record is not None
            else None
        ),
    )

    # B moves, the held write takes its slot, and B order stays the order of acceptance
    env.set_backpressure()
    delay = await resume_delay(env, lambda: env.tlm.completed_writes > 0, "awready")
    cocotb.log.info("AWREADY rose %d cycles after the first B handshake", delay)
    assert delay <= RESUME_LIMIT
    await env.wait(fill + [held, behind])
    assert behind.record.cycle > held.record.cycle
    await env.drain()
    reads = [env.read(line_addr(line), rid=0x52) for line in lines]
    await env.wait(reads)
    for line, read in zip(lines, reads):
        assert read.data == env.tlm.newest(line), f"line {line:#x} after the held write"


@cocotb.test()
async def test_raw_requests_mix(dut):
    # Requests presented whatever their partition's bit says, beside partitions with reserves
    config = Config(reserves=(6, 0, 3, 0, 0, 8) + (0,) * 10)
    env = await start(dut, config)
    env.count_unpromised()
    rng = random.Random(SEED + 240)
    env.set_backpressure(r_ready_percent=40, b_ready_percent=40)
    hot = [rng.randrange(env.config.capacity) for _ in range(16)]
    spread = [rng.randrange(env.config.capacity) for _ in range(300)]
    for _ in range(1200):
        line = rng.choice(hot + spread)
        part = rng.choice((0, 1, 2, 5, 9, 9, 9))
        raw = rng.random() < 0.6
        if rng.random() < 0.45:
            strb = STRB_ALL if rng.random() < 0.7 else rng.randrange(0, STRB_ALL)
            env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(16), part=part, raw=raw)
        else:
            env.read(line_addr(line), rid=rng.randrange(16), part=part, raw=raw)
        while len(env.pending_ar) + len(env.pending_aw) > 16:
            await env.cycles(1)
    await env.drain()
    env.set_backpressure()
    cocotb.log.info("accepted with the partition bit clear: %s", env.unpromised)
    assert env.unpromised["read"] > 20 and env.unpromised["write"] > 20, "too few requests took the hold path"
    reads = [env.read(line_addr(line), rid=0x7F) for line in hot]
    await env.wait(reads)
    for line, read in zip(hot, reads):
        assert read.data == env.tlm.newest(line), f"final contents of line {line:#x}"


# AW AND W APART


async def split_write(dut, aw_first):
    env = await start(dut)
    rng = random.Random(SEED + 220 + int(aw_first))
    line = rng.randrange(env.config.capacity)
    for gap in (1, 7, 60):
        request = env.write(line_addr(line), rng.randbytes(64), wid=0x60 + gap, part=2)
        env.pending_aw.remove(request)
        await wait_until(env, lambda: (ports(dut).wr_part_ready >> 2) & 1, 50, "wr_part_ready[2]")
        if aw_first:
            env.present_aw(request)
            await wait_until(env, lambda: env.split_aw, 20, "AW accepted alone")
        else:
            env.split_requests.append(request)
            env.present_w(request)
            await wait_until(env, lambda: env.split_w, 20, "W accepted alone")

        # With its valid low, the taken channel carries other values, which must not be used
        if aw_first:
            dut.s_axi_awid.value = rng.randrange(256)
            dut.s_axi_awaddr.value = rng.getrandbits(40)
            dut.s_axi_awlen.value = rng.randrange(256)
            dut.s_axi_awuser.value = rng.randrange(16)
        else:
            dut.s_axi_wdata.value = rng.getrandbits(512)
            dut.s_axi_wstrb.value = rng.getrandbits(64)

        # The ready output of the channel that was taken falls, the other stays high
        def expect():
            now = ports(dut)
            if aw_first and (now.awready or not now.wready):
                return f"AWREADY {now.awready} WREADY {now.wready} with an AW held"
            if not aw_first and (now.wready or not now.awready):
                return f"AWREADY {now.awready} WREADY {now.wready} with a W beat held"
            if now.wr_part_ready:
                return "wr_part_ready set with half a write held"
            return None

        await watch_ports(env, gap, expect)
        if aw_first:
            env.present_w(request)
        else:
            env.presented_aw.append(request)
            env.aw.send_nowait(
                AxiAWTransaction(awid=request.rid, awaddr=request.addr, awlen=0, awsize=6, awburst=1, awuser=2)
            )
        await env.wait([request], limit=2000)
        assert request.responses == [RESP_OKAY]
        read = env.read(line_addr(line), rid=0x70)
        await env.wait([read])
        assert read.data == env.tlm.newest(line)
    await env.drain()


@cocotb.test()
async def test_aw_before_w(dut):
    await split_write(dut, aw_first=True)


@cocotb.test()
async def test_w_before_aw(dut):
    await split_write(dut, aw_first=False)


# FATAL PHY ERROR


@cocotb.test()
async def test_writes_after_phy_fatal(dut):
    env = await start(dut)
    rng = random.Random(SEED + 230)
    lines = [rng.randrange(env.config.capacity) for _ in range(300)]
    for line in lines[:20]:
        env.write(line_addr(line), rng.randbytes(64), wid=1)
    await env.drain()

    # A read burst goes missing, which is the fatal error
    reads = [env.read(line_addr(line), rid=2, resp={RESP_OKAY, RESP_SLVERR}) for line in lines[:20]]
    await env.cycles(30)
    env.device.drop_read(3)
    for line in lines[230:270]:
        reads.append(env.read(line_addr(line), rid=2, resp={RESP_OKAY, RESP_SLVERR}))
        await env.cycles(1)
    await env.wait(reads, limit=5000)
    assert env.device.fault_cycles, "the dropped burst was never due"
    assert await env.reg_read(REG_STATUS) & STATUS_PHY_FATAL

    # More writes than the write queue holds, every one with SLVERR and none stalled
    writes = []
    for index, line in enumerate(lines[20:220]):
        kind = index % 4
        strb = (STRB_ALL, rng.randrange(1, STRB_ALL), 0, STRB_ALL)[kind]
        addr = line_addr(line) if kind != 3 else line_addr(env.config.capacity + index)
        writes.append(
            env.write(addr, rng.randbytes(64), strb=strb, wid=rng.randrange(8), part=rng.randrange(16),
                      resp={RESP_SLVERR})
        )
    await env.wait(writes, limit=5000)
    for write in writes:
        assert write.responses == [RESP_SLVERR], f"write to {write.addr:#x} after the fatal error: {write.responses}"
    after = [env.read(line_addr(line), rid=3, resp={RESP_SLVERR}) for line in lines[270:280]]
    await env.wait(after, limit=3000)
    await env.drain()


@cocotb.test()
async def test_reads_after_phy_fatal(dut):
    env = await start(dut)
    rng = random.Random(SEED + 250)
    either = {RESP_OKAY, RESP_SLVERR}
    rows = rng.sample(range(1 << env.config.row_bits), 40)
    bank = [env.config.encode(0, 2, 1, row, rng.randrange(128)) for row in rows]
    other = [rng.randrange(env.config.capacity) for _ in range(40)]

    # Row misses of IDs 1 and 2 queue on one bank, with a partial write waiting for its fill
    partial = env.write(line_addr(bank[0]), rng.randbytes(64), strb=0xFFFF, wid=4, resp=either)
    before = [env.read(line_addr(line), rid=1 + n % 2, resp=either) for n, line in enumerate(bank[:24])]
    before.append(env.read(line_addr(bank[0]), rid=1, resp=either))
    await wait_until(env, lambda: all(read.record for read in before), 400, "reads of one bank accepted")

    # The next burst goes missing, which is the fatal error
    env.device.drop_read(0)
    await wait_until(env, lambda: env.device.fault_cycles, 2000, "an RD whose burst is dropped")
    await wait_until(env, lambda: env.cycle > env.device.fault_cycles[0] + 2, 40, "the dropped burst falling due")

    # More reads than the return buffer holds, on the same IDs, a new ID and the partial line
    after = []
    for n in range(3 * RD_HOST_ENTRIES // 2):
        line = (bank[0], bank[n % 40], other[n % 40])[n % 3]
        after.append(env.read(line_addr(line), rid=1 + n % 3, part=n % 4, resp={RESP_SLVERR}))
    await env.wait([partial] + before + after, limit=3000)
    assert await env.reg_read(REG_STATUS) & STATUS_PHY_FATAL
    assert any(read.responses == [RESP_SLVERR] for read in before), "no queued read was cut short"
    for read in after:
        assert read.responses == [RESP_SLVERR], f"read of {read.addr:#x} after the fatal error: {read.responses}"
    await env.drain()


@cocotb.test()
async def test_capped_read_credit_after_phy_fatal(dut):
    # Partition 1 has a ceiling of 1 % and no reserve, partition 0 a reserve of 4
    env = FrontendEnv(dut, Config(reserves=(4,) + (0,) * 15), SEED)
    await env.start()
    await env.reg_write(REG_PART_CFG0 + 4, 1 | 1 << 11 | 255 << 24)
    await env.reg_write(REG_PART_COMMIT, 1)
    await env.bring_up()
    rng = random.Random(SEED + 270)
    either = {RESP_OKAY, RESP_SLVERR}
    rows = rng.sample(range(1 << env.config.row_bits), 300)
    lines = [env.config.encode(0, rng.randrange(8), rng.randrange(4), row, rng.randrange(128)) for row in rows]

    # Partition 1 reads rank 0, one read at a time while its bit is set, until its cap holds it back.
    # A read presented against a clear bit would be held at the head of the channel.
    capped = []
    quiet = 0
    for _ in range(8000):
        await env.cycles(1)
        if not (ports(dut).rd_part_ready >> 1) & 1:
            quiet += 1
            if quiet == 200:
                break
            continue
        quiet = 0
        if all(read.record for read in capped) and len(capped) < len(lines):
            capped.append(env.read(line_addr(lines[len(capped)]), rid=1, part=1, resp=either))
            await env.cycles(3)
    assert quiet == 200, "partition 1 was never held back by its ceiling"

    # A burst of partition 0 goes missing. From the error on, the cap no longer holds partition 1 back.
    env.device.drop_read(0)
    env.read(line_addr(env.config.encode(1, 3, 2, 77, 5)), rid=2, part=0, resp=either)
    await wait_until(env, lambda: env.device.fault_cycles, 400, "an RD whose burst is dropped")
    fatal_at = env.device.fault_cycles[0]
    await wait_until(env, lambda: (ports(dut).rd_part_ready >> 1) & 1, 200, "rd_part_ready[1] after the error")
    cocotb.log.info("rd_part_ready[1] set %d cycles after the error", env.cycle - fatal_at)
    capped += [env.read(line_addr(line), rid=1, part=1, resp=either) for line in lines[len(capped):][:80]]
    await env.wait(capped, limit=2000)
    assert all(read.responses == [RESP_SLVERR] for read in capped if read.record.cycle > fatal_at + 2)
    await env.drain()


# ERROR READS AND RESERVES


@cocotb.test()
async def test_error_reads_within_reserves(dut):
    # Partition 2 keeps a reserve of 8 while partition 1 sends only error reads
    config = Config(reserves=(0, 0, 8) + (0,) * 13)
    env = await start(dut, config)
    rng = random.Random(SEED + 260)
    lines = rng.sample(range(env.config.capacity), RD_HOST_ENTRIES + 8)

    # R held, so no index comes back. Error reads count against the pool of 52 entries. They are
    # sent one at a time while rd_part_ready[1] is set, so none is held at the head of the channel.
    env.set_backpressure(r_ready_percent=0)
    errors = []
    for line in lines[:RD_HOST_ENTRIES]:
        await wait_until(env, lambda: all(read.record for read in errors), 50, "error read accepted")
        await env.cycles(3)
        if not (ports(dut).rd_part_ready >> 1) & 1:
            break
        errors.append(env.read(line_addr(line) + 8, rid=7, part=1))
    await wait_until(env, lambda: all(read.record for read in errors), 50, "error read accepted")
    assert len(errors) == RD_HOST_ENTRIES - 8, f"{len(errors)} error reads of partition 1 taken against a pool of 52"

    # Partition 2's reserve is still free
    assert (ports(dut).rd_part_ready >> 2) & 1, "rd_part_ready[2] clear with its reserve unused"
    reserved = [env.read(line_addr(line), rid=8, part=2) for line in lines[RD_HOST_ENTRIES:]]
    await wait_until(env, lambda: all(read.record for read in reserved), 100, "reads of partition 2 accepted")

    env.set_backpressure()
    await env.wait(errors + reserved, limit=3000)
    assert all(read.responses == [RESP_SLVERR] for read in errors)
    assert all(read.responses == [RESP_OKAY] for read in reserved)
    await env.drain()
