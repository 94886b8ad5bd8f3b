import os
import random
from collections import deque
from dataclasses import dataclass, field
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi.axi_channels import (
    AxiARBus,
    AxiARSource,
    AxiARTransaction,
    AxiAWBus,
    AxiAWSource,
    AxiAWTransaction,
    AxiBBus,
    AxiBSink,
    AxiRBus,
    AxiRSink,
    AxiWBus,
    AxiWSource,
    AxiWTransaction,
)

from .device_model import CMD_RD, Command, DeviceModel, Timing
from .tlm import RESP_DECERR, RESP_OKAY, RESP_SLVERR, STRB_ALL, ModelMismatch, Tlm

CLK_PERIOD_PS = 3080
PCLK_PERIOD_PS = 10000
NUM_LANE = 4
NUM_PART = 16
LINE_BYTES = 64
BURST_INCR = 1
BURST_WRAP = 2

# REGISTER MAP
REG_CTRL = 0x000
REG_STATUS = 0x004
REG_VERSION = 0x008
REG_INT_STATUS = 0x00C
REG_INT_ENABLE = 0x010
REG_TIM_ACT = 0x020
REG_TIM_CAS = 0x024
REG_TIM_CCD = 0x028
REG_TIM_TURN = 0x02C
REG_TIM_MISC = 0x030
REG_TIM_RFC = 0x034
REG_TIM_REFI = 0x038
REG_ADDR_MAP = 0x040
REG_HASH_BG01 = 0x044
REG_HASH_BG2_BA0 = 0x048
REG_HASH_BA1_RANK = 0x04C
REG_SCHED_WM = 0x050
REG_SCHED_PAGE = 0x054
REG_REF_CFG = 0x060
REG_RH_CFG = 0x064
REG_PART_COMMIT = 0x07C
REG_PART_CFG0 = 0x080

CTRL_ENABLE = 1 << 0
CTRL_AUTO_PRECHARGE = 1 << 1
CTRL_REF_SAME_BANK = 1 << 2
CTRL_RFM_ALL_BANK = 1 << 3

STATUS_INIT_DONE = 1 << 0
STATUS_PHY_FATAL = 1 << 1
INT_UE = 1 << 0
INT_CE_THRESHOLD = 1 << 1
INT_POISONED_FILL = 1 << 2
INT_PHY_FATAL = 1 << 3
VERSION_VALUE = 0x0001_0000


MONITORED = [
    "phy_cmd_ap",
    "phy_cmd_ba",
    "phy_cmd_bg",
    "phy_cmd_code",
    "phy_cmd_col",
    "phy_cmd_rank",
    "phy_cmd_row",
    "phy_cmd_slot",
    "phy_cmd_valid",
    "phy_wrdata",
    "phy_wrdata_slot",
    "phy_wrdata_valid",
    "rd_part_ready",
    "rst_ni",
    "s_axi_arready",
    "s_axi_aruser",
    "s_axi_arvalid",
    "s_axi_awready",
    "s_axi_awuser",
    "s_axi_awvalid",
    "s_axi_bid",
    "s_axi_bready",
    "s_axi_bresp",
    "s_axi_bvalid",
    "s_axi_rdata",
    "s_axi_rid",
    "s_axi_rlast",
    "s_axi_rready",
    "s_axi_rresp",
    "s_axi_rvalid",
    "s_axi_wready",
    "s_axi_wvalid",
    "wr_part_ready",
]


def value_of(signal):
    return int(signal.value)


def parity(value):
    return bin(value).count("1") & 1


