import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from qdc_tb.device_model import (CMD_ACT, CMD_PRE, CMD_PREAB, CMD_PRESB, CMD_RD, CMD_REFAB, CMD_REFSB, CMD_RFMAB,
                                 CMD_RFMSB, CMD_WR)
from tracker_model import NUM_BA, NUM_BANK, NUM_BG, NUM_RANK, TrackerModel, bank_index, rank_banks, set_banks

NUM_LANE = 4

# ACT of one bank no more often than every tRC, 126 DRAM clocks at the reset timing
TRC_CYCLES = 16

# An ACT on tc_issue in cycle n must show as a pending bit by cycle n + 3: the note lets the last ACT that missed
# the bit reach tc_issue five cycles after the one that set it, and the scheduler's S1a, S1b and S2 stages take
# two of those. An RFM in cycle n must have cleared its banks' bits by cycle n + 2.
RISE_LATENCY = 3
CLEAR_LATENCY = 2

WATCHDOG_CYCLES = 200_000


@dataclass
class Cmd:
    code: int
    rank: int = 0
    bg: int = 0
    ba: int = 0
    row: int = 0
    slot: int = 0

    @property
    def bank(self):
        return bank_index(self.rank, self.bg, self.ba)


def covered_banks(command):
    if command.code == CMD_RFMAB:
        return rank_banks(command.rank)
    if command.code == CMD_RFMSB:
        return set_banks(command.rank, command.ba)
    return []


