import os
import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import tc_bus as bus
from tc_bus import CMD_ACT, CMD_PRE, CMD_PREAB, CMD_PRESB, CMD_RD, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, CMD_WR
from tc_model import LANE_COMMANDS, MAINT_COMMANDS, Command, TimingModel

MAINT_BOUND = 400  # cycles a held maintenance request may wait before the bench calls it stuck


class CheckError(AssertionError):
    pass


class Bench:
    """Drives the timing checker one cycle at a time and checks every issued command against the model.

    Inputs given to step() are presented in the current cycle (S2). Their commands show on tc_issue_o in
    the next cycle, at clock 8 * (that cycle) + slot, together with the bank state they produce.
    """

    def __init__(self, dut, timing):
        self.dut = dut
        self.timing = timing
        self.model = TimingModel(timing)
        self.cycle = 0
        self.enabled = False
        self.fatal = 0
        self.maint = None  # request held until tc_issue shows it
        self.maint_since = 0
        self.maint_shown = False
        self.issued = []  # every command, in issue order
        self.stats = {}
        self.open_cases = 0
        self.checked_slots = 0
        self.last_placed = []
        self.maint_out = False
        self.picks = {}
        self.placed = []

    # SETUP
    def cfg_word(self, enable):
        return bus.pack("cfg", enable=int(enable), tim=self.timing.word())

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, 10, unit="ns").start()
        dut.rst_ni.value = 0
        dut.cfg_i.value = self.cfg_word(False)
        dut.phy_ready_i.value = 1
        dut.phy_fatal_i.value = 0
        self._drive(None, None, [None, None])
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        # the timing fields are written while ENABLE is low, as firmware does
        dut.cfg_i.value = self.cfg_word(True)
        for _ in range(2):
            await FallingEdge(dut.clk_i)
        self.enabled = True
        self.cycle = 0

    def _drive(self, maint, col, rows):
        self.dut.ref_tc_maint_i.value = bus.pack("maint", **maint) if maint else 0
        self.dut.sched_col_pick_i.value = bus.pack("col_pick", **col) if col else 0
        self.dut.sched_row_pick_i.value = bus.pack_array("row_pick", [row or {} for row in rows])

    # MAINTENANCE HANDSHAKE
    def request(self, cmd, rank, bg=0, ba=0):
        assert self.maint is None, "a maintenance request is already held"
        self.maint = dict(valid=1, cmd=cmd, rank=rank, bg=bg, ba=ba)
        self.maint_since = self.cycle
        self.maint_shown = False

    # ONE CYCLE
    async def step(self, col=None, rows=(None, None), ready=1):
        """Present picks for one cycle and check what they give. Returns the commands issued."""
        rows = list(rows) + [None] * (2 - len(rows))
        maint = self.maint
        repeat = self.maint_shown  # the request stays up in the cycle that shows its issue
        if self.maint_shown:
            self.maint = None
        elif maint is not None and self.cycle - self.maint_since > MAINT_BOUND:
            raise CheckError(f"cycle {self.cycle}: {bus.CMD_NAMES[maint['cmd']]} rank {maint['rank']} "
                             f"held {MAINT_BOUND} cycles without issue")
        self._drive(maint, col, rows)
        self.dut.phy_ready_i.value = ready
        self.dut.phy_fatal_i.value = self.fatal
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        lanes = bus.unpack_array("issue", int(self.dut.tc_issue_o.value), bus.NUM_LANE)
        states = bus.unpack_array("bank_state", int(self.dut.tc_bank_state_o.value), bus.NUM_BANK)
        gate = ready and self.enabled and not self.fatal
        picks = {bus.LANE_MAINT: None if repeat else maint, bus.LANE_COL: col,
                 bus.LANE_ROW0: rows[0], bus.LANE_ROW1: rows[1]}
        issued = self._check_cycle(lanes, picks, gate)
        if maint is not None and not repeat and self.maint_out:
            self.maint_shown = True
        self._check_bank_state(states)
        return issued

    def _fail(self, message):
        picks = "\n".join(f"  lane {lane}: {pick}" for lane, pick in self.picks.items() if pick)
        placed = "\n".join(f"  {cmd}" for cmd in self.placed)
        banks = {bus.bank_index(cmd.rank, cmd.bg, cmd.ba) for cmd in self.placed}
        banks |= {pick["bank"] for pick in self.picks.values() if pick and "bank" in pick}
        history = [cmd for cmd in self.issued if cmd.bank in banks or cmd.code in MAINT_COMMANDS]
        history = "\n".join(f"  {cmd}" for cmd in history[-24:])
        recent = "\n".join(f"  {cmd}" for cmd in self.issued[-12:])
        if os.environ.get("TIMING_TRACE"):
            with open(os.environ["TIMING_TRACE"], "w") as handle:
                handle.write("\n".join(str(cmd) for cmd in self.issued) + "\n")
        raise CheckError(f"cycle {self.cycle}: {message}\ntiming: {self.timing}\npicks of the cycle:\n{picks}\n"
                         f"issued earlier in the cycle:\n{placed}\nlast commands:\n{recent}\n"
                         f"last commands of the picked banks and maintenance:\n{history}")

    def _command_of(self, lane, pick):
        if lane == bus.LANE_MAINT:
            return Command(pick["cmd"], pick["rank"], pick["bg"], pick["ba"], lane=lane)
        rank, bg, ba = bus.bank_fields(pick.get("bank", 0))
        if lane == bus.LANE_COL:
            return Command(CMD_WR if pick.get("write") else CMD_RD, rank, bg, ba, pick.get("row", 0),
                           pick.get("col", 0), pick.get("ap", 0), lane=lane)
        return Command(CMD_PRE if pick.get("pre") else CMD_ACT, rank, bg, ba, pick.get("row", 0), lane=lane)

    def _open_case(self, lane, picks):
        """The specification and the note leave the slot of this pick open: only its legality is checked."""
        pick = picks[lane]
        cmd = self._command_of(lane, pick)
        maint = picks[bus.LANE_MAINT]
        others = [(other, self._command_of(other, picks[other])) for other in (bus.LANE_COL, bus.LANE_ROW0,
                  bus.LANE_ROW1) if other != lane and picks[other]]
        if lane == bus.LANE_MAINT:
            if any(other.rank == cmd.rank for _, other in others):
                return "maintenance with a pick on its rank"
            if cmd.code == CMD_PRE and not self.model.banks[cmd.bank].open:
                return "PRE of a closed bank"
            return None
        if maint is not None and maint["rank"] == cmd.rank:
            return "pick on the rank of a maintenance request"
        if lane == bus.LANE_ROW0 or lane == bus.LANE_ROW1:
            if cmd.code == CMD_PRE and not self.model.banks[cmd.bank].open:
                return "PRE of a closed bank"
            earlier = [other for number, other in others if number < lane]
            if any(other.bank == cmd.bank for other in earlier):
                return "row pick on the bank of an earlier pick"
        return None

    def _check_cycle(self, lanes, picks, gate):
        cycle = self.cycle
        placed = []
        self.last_placed = self.placed
        self.picks = picks
        self.placed = placed
        # a PRE of the maintenance request comes out on the second row lane, which then has no pick of its own
        outs = dict(enumerate(lanes))
        wire = {lane: lane for lane in outs}
        pre_lane = maint_lane(picks[bus.LANE_MAINT])
        if pre_lane != bus.LANE_MAINT:
            if lanes[bus.LANE_MAINT]["valid"]:
                self._fail(f"a maintenance PRE goes out on lane {bus.LANE_MAINT}")
            if picks[pre_lane] is None:
                outs[bus.LANE_MAINT] = lanes[pre_lane]
                outs[pre_lane] = dict(lanes[pre_lane], valid=0)
                wire[bus.LANE_MAINT] = pre_lane
        for lane in (bus.LANE_MAINT, bus.LANE_COL, bus.LANE_ROW0, bus.LANE_ROW1):
            out = outs[lane]
            pick = picks[lane]
            if out["valid"]:
                if pick is None or not pick.get("valid", 0):
                    self._fail(f"lane {wire[lane]} issues {bus.CMD_NAMES.get(out['cmd'])} without a pick")
                if not gate:
                    self._fail(f"lane {wire[lane]} issues {bus.CMD_NAMES.get(out['cmd'])} with the gate low")
                if out["cmd"] not in LANE_COMMANDS[wire[lane]]:
                    self._fail(f"lane {wire[lane]} carries {bus.CMD_NAMES.get(out['cmd'], out['cmd'])}")
                self._check_fields(lane, out, pick)
            if pick is None or not pick.get("valid", 0) or not gate:
                if out["valid"]:
                    placed.append(self._issued_command(wire[lane], out))
                continue
            cmd = self._command_of(lane, pick)
            reason = self._open_case(lane, picks)
            if reason is None:
                expected = self.model.earliest_slot(cmd, cycle, placed)
                if lane == bus.LANE_MAINT and wire[lane] == bus.LANE_MAINT and pre_lane != bus.LANE_MAINT:
                    expected = None  # the second row lane is taken by its own pick
                self.checked_slots += 1
                seen = out["slot"] if out["valid"] else None
                if seen != expected:
                    cmd.clock = bus.SLOTS * cycle + (seen if seen is not None else expected)
                    why = self.model.violations(cmd, cmd.clock, placed)
                    self._fail(f"lane {lane} {cmd}: expected slot {expected}, seen {seen}"
                               + (f" (rules at the seen slot: {', '.join(why)})" if seen is not None else "")
                               + (f" (the expected slot is blocked by nothing)" if seen is None else ""))
            else:
                self.open_cases += 1
                self.stats[reason] = self.stats.get(reason, 0) + 1
            if out["valid"]:
                placed.append(self._issued_command(wire[lane], out))

        self.maint_out = bool(outs[bus.LANE_MAINT]["valid"])

        # legality of the cycle's commands in clock order
        for cmd in sorted(placed, key=lambda item: item.clock):
            broken = self.model.violations(cmd, cmd.clock)
            if broken:
                self._fail(f"{cmd} breaks {', '.join(broken)}")
            self.model.apply(cmd)
            self.issued.append(cmd)
            name = bus.CMD_NAMES[cmd.code]
            self.stats[name] = self.stats.get(name, 0) + 1
        return placed

    def _issued_command(self, lane, out):
        return Command(out["cmd"], out["rank"], out["bg"], out["ba"], out["row"], out["col"], out["ap"],
                       clock=bus.SLOTS * self.cycle + out["slot"], lane=lane)

    def _check_fields(self, lane, out, pick):
        if lane == bus.LANE_MAINT:
            expected = dict(cmd=pick["cmd"], rank=pick["rank"])
            if pick["cmd"] in (CMD_PRE, CMD_PRESB, CMD_REFSB, CMD_RFMSB):
                expected["ba"] = pick["ba"]
            if pick["cmd"] == CMD_PRE:
                expected["bg"] = pick["bg"]
        else:
            rank, bg, ba = bus.bank_fields(pick.get("bank", 0))
            expected = dict(rank=rank, bg=bg, ba=ba, row=pick.get("row", 0), write=pick.get("write", 0),
                            idx=pick.get("idx", 0), part=pick.get("part", 0))
            if lane == bus.LANE_COL:
                expected.update(cmd=CMD_WR if pick.get("write") else CMD_RD, ap=pick.get("ap", 0),
                                col=pick.get("col", 0), tag=pick.get("tag", 0))
            else:
                expected.update(cmd=CMD_PRE if pick.get("pre") else CMD_ACT, charged=pick.get("charged", 0))
        wrong = {name: (out[name], value) for name, value in expected.items() if out[name] != value}
        if wrong:
            self._fail(f"lane {lane} fields (seen, expected): {wrong}")

    def _check_bank_state(self, states):
        # A set flag promises that the bank's own rules allow the command at slot 0 for a pick presented
        # in the next cycle, which shows a cycle later. The flag is registered, so it is held against the
        # commands shown up to this cycle.
        clock = bus.SLOTS * (self.cycle + 2)
        for index, state in enumerate(states):
            for flag, code in (("act_ok", CMD_ACT), ("pre_ok", CMD_PRE), ("rd_ok", CMD_RD), ("wr_ok", CMD_WR)):
                if state[flag] and not self.model.bank_allows(index, code, clock):
                    self._fail(f"bank {index} shows {flag} but its rules refuse {bus.CMD_NAMES[code]} at clock {clock}")
        for index, state in enumerate(states):
            bank = self.model.banks[index]
            if state["open"] != int(bank.open):
                self._fail(f"bank {index} open is {state['open']}, issued commands give {int(bank.open)}")
            if bank.open and state["row"] != bank.row:
                self._fail(f"bank {index} row is {state['row']:#x}, its ACT named {bank.row:#x}")