@dataclass
class Config:
    timing: Timing = field(default_factory=Timing)
    row_bits: int = 16
    two_ranks: bool = True
    hash_bg: tuple = (0, 0, 0)
    hash_ba: tuple = (0, 0)
    hash_rank: int = 0
    wm_high: int = 40
    wm_low: int = 16
    min_wr_batch: int = 8
    hit_cap: int = 16
    idle_timeout: int = 32
    auto_precharge: bool = False
    reserves: tuple = (0,) * NUM_PART
    ref_same_bank: bool = False
    rfm_all_bank: bool = False

    @property
    def capacity(self):
        """Lines in the configured address space."""
        return 1 << (12 + self.row_bits + int(self.two_ranks))

    def register_writes(self):
        t = self.timing
        return [
            (REG_TIM_ACT, t.t_rcd | t.t_rp << 8 | t.t_ras << 16 | t.t_rc << 24),
            (REG_TIM_CAS, t.cl | t.cwl << 8 | t.t_wr << 16 | t.t_rtp << 24),
            (REG_TIM_CCD, t.t_ccd_s | t.t_ccd_l << 8 | t.t_rrd_s << 16 | t.t_rrd_l << 24),
            (REG_TIM_TURN, t.t_faw | t.t_wtr_s << 8 | t.t_wtr_l << 16 | t.t_rtw << 24),
            (REG_TIM_MISC, t.t_rtrs | t.t_ppd << 8 | t.phy_rd_lat << 16),
            (REG_TIM_RFC, t.t_rfc | t.t_rfcsb << 16),
            (REG_TIM_REFI, t.t_refi),
            (REG_ADDR_MAP, self.row_bits | int(self.two_ranks) << 8),
            (REG_HASH_BG01, self.hash_bg[0] | self.hash_bg[1] << 16),
            (REG_HASH_BG2_BA0, self.hash_bg[2] | self.hash_ba[0] << 16),
            (REG_HASH_BA1_RANK, self.hash_ba[1] | self.hash_rank << 16),
            (REG_SCHED_WM, self.wm_high | self.wm_low << 8 | self.min_wr_batch << 16),
            (REG_SCHED_PAGE, self.hit_cap | self.idle_timeout << 8),
            (REG_REF_CFG, t.postpone_max | t.pullin_max << 4),
            (REG_RH_CFG, t.rh_threshold),
        ]

    @property
    def ctrl(self):
        """CTRL with ENABLE set and the configured mode bits."""
        value = CTRL_ENABLE
        value |= CTRL_AUTO_PRECHARGE if self.auto_precharge else 0
        value |= CTRL_REF_SAME_BANK if self.ref_same_bank else 0
        value |= CTRL_RFM_ALL_BANK if self.rfm_all_bank else 0
        return value

    # ADDRESS MAP

    def decode(self, line):
        """(rank, bg, ba, row, col) of a line address."""
        rows = self.row_bits
        row = (line >> 12) & ((1 << rows) - 1)
        bg = line & 7
        for bit in range(3):
            bg ^= parity(row & self.hash_bg[bit]) << bit
        ba = (line >> 10) & 3
        for bit in range(2):
            ba ^= parity(row & self.hash_ba[bit]) << bit
        rank = 0
        if self.two_ranks:
            rank = ((line >> (12 + rows)) & 1) ^ parity(row & self.hash_rank)
        return (rank, bg, ba, row, (line >> 3) & 0x7F)

    def encode(self, rank, bg, ba, row, col):
        """Line address that decodes to the given DRAM location."""
        for bit in range(3):
            bg ^= parity(row & self.hash_bg[bit]) << bit
        for bit in range(2):
            ba ^= parity(row & self.hash_ba[bit]) << bit
        line = bg | col << 3 | ba << 10 | row << 12
        if self.two_ranks:
            line |= (rank ^ parity(row & self.hash_rank)) << (12 + self.row_bits)
        return line


@dataclass
class Request:
    write: bool
    addr: int
    rid: int
    part: int
    length: int = 0
    size: int = 6
    burst: int = BURST_INCR
    data: bytes = bytes(LINE_BYTES)
    strb: int = STRB_ALL
    resp: set = None  # allowed responses, from the request checks when None
    raw: bool = False  # presented without waiting for the partition ready bit
    done: Event = field(default_factory=Event)
    record: object = None  # the model's Read or Write once accepted
    responses: list = field(default_factory=list)