class Bench:
    """Drives tc_issue cycle by cycle and checks rh_ref_rfm_pending against the space-saving model."""

    def __init__(self, dut, threshold, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.threshold = threshold
        self.model = TrackerModel(threshold)
        self.cycle = 0
        self.grace = [[] for _ in range(NUM_BANK)]  # (old value, last cycle it may still show)
        self.last_act = [-TRC_CYCLES] * NUM_BANK
        self.rfm_queue = []  # (due cycle, command)
        self.rises_seen = 0
        self.previous = 0
        self.log = dut._log

    # SETUP

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self._drive({})
        dut.enable_i.value = 1
        dut.rh_threshold_i.value = self.threshold
        cocotb.start_soon(Clock(dut.clk_i, 3080, unit="ps").start(start_high=False))
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        self.previous = 0

    async def reset(self, cycles=3):
        """Core reset in the middle of a run: every table starts empty again."""
        self.dut.rst_ni.value = 0
        self._drive({})
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()
        self.grace = [[] for _ in range(NUM_BANK)]
        self.rfm_queue.clear()
        await RisingEdge(self.dut.clk_i)
        self.previous = 0

    # CYCLE

    def _drive(self, lanes):
        fields = {name: 0 for name in ("valid", "cmd", "slot", "rank", "bg", "ba", "row", "col", "part")}
        widths = {"cmd": 4, "slot": 3, "rank": 1, "bg": 3, "ba": 2, "row": 16, "col": 7, "part": 4}
        for lane, command in lanes.items():
            fields["valid"] |= 1 << lane
            values = {
                "cmd": command.code,
                "slot": command.slot,
                "rank": command.rank,
                "bg": command.bg,
                "ba": command.ba,
                "row": command.row,
                "col": self.rng.randrange(128),
                "part": self.rng.randrange(16),
            }
            for name, width in widths.items():
                fields[name] |= values[name] << (width * lane)
        for name, value in fields.items():
            getattr(self.dut, f"issue_{name}_i").value = value

    async def step(self, lanes):
        """One cycle with the given commands on tc_issue (lane -> Cmd), then the check of that cycle."""
        acts = [command.rank for lane, command in lanes.items() if command.code == CMD_ACT]
        assert len(acts) == len(set(acts)), "stimulus put two ACTs of one rank in a cycle"
        self._drive(lanes)
        await ReadOnly()
        self._check(int(self.dut.rh_ref_rfm_pending_o.value))
        await RisingEdge(self.dut.clk_i)

        # The model takes the cycle's commands in lane order; an ACT and an RFM never share a bank in one cycle.
        before = list(self.model.pending)
        for lane in sorted(lanes):
            command = lanes[lane]
            if command.code == CMD_ACT:
                self.last_act[command.bank] = self.cycle
                self.model.activate(command.bank, command.row)
            elif command.code in (CMD_RFMAB, CMD_RFMSB):
                self.model.mitigate(covered_banks(command))
        for bank in range(NUM_BANK):
            if before[bank] != self.model.pending[bank]:
                latency = RISE_LATENCY if self.model.pending[bank] else CLEAR_LATENCY
                self.grace[bank].append((before[bank], self.cycle + latency - 1))
        self.cycle += 1
        if self.cycle > WATCHDOG_CYCLES:
            raise AssertionError(f"tracker bench ran past {WATCHDOG_CYCLES} cycles")

    def _check(self, seen):
        for bank in range(NUM_BANK):
            self.grace[bank] = [entry for entry in self.grace[bank] if entry[1] >= self.cycle]
            bit = bool((seen >> bank) & 1)
            expected = self.model.pending[bank]
            if bit == expected or any(old == bit for old, _ in self.grace[bank]):
                continue
            if bit:
                raise AssertionError(
                    f"cycle {self.cycle}: bank {bank} RFM-pending, but no row of it has reached RH_THRESHOLD "
                    f"{self.threshold} in the model since its last RFM"
                )
            raise AssertionError(
                f"cycle {self.cycle}: bank {bank} not RFM-pending, but the model reached RH_THRESHOLD "
                f"{self.threshold} more than {RISE_LATENCY} cycles ago, or no covering RFM has issued"
            )
        rises = seen & ~self.previous
        self.rises_seen += bin(rises).count("1")
        self.previous = seen

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step({})

    # STIMULUS

    def eligible(self, rank, blocked=()):
        """Banks of a rank that may take an ACT now: not pending, tRC since their last ACT, not blocked."""
        return [
            bank
            for bank in range(rank * 32, rank * 32 + 32)
            if not self.model.pending[bank] and self.cycle - self.last_act[bank] >= TRC_CYCLES and bank not in blocked
        ]

    def schedule_rfm(self, bank, all_bank, delay):
        rank, rest = divmod(bank, 32)
        ba = rest % NUM_BA
        code = CMD_RFMAB if all_bank else CMD_RFMSB
        self.rfm_queue.append((self.cycle + delay, Cmd(code, rank=rank, ba=ba, slot=self.rng.randrange(8))))

    async def traffic(self, cycles, pick, act_rate=1.0, all_bank=False, rfm_delay=(4, 40), noise=0.1, ranks=(0, 1)):
        """Runs ACT traffic with RFMs for pending banks. pick(rank, banks) returns (bank, row) or None."""
        rng = self.rng
        for _ in range(cycles):
            lanes = {}

            # Maintenance lane: a due RFM, or now and then a refresh or precharge, which must not clear anything
            due = [entry for entry in self.rfm_queue if entry[0] <= self.cycle]
            covered = set()
            if due:
                self.rfm_queue.remove(due[0])
                lanes[3] = due[0][1]
                covered = set(covered_banks(due[0][1]))
            elif rng.random() < noise:
                code = rng.choice((CMD_REFAB, CMD_REFSB, CMD_PREAB, CMD_PRESB))
                lanes[3] = Cmd(code, rank=rng.randrange(NUM_RANK), ba=rng.randrange(NUM_BA), slot=rng.randrange(8))

            # Row lanes: one ACT per rank at most, the free lane may carry a PRE
            row_lanes = [1, 2]
            rng.shuffle(row_lanes)
            for rank in ranks:
                if rng.random() >= act_rate:
                    continue
                choice = pick(rank, self.eligible(rank, covered))
                if choice is None:
                    continue
                bank, row = choice
                bg, ba = divmod(bank % 32, NUM_BA)
                lane = row_lanes.pop()
                lanes[lane] = Cmd(CMD_ACT, rank=rank, bg=bg, ba=ba, row=row, slot=rng.randrange(8))
                before = self.model.pending[bank]
                if self._would_pend(bank, row) and not before:
                    self.schedule_rfm(bank, all_bank, rng.randrange(*rfm_delay))
            if row_lanes and rng.random() < noise:
                lanes[row_lanes.pop()] = Cmd(
                    CMD_PRE, rank=rng.randrange(NUM_RANK), bg=rng.randrange(NUM_BG), ba=rng.randrange(NUM_BA)
                )
            if rng.random() < noise:
                lanes[0] = Cmd(rng.choice((CMD_RD, CMD_WR)), rank=rng.randrange(NUM_RANK), bg=rng.randrange(NUM_BG),
                               ba=rng.randrange(NUM_BA), row=rng.randrange(1 << 16))
            await self.step(lanes)

    def _would_pend(self, bank, row):
        table = self.model.tables[bank]
        count = table.count_of(row)
        if count == 0:
            count = min(table.counts)
        return count + 1 >= self.threshold

    async def finish(self, cycles=40):
        """Lets every queued RFM issue and every latency window close."""
        while self.rfm_queue:
            due = min(self.rfm_queue, key=lambda entry: entry[0])
            self.rfm_queue.remove(due)
            await self.step({3: due[1]})
        await self.idle(cycles)
        self.log.info("%d cycles, %d pending events in the model, %d rises seen", self.cycle,
                      self.model.pending_events, self.rises_seen)