def maint_lane(maint):
    """Lane on which a maintenance request goes out."""
    return bus.LANE_ROW1 if maint is not None and maint["cmd"] == CMD_PRE else bus.LANE_MAINT


class Traffic:
    """Random picks and maintenance on both ranks, drawn from the model's view of the banks."""

    PROGRAMS = [
        [CMD_PREAB], [CMD_PREAB, CMD_REFAB], [CMD_PREAB, CMD_RFMAB], [CMD_PRESB, CMD_REFSB],
        [CMD_PRESB, CMD_RFMSB], [CMD_PRESB],
    ]

    def __init__(self, bench, seed, ready_low=0.1, bogus=0.03, maint_rate=0.02, working_set=12, stale=False):
        self.bench = bench
        self.stale = stale
        self.view = None
        self.previous = [None]
        self.rng = random.Random(seed)
        self.ready_low = ready_low
        self.bogus = bogus
        self.maint_rate = maint_rate
        self.working = self.rng.sample(range(bus.NUM_BANK), working_set)
        self.program = []  # (cmd, rank, ba) steps after the held request
        self.program_rank = None
        self.program_banks = set()
        self.write_mode = False
        self.avoid_read_ap_after_write = True

    def _bank(self, candidates):
        if not candidates:
            return None
        near = [bank for bank in candidates if bank in self.working]
        if near and self.rng.random() < 0.8:
            return self.rng.choice(near)
        return self.rng.choice(candidates)

    def _maintenance(self):
        bench = self.bench
        rng = self.rng
        if bench.maint is None and not self.program:
            self.program_rank = None
            self.program_banks = set()
            if rng.random() < self.maint_rate:
                rank = rng.randrange(bus.NUM_RANK)
                ba = rng.randrange(bus.NUM_BA)
                steps = rng.choice(self.PROGRAMS)
                self.program = [(cmd, rank, ba) for cmd in steps]
                self.program_rank = rank
                if steps[0] == CMD_PREAB:
                    self.program_banks = {bus.bank_index(rank, bg, b) for bg in range(8) for b in range(4)}
                else:
                    self.program_banks = {bus.bank_index(rank, bg, ba) for bg in range(8)}
        if bench.maint is None and self.program:
            cmd, rank, ba = self.program.pop(0)
            bench.request(cmd, rank, ba=ba)

    def next_cycle(self):
        bench = self.bench
        model = bench.model
        rng = self.rng
        self._maintenance()
        # the scheduler picks from state a cycle old and masks the banks of its previous picks
        now = [(bank.open, bank.row) for bank in model.banks]
        view = self.view if self.stale and self.view else now
        self.view = now
        masked_row = set()
        masked_col = set()
        if self.stale:
            masked_row = {pick["bank"] for pick in self.previous if pick}
            masked_col = {pick["bank"] for pick in self.previous[1:] if pick}
            if self.previous[0] and self.previous[0]["ap"]:
                masked_col.add(self.previous[0]["bank"])
        fenced = set(self.program_banks)
        if self.program_rank is not None and rng.random() < 0.8:
            fenced |= {bank for bank in range(bus.NUM_BANK) if bank >> 5 == self.program_rank}

        # column pick
        if rng.random() < 0.05:
            self.write_mode = not self.write_mode
        col = None
        open_banks = [bank for bank in range(bus.NUM_BANK) if view[bank][0] and bank not in fenced | masked_col]
        if rng.random() < 0.8:
            bogus = rng.random() < self.bogus
            bank = self._bank(list(range(bus.NUM_BANK)) if bogus else open_banks)
            if bank is not None:
                row = view[bank][1] if not bogus else rng.randrange(1 << 16)
                ap = int(rng.random() < 0.15)
                if ap and not self.write_mode and not bogus and self.avoid_read_ap_after_write:
                    # known issue: an RD with auto-precharge that closes inside write recovery
                    ap = int(model.banks[bank].wr + self.bench.timing.write_recovery < 8 * bench.cycle)
                col = dict(valid=1, write=int(self.write_mode), ap=ap,
                           idx=rng.randrange(64), bank=bank, row=row, col=rng.randrange(128),
                           part=rng.randrange(16), tag=rng.randrange(256))

        # row picks
        closed = [bank for bank in range(bus.NUM_BANK) if not view[bank][0] and bank not in fenced | masked_col]
        opened = [bank for bank in range(bus.NUM_BANK) if view[bank][0] and bank not in masked_row]
        if col is not None and rng.random() < 0.95:
            closed = [bank for bank in closed if bank != col["bank"]]
            opened = [bank for bank in opened if bank != col["bank"]]
        draw = rng.random()
        kinds = ([] if draw < 0.1 else ["act", "pre"] if draw < 0.4 else ["act", "act"] if draw < 0.6
                 else ["act"] if draw < 0.72 else ["pre"] if draw < 0.82 else ["pre", "act"] if draw < 0.9
                 else ["pre", "pre"])
        rows = []
        for kind in kinds:
            if kind == "act":
                pool = closed
                if rows and rows[0]["pre"] == 0 and rng.random() < 0.8:
                    pool = [bank for bank in closed if bank >> 5 != rows[0]["bank"] >> 5]
                bank = self._bank(pool)
                if bank is None:
                    continue
                rows.append(dict(valid=1, pre=0, write=rng.randrange(2), idx=rng.randrange(64), bank=bank,
                                 row=rng.randrange(1 << 16), part=rng.randrange(16), charged=rng.randrange(2)))
            else:
                bank = self._bank(opened if rng.random() > self.bogus else list(range(bus.NUM_BANK)))
                if bank is None:
                    continue
                rows.append(dict(valid=1, pre=1, write=rng.randrange(2), idx=rng.randrange(64), bank=bank,
                                 row=view[bank][1], part=rng.randrange(16), charged=rng.randrange(2)))
        ready = int(rng.random() >= self.ready_low)
        self.previous = [col] + rows
        return col, rows, ready


async def run_traffic(dut, timing, seed, cycles, **options):
    bench = Bench(dut, timing)
    await bench.start()
    traffic = Traffic(bench, seed, **options)
    for _ in range(cycles):
        col, rows, ready = traffic.next_cycle()
        await bench.step(col, rows, ready)
    return bench