class TopEnv:
    """Clocks, resets, bring-up, AXI and APB masters, mesh, device model and scoreboard around qdc_ddrc."""

    def __init__(self, dut, config=None, seed=1):
        self.dut = dut
        self.handles = SimpleNamespace(**{name: getattr(dut, name) for name in MONITORED})
        self.config = config or Config()
        self.rng = random.Random(seed)
        self.log = dut._log
        self.tlm = Tlm(self.log)
        self.device = DeviceModel(self.config.timing, self.config.two_ranks, self.config.row_bits, seed=seed)
        self.cycle = 0
        self.in_reset = True
        self.axi_may_accept = False
        self.phy_ready_low = set()  # cycles in which phy_ready is driven low
        self.pending_ar = deque()
        self.pending_aw = deque()
        self.presented_ar = deque()
        self.presented_aw = deque()
        self.open_writes = deque()  # AW taken, W beats outstanding
        self.last_progress = 0
        self.failure = None
        self.ready_promise_checks = 0
        self.promised_accepts = 0  # requests the mesh or the queue driver presented on a set ready bit
        self.r_beats = []  # (cycle, rresp)
        self.command_cycles = []
        self.command_log = None  # every command issued, when a list
        self.response_log = None  # every B and R handshake with its payload, when a list
        self.accepted = []  # requests in handshake order, for the partition model
        self.streams = None  # per-partition request streams of the partition mesh
        self.queue_driven = {False: None, True: None}  # request shown by the queue driver, by channel
        self.w_beats = deque()  # W beats after the first of error writes whose AW was taken
        self.w_driven = False  # the queue driver shows a W beat
        self.ready_trace = None  # (cycle, ARREADY, AWREADY, WREADY, rd_part_ready, wr_part_ready) when a list

    # START AND RESET

    async def start(self):
        dut = self.dut
        # Resets go low before the first clock edge, because the state starts random.
        dut.rst_ni.value = 0
        dut.prst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(Clock(dut.pclk, PCLK_PERIOD_PS, unit="ps").start(start_high=False))
        dut.phy_ready.value = 1
        dut.phy_rddata_valid.value = 0
        dut.phy_rddata.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"s_apb_{name}").value = 0

        self.aw = AxiAWSource(AxiAWBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_ni, reset_active_level=False)
        self.w = AxiWSource(AxiWBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_ni, reset_active_level=False)
        self.b = AxiBSink(AxiBBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_ni, reset_active_level=False)
        self.ar = AxiARSource(AxiARBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_ni, reset_active_level=False)
        self.r = AxiRSink(AxiRBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_ni, reset_active_level=False)
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.pclk, timeout_max=2000, seednum=1)
        self.apb.return_int = True
        self.apb.log.setLevel(os.environ.get("QDC_APB_LOG", "WARNING"))

        await self.reset_both()
        cocotb.start_soon(self._cycle_engine())
        cocotb.start_soon(self._mesh())

    async def reset_both(self, cycles=8):
        self.in_reset = True
        self.dut.rst_ni.value = 0
        self.dut.prst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.pclk)
        self.dut.prst_ni.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.rst_ni.value = 1
        self.in_reset = False

    def _drop_host_state(self):
        """A core reset loses every transaction in flight and resets the AXI master with it."""
        for source in (self.aw, self.w, self.ar):
            source.clear()
        self.pending_ar.clear()
        self.pending_aw.clear()
        self.presented_ar.clear()
        self.presented_aw.clear()
        self.open_writes.clear()
        self.queue_driven = {False: None, True: None}
        self.w_beats.clear()
        self.w_driven = False
        for name in ("arvalid", "awvalid", "wvalid"):
            getattr(self.dut, f"s_axi_{name}").value = 0
        lost = self.tlm.outstanding()
        self.tlm.writes.clear()
        for queue in self.tlm.reads.values():
            queue.clear()
        self.tlm.seen.clear()
        self.device.controller_reset()
        return lost

    async def core_reset(self, cycles=6, release_at_falling=False):
        """Core reset alone, with the AXI master reset alongside. Returns after rst_ni rises."""
        self.in_reset = True
        self.axi_may_accept = False
        await FallingEdge(self.dut.clk)
        self.dut.rst_ni.value = 0
        await RisingEdge(self.dut.clk)
        self._drop_host_state()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_ni.value = 1
        self.in_reset = False

    async def apb_reset(self, cycles=4):
        await FallingEdge(self.dut.pclk)
        self.dut.prst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.pclk)
        await FallingEdge(self.dut.pclk)
        self.dut.prst_ni.value = 1

    # REGISTERS

    async def reg_write(self, addr, data, error=False):
        await self.apb.write(addr, data, error_expected=error)

    async def reg_read(self, addr):
        return await self.apb.read(addr)

    async def apb_access(self, addr, write, data=0, limit=2000, abort=None):
        """One APB transfer driven directly. Returns (pslverr, prdata), or None when abort() cuts it."""
        dut = self.dut
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwdata.value = data
        dut.s_apb_pstrb.value = 0xF if write else 0
        await RisingEdge(dut.pclk)
        dut.s_apb_penable.value = 1
        result = None
        for _ in range(limit):
            await RisingEdge(dut.pclk)
            if abort is not None and abort():
                break
            if value_of(dut.prst_ni) and value_of(dut.s_apb_pready):
                result = (value_of(dut.s_apb_pslverr), value_of(dut.s_apb_prdata))
                break
        else:
            raise AssertionError(f"APB access to {addr:#x} got no PREADY in {limit} cycles")
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        # cocotbext-apb drives PWRITE only on writes, so a later read must not find it high.
        dut.s_apb_pwrite.value = 0
        dut.s_apb_pstrb.value = 0
        return result

    async def bring_up(self, enable=True, init_limit=4000):
        for addr, data in self.config.register_writes():
            await self.reg_write(addr, data)
        for part, reserve in enumerate(self.config.reserves):
            if reserve:
                await self.reg_write(REG_PART_CFG0 + 4 * part, 1 | 100 << 11 | reserve << 18 | 255 << 24)
        if any(self.config.reserves):
            await self.reg_write(REG_PART_COMMIT, 1)
        await self.reg_write(REG_INT_ENABLE, 0xF)
        if enable:
            await self.enable(init_limit)

    async def enable(self, init_limit=4000):
        self.axi_may_accept = True
        self.device.set_modes(self.config.ref_same_bank, self.config.rfm_all_bank)
        await self.reg_write(REG_CTRL, self.config.ctrl)
        start = self.cycle
        while True:
            status = await self.reg_read(REG_STATUS)
            if status & STATUS_INIT_DONE:
                break
            if self.cycle - start > init_limit:
                raise AssertionError(f"STATUS.INIT_DONE not set {init_limit} cycles after CTRL.ENABLE")
        self.last_progress = self.cycle

    # AXI REQUESTS

    def expected_resp(self, request):
        if request.length != 0 or request.size != 6 or request.burst == BURST_WRAP or request.addr % LINE_BYTES:
            return {RESP_SLVERR}
        if request.addr >> 35 or (request.addr >> 6) >= self.config.capacity:
            return {RESP_DECERR}
        return {RESP_OKAY}

    def new_request(self, write, addr, rid=0, part=0, data=bytes(LINE_BYTES), **kwargs):
        """A request for a partition stream, not queued here."""
        request = Request(write, addr, rid, part, data=bytes(data), **kwargs)
        if request.resp is None:
            request.resp = self.expected_resp(request)
        return request

    def read(self, addr, rid=0, part=0, **kwargs):
        request = Request(False, addr, rid, part, **kwargs)
        if request.resp is None:
            request.resp = self.expected_resp(request)
        self.pending_ar.append(request)
        return request

    def write(self, addr, data, strb=STRB_ALL, wid=0, part=0, **kwargs):
        request = Request(True, addr, wid, part, data=bytes(data), strb=strb, **kwargs)
        if request.resp is None:
            request.resp = self.expected_resp(request)
        self.pending_aw.append(request)
        return request

    async def wait(self, requests, limit=20000):
        for request in requests:
            while not request.done.is_set():
                await self._wait_event(request.done, limit)

    async def _wait_event(self, event, limit):
        start = self.cycle
        while not event.is_set():
            await RisingEdge(self.dut.clk)
            self._raise_failure()
            if self.cycle - start > limit:
                raise AssertionError(f"request not complete after {limit} cycles (cycle {self.cycle})")

    async def drain(self, limit=20000):
        start = self.cycle
        while self.pending_ar or self.pending_aw or self.presented_ar or self.presented_aw or self.tlm.outstanding():
            await RisingEdge(self.dut.clk)
            self._raise_failure()
            if self.cycle - self.last_progress > limit:
                raise AssertionError(
                    f"no progress for {limit} cycles at cycle {self.cycle}: {self.tlm.outstanding()} outstanding, "
                    f"{len(self.pending_ar)} AR and {len(self.pending_aw)} AW waiting (since cycle {start})"
                )

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self._raise_failure()

    def _raise_failure(self):
        if self.failure is not None:
            raise self.failure

    async def _mesh(self):
        """Presents the oldest queued request whose partition ready bit is set, on each channel.

        The ready bits are read at the falling edge of the cycle in which the request shows, so a set bit is the
        promise of that cycle. Requests go out only while the channel's AXI source is idle, so that a test can
        still present through the sources directly.
        """
        dut = self.dut
        h = self.handles
        while True:
            await RisingEdge(dut.clk)
            self._queue_handshakes()
            await FallingEdge(dut.clk)
            if self.in_reset or self.streams is not None:
                continue
            if self.queue_driven[False] is None and self.pending_ar and self.ar.empty() and not self.ar.active:
                ready = value_of(h.rd_part_ready)
                request = next((item for item in self.pending_ar if item.raw or (ready >> item.part) & 1), None)
                if request is not None:
                    self.pending_ar.remove(request)
                    self._drive_read(request)
            if self.queue_driven[True] is None and not self.w_beats and self.pending_aw and self.aw.empty() \
                    and not self.aw.active and self.w.empty() and not self.w.active:
                ready = value_of(h.wr_part_ready)
                request = next((item for item in self.pending_aw if item.raw or (ready >> item.part) & 1), None)
                if request is not None:
                    self.pending_aw.remove(request)
                    self._drive_write(request)
            elif self.w_beats and self.queue_driven[True] is None and not self.w_driven:
                self._drive_w_beat()

    def _queue_handshakes(self):
        """Handshakes of the cycle that ended, for the requests the queue driver presented.

        An idle AXI source sleeps and leaves VALID alone, so the driver lowers VALID itself after each handshake.
        """
        dut = self.dut
        h = self.handles
        if self.queue_driven[False] is not None and value_of(h.s_axi_arvalid) and value_of(h.s_axi_arready):
            self.queue_driven[False] = None
            dut.s_axi_arvalid.value = 0
        if self.queue_driven[True] is not None and value_of(h.s_axi_awvalid) and value_of(h.s_axi_awready):
            request = self.queue_driven[True]
            self.queue_driven[True] = None
            self.w_driven = False
            self.w_beats.extend([request] * request.length)
            dut.s_axi_awvalid.value = 0
            dut.s_axi_wvalid.value = 0
        elif self.w_driven and value_of(h.s_axi_wvalid) and value_of(h.s_axi_wready):
            self.w_driven = False
            self.w_beats.popleft()
            dut.s_axi_wvalid.value = 0

    def _drive_read(self, request):
        dut = self.dut
        request.present_cycle = self.cycle
        self.presented_ar.append(request)
        self.queue_driven[False] = request
        dut.s_axi_arid.value = request.rid
        dut.s_axi_araddr.value = request.addr
        dut.s_axi_arlen.value = request.length
        dut.s_axi_arsize.value = request.size
        dut.s_axi_arburst.value = request.burst
        dut.s_axi_aruser.value = request.part
        dut.s_axi_arvalid.value = 1

    def _drive_write(self, request):
        dut = self.dut
        request.present_cycle = self.cycle
        self.presented_aw.append(request)
        self.queue_driven[True] = request
        self.w_driven = True
        dut.s_axi_awid.value = request.rid
        dut.s_axi_awaddr.value = request.addr
        dut.s_axi_awlen.value = request.length
        dut.s_axi_awsize.value = request.size
        dut.s_axi_awburst.value = request.burst
        dut.s_axi_awuser.value = request.part
        dut.s_axi_awvalid.value = 1
        dut.s_axi_wdata.value = int.from_bytes(request.data, "little")
        dut.s_axi_wstrb.value = request.strb
        dut.s_axi_wlast.value = int(request.length == 0)
        dut.s_axi_wvalid.value = 1

    def _drive_w_beat(self):
        """The next of the remaining W beats of an error write whose AW was taken."""
        dut = self.dut
        request = self.w_beats[0]
        self.w_driven = True
        dut.s_axi_wdata.value = int.from_bytes(request.data, "little")
        dut.s_axi_wstrb.value = request.strb
        dut.s_axi_wlast.value = int(len(self.w_beats) == 1)
        dut.s_axi_wvalid.value = 1

    # PARTITION MESH

    def use_streams(self, streams):
        """Replaces the single request queue by one stream per partition (part -> PartitionStream).

        The mesh then drives AR, AW and W itself. The AXI sources present a request in the cycle after it is
        queued, so a ready bit read when queueing it would be a cycle old when the request shows.
        """
        self.streams = streams
        self.stream_turn = {False: 0, True: 0}
        self.stream_first = ()  # partitions presented ahead of the round robin while their bits are set
        self.stream_driven = {False: None, True: None}
        cocotb.start_soon(self._stream_driver())

    async def _stream_driver(self):
        """Reads each cycle's ready bits at the falling edge and presents a request of a partition whose bit is set.

        Values read just after a rising edge are those of the cycle that ended, so handshakes are taken there.
        """
        dut = self.dut
        h = self.handles
        while True:
            await RisingEdge(dut.clk)
            if value_of(h.s_axi_arvalid) and value_of(h.s_axi_arready):
                self.stream_driven[False] = None
            if value_of(h.s_axi_awvalid) and value_of(h.s_axi_awready):
                self.stream_driven[True] = None
            await FallingEdge(dut.clk)
            if self.in_reset or self.streams is None:
                continue
            for write, ready_signal in ((False, dut.rd_part_ready), (True, dut.wr_part_ready)):
                if self.stream_driven[write] is None:
                    self._stream_present(write, value_of(ready_signal))

    def _stream_present(self, write, ready):
        """Round robin over the partitions whose ready bit is set and whose next request is on that channel."""
        dut = self.dut
        turn = self.stream_turn[write]
        order = list(self.stream_first) + [(turn + offset) % NUM_PART for offset in range(NUM_PART)]
        for part in order:
            stream = self.streams.get(part)
            if stream is None or not (ready >> part) & 1:
                continue
            request = stream.head(self.cycle)
            if request is None or request.write != write:
                continue
            stream.take()
            request.present_cycle = self.cycle
            self.stream_driven[write] = request
            if part not in self.stream_first:
                self.stream_turn[write] = (part + 1) % NUM_PART
            if write:
                self.presented_aw.append(request)
                dut.s_axi_awid.value = request.rid
                dut.s_axi_awaddr.value = request.addr
                dut.s_axi_awlen.value = request.length
                dut.s_axi_awsize.value = request.size
                dut.s_axi_awburst.value = request.burst
                dut.s_axi_awuser.value = request.part
                dut.s_axi_awvalid.value = 1
                dut.s_axi_wdata.value = int.from_bytes(request.data, "little")
                dut.s_axi_wstrb.value = request.strb
                dut.s_axi_wlast.value = 1
                dut.s_axi_wvalid.value = 1
            else:
                self.presented_ar.append(request)
                dut.s_axi_arid.value = request.rid
                dut.s_axi_araddr.value = request.addr
                dut.s_axi_arlen.value = request.length
                dut.s_axi_arsize.value = request.size
                dut.s_axi_arburst.value = request.burst
                dut.s_axi_aruser.value = request.part
                dut.s_axi_arvalid.value = 1
            return
        if write:
            dut.s_axi_awvalid.value = 0
            dut.s_axi_wvalid.value = 0
        else:
            dut.s_axi_arvalid.value = 0

    def _present_read(self, request):
        self.presented_ar.append(request)
        self.ar.send_nowait(
            AxiARTransaction(
                arid=request.rid,
                araddr=request.addr,
                arlen=request.length,
                arsize=request.size,
                arburst=request.burst,
                aruser=request.part,
            )
        )

    def _present_write(self, request):
        self.presented_aw.append(request)
        self.aw.send_nowait(
            AxiAWTransaction(
                awid=request.rid,
                awaddr=request.addr,
                awlen=request.length,
                awsize=request.size,
                awburst=request.burst,
                awuser=request.part,
            )
        )
        data = int.from_bytes(request.data, "little")
        for beat in range(request.length + 1):
            self.w.send_nowait(AxiWTransaction(wdata=data, wstrb=request.strb, wlast=int(beat == request.length)))

    # CYCLE ENGINE

    async def _cycle_engine(self):
        try:
            await self._cycle_loop()
        except (AssertionError, ModelMismatch) as error:
            self.failure = error
            raise

    async def _cycle_loop(self):
        dut = self.dut
        h = self.handles
        device = self.device
        while True:
            await RisingEdge(dut.clk)
            sampled = self.cycle
            self.cycle += 1
            if not value_of(h.rst_ni):
                dut.phy_rddata_valid.value = 0
                continue

            # PHY SIDE
            commands = []
            valid = value_of(h.phy_cmd_valid)
            if valid:
                commands = self._commands(valid, sampled)
                self.command_cycles.append(sampled)
                if self.command_log is not None:
                    self.command_log.extend(commands)
            wrdata = None
            if value_of(h.phy_wrdata_valid):
                wrdata = (value_of(h.phy_wrdata_slot), value_of(h.phy_wrdata))
            device.step(sampled, commands, wrdata, (sampled - 1) not in self.phy_ready_low)
            dut.phy_ready.value = 0 if self.cycle in self.phy_ready_low else 1
            burst = device.read_burst(self.cycle)
            if burst is None:
                dut.phy_rddata_valid.value = 0
            else:
                dut.phy_rddata_valid.value = 1
                dut.phy_rddata.value = burst

            # HOST SIDE
            self._host_handshakes(sampled)

    def _commands(self, valid, cycle):
        h = self.handles
        slot = value_of(h.phy_cmd_slot)
        code = value_of(h.phy_cmd_code)
        rank = value_of(h.phy_cmd_rank)
        bg = value_of(h.phy_cmd_bg)
        ba = value_of(h.phy_cmd_ba)
        row = value_of(h.phy_cmd_row)
        col = value_of(h.phy_cmd_col)
        ap = value_of(h.phy_cmd_ap)
        commands = []
        for lane in range(NUM_LANE):
            if (valid >> lane) & 1:
                commands.append(
                    Command(
                        cycle,
                        (slot >> (3 * lane)) & 7,
                        lane,
                        (code >> (4 * lane)) & 0xF,
                        (rank >> lane) & 1,
                        (bg >> (3 * lane)) & 7,
                        (ba >> (2 * lane)) & 3,
                        (row >> (16 * lane)) & 0xFFFF,
                        (col >> (11 * lane)) & 0x7FF,
                        (ap >> lane) & 1,
                    )
                )
        return commands

    def _host_handshakes(self, cycle):
        h = self.handles
        tlm = self.tlm
        arvalid = value_of(h.s_axi_arvalid)
        arready = value_of(h.s_axi_arready)
        awvalid = value_of(h.s_axi_awvalid)
        awready = value_of(h.s_axi_awready)
        wvalid = value_of(h.s_axi_wvalid)
        wready = value_of(h.s_axi_wready)
        if self.ready_trace is not None:
            self.ready_trace.append(
                (cycle, arready, awready, wready, value_of(h.rd_part_ready), value_of(h.wr_part_ready))
            )

        if not self.axi_may_accept:
            if arready or awready or wready:
                raise AssertionError(f"AXI ready in cycle {cycle} while in reset or before CTRL.ENABLE")
            if value_of(h.rd_part_ready) or value_of(h.wr_part_ready):
                raise AssertionError(f"partition ready bits set in cycle {cycle} before CTRL.ENABLE")

        # Ready-bit promise: a set bit in the cycle of presentation means acceptance in that cycle.
        if arvalid:
            part = value_of(h.s_axi_aruser)
            if (value_of(h.rd_part_ready) >> part) & 1:
                self.ready_promise_checks += 1
                if not arready:
                    raise AssertionError(f"AR of partition {part} refused in cycle {cycle} with its ready bit set")
        if awvalid and wvalid and not self.open_writes:
            part = value_of(h.s_axi_awuser)
            if (value_of(h.wr_part_ready) >> part) & 1:
                self.ready_promise_checks += 1
                if not (awready and wready):
                    raise AssertionError(f"AW of partition {part} refused in cycle {cycle} with its ready bit set")

        # WRITE REQUESTS
        if awvalid and awready:
            if not (wvalid and wready) or self.open_writes:
                raise AssertionError(f"AW accepted in cycle {cycle} without its first W beat")
            request = self.presented_aw.popleft()
            self._check_presented_on_ready(request, cycle, value_of(h.wr_part_ready))
            request.beats_left = request.length + 1
            request.accept_cycle = cycle
            self.accepted.append(request)
            self.open_writes.append(request)
        if wvalid and wready:
            if not self.open_writes:
                raise AssertionError(f"W beat accepted in cycle {cycle} without its AW")
            request = self.open_writes[0]
            request.beats_left -= 1
            if request.beats_left == 0:
                self.open_writes.popleft()
                resp = next(iter(request.resp))
                request.record = tlm.write_accepted(
                    request.accept_cycle, request.rid, request.addr >> 6, request.data, request.strb, resp
                )
                request.record.request = request
                self.last_progress = cycle

        # READ REQUESTS
        if arvalid and arready:
            request = self.presented_ar.popleft()
            self._check_presented_on_ready(request, cycle, value_of(h.rd_part_ready))
            request.accept_cycle = cycle
            self.accepted.append(request)
            request.record = tlm.read_issued(cycle, request.rid, request.addr >> 6, request.length + 1, request.resp)
            request.record.request = request

        # RESPONSES
        if value_of(h.s_axi_bvalid) and value_of(h.s_axi_bready):
            write = tlm.write_response(cycle, value_of(h.s_axi_bid), value_of(h.s_axi_bresp))
            write.request.responses.append(value_of(h.s_axi_bresp))
            write.request.b_cycle = cycle
            write.request.done.set()
            if self.response_log is not None:
                self.response_log.append(f"{cycle} B id {value_of(h.s_axi_bid):#x} resp {value_of(h.s_axi_bresp)}")
            self.last_progress = cycle
        if value_of(h.s_axi_rvalid) and value_of(h.s_axi_rready):
            rresp = value_of(h.s_axi_rresp)
            data = value_of(h.s_axi_rdata).to_bytes(LINE_BYTES, "little")
            read = tlm.read_beat(cycle, value_of(h.s_axi_rid), data, rresp, value_of(h.s_axi_rlast))
            self.r_beats.append((cycle, rresp))
            if self.response_log is not None:
                self.response_log.append(f"{cycle} R id {value_of(h.s_axi_rid):#x} resp {rresp} "
                                         f"last {value_of(h.s_axi_rlast)} data {data.hex()}")
            read.request.responses.append(rresp)
            read.request.data = data
            if read.beats_seen == read.beats:
                read.request.r_cycle = cycle
                read.request.done.set()
            self.last_progress = cycle

        # The sinks keep what they see, so empty them.
        if not self.b.empty():
            self.b.clear()
        if not self.r.empty():
            self.r.clear()

    def _check_presented_on_ready(self, request, cycle, ready):
        """A request that the mesh or the queue driver presented on its partition's ready bit is taken at once."""
        present_cycle = getattr(request, "present_cycle", None)
        if request.raw or present_cycle is None:
            return
        if present_cycle != cycle or not (ready >> request.part) & 1:
            kind = "AW" if request.write else "AR"
            raise AssertionError(
                f"{kind} of partition {request.part} presented in cycle {present_cycle} was accepted in cycle "
                f"{cycle} with its ready bit {'set' if (ready >> request.part) & 1 else 'clear'}"
            )
        self.promised_accepts += 1

    # BACKPRESSURE

    def set_backpressure(self, r_ready_percent=100, b_ready_percent=100):
        rng = random.Random(self.rng.randrange(1 << 30))

        def pattern(percent):
            while True:
                yield rng.randrange(100) >= percent

        # Stopping a pause generator leaves the last value in place, so clear it as well.
        for sink, percent in ((self.r, r_ready_percent), (self.b, b_ready_percent)):
            sink.set_pause_generator(pattern(percent) if percent < 100 else None)
            if percent >= 100:
                sink.pause = False


class PartitionStream:
    """Requests of one partition for the partition mesh, made on demand by make(cycle).

    make returns a Request or None when the partition has nothing to send in that cycle. The stream keeps one
    request at its head until the mesh presents it.
    """

    def __init__(self, make):
        self.make = make
        self.pending = None
        self.sent = []

    def head(self, cycle):
        if self.pending is None:
            self.pending = self.make(cycle)
        return self.pending

    def take(self):
        request = self.pending
        self.pending = None
        self.sent.append(request)
        return request


async def settle():
    await Timer(1, unit="ps")


async def lean_bring_up(dut, config, extra_writes=()):
    """Bring-up with APB driven directly and no per-cycle models, for long runs at simulator speed.

    The caller drives the AXI ports and answers RDs itself. Returns a TopEnv whose only live parts are its
    configuration and its direct APB access.
    """
    env = TopEnv(dut, config)
    dut.rst_ni.value = 0
    dut.prst_ni.value = 0
    Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start(start_high=False)

    # Every pclk edge costs a model evaluation, so a long run with no APB access can stop this clock.
    env.pclk_clock = Clock(dut.pclk, PCLK_PERIOD_PS, unit="ps")
    env.pclk_clock.start(start_high=False)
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

    for addr, data in list(config.register_writes()) + list(extra_writes):
        error, _ = await env.apb_access(addr, True, data)
        assert not error, f"register write {addr:#x} got PSLVERR"
    await env.apb_access(REG_CTRL, True, config.ctrl)
    for _ in range(400):
        _, status = await env.apb_access(REG_STATUS, False)
        if status & STATUS_INIT_DONE:
            return env
    raise AssertionError("STATUS.INIT_DONE not set after CTRL.ENABLE")


class ReadResponder:
    """Answers every RD on lane 0 with one fixed burst at its due cycle, for runs without the device model."""

    def __init__(self, dut, timing, burst):
        self.timing = timing
        self.due = deque()
        self.bursts = 0
        self.cmd_valid = dut.phy_cmd_valid
        self.cmd_code = dut.phy_cmd_code
        self.cmd_slot = dut.phy_cmd_slot
        self.rddata_valid = dut.phy_rddata_valid
        self.rddata_valid.value = 0
        self.driven = 0
        dut.phy_rddata.value = burst

    def step(self, cycle):
        """Call once after each rising edge. cycle is the number of the cycle that starts.

        Only lane 0 carries RDs, and the burst never changes, so the command fields are read only for a valid lane 0
        and the valid input is written only when it changes.
        """
        due = self.due
        if value_of(self.cmd_valid) & 1 and value_of(self.cmd_code) & 0xF == CMD_RD:
            slot = value_of(self.cmd_slot) & 7
            due.append(cycle - 1 + (slot + self.timing.cl) // 8 + self.timing.phy_rd_lat)
        drive = 0
        if due:
            if due[0] < cycle:
                raise AssertionError(f"read burst due in cycle {due[0]} missed")
            if due[0] == cycle:
                due.popleft()
                self.bursts += 1
                drive = 1
        if drive != self.driven:
            self.rddata_valid.value = drive
            self.driven = drive
