from dataclasses import dataclass, field, fields, replace

import tc_bus as bus
from tc_bus import CMD_ACT, CMD_PRE, CMD_PREAB, CMD_PRESB, CMD_RD, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, CMD_WR

NEVER = -(10**9)
BURST_CLOCKS = 8
HISTORY = 64  # commands of each kind kept per rank, far more than any rule reaches back

TWO_CLOCK = {CMD_ACT, CMD_RD, CMD_WR}
PRECHARGES = {CMD_PRE, CMD_PREAB, CMD_PRESB}
REFRESHES = {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB}
ALL_BANK = {CMD_PREAB, CMD_REFAB, CMD_RFMAB}
SAME_BANK = {CMD_PRESB, CMD_REFSB, CMD_RFMSB}
MAINT_COMMANDS = {CMD_PRE} | ALL_BANK | SAME_BANK
LANE_COMMANDS = {
    bus.LANE_COL: {CMD_RD, CMD_WR},
    bus.LANE_ROW0: {CMD_ACT, CMD_PRE},
    bus.LANE_ROW1: {CMD_ACT, CMD_PRE},
    bus.LANE_MAINT: {CMD_PREAB, CMD_PRESB, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB},
}


@dataclass
class Timing:
    """Timing register values in DRAM clocks, reset values of the specification."""

    t_rcd: int = 42
    t_rp: int = 42
    t_ras: int = 84
    t_rc: int = 126
    cl: int = 42
    cwl: int = 40
    t_wr: int = 78
    t_rtp: int = 20
    t_ccd_s: int = 8
    t_ccd_l: int = 13
    t_rrd_s: int = 8
    t_rrd_l: int = 13
    t_faw: int = 32
    t_wtr_s: int = 7
    t_wtr_l: int = 26
    t_rtw: int = 14
    t_rtrs: int = 2
    t_ppd: int = 2
    phy_rd_lat: int = 2
    t_rfc: int = 767
    t_rfcsb: int = 338
    t_refi: int = 10140

    def word(self):
        return bus.pack("timing", **{item.name: getattr(self, item.name) for item in fields(self)})

    @property
    def write_recovery(self):
        return self.cwl + BURST_CLOCKS + self.t_wr

    def write_to_read(self, same_group):
        return self.cwl + BURST_CLOCKS + (self.t_wtr_l if same_group else self.t_wtr_s)


def random_timing(rng):
    """Random register values that a DDR5 device could ask for, CL and CWL within their legal ranges.

    tRC is drawn as tRAS + tRP, as for a DDR5 device. test_refresh_after_trp_before_trc covers a longer tRC.
    """
    t_ras = rng.randint(30, 110)
    t_rp = rng.randint(16, 60)
    t_rrd_s = rng.randint(8, 12)
    t_ccd_s = rng.randint(8, 10)
    t_wtr_s = rng.randint(2, 16)
    t_rfc = rng.randint(80, 500)
    return Timing(
        t_rcd=rng.randint(12, 60), t_rp=t_rp, t_ras=t_ras, t_rc=t_ras + t_rp,
        cl=rng.randint(32, 80), cwl=rng.randint(32, 72), t_wr=rng.randint(12, 100), t_rtp=rng.randint(8, 30),
        t_ccd_s=t_ccd_s, t_ccd_l=rng.randint(t_ccd_s, 24), t_rrd_s=t_rrd_s, t_rrd_l=rng.randint(t_rrd_s, 24),
        t_faw=rng.randint(4 * t_rrd_s - 8, 80), t_wtr_s=t_wtr_s, t_wtr_l=rng.randint(t_wtr_s, 40),
        t_rtw=rng.randint(8, 40), t_rtrs=rng.randint(1, 6), t_ppd=rng.randint(2, 4),
        phy_rd_lat=rng.randint(1, 4), t_rfc=t_rfc, t_rfcsb=rng.randint(40, t_rfc), t_refi=10140)


@dataclass
class Command:
    code: int
    rank: int
    bg: int = 0
    ba: int = 0
    row: int = 0
    col: int = 0
    ap: int = 0
    clock: int = 0
    lane: int = 0

    @property
    def bank(self):
        return bus.bank_index(self.rank, self.bg, self.ba)

    def clocks(self):
        return [self.clock, self.clock + 1] if self.code in TWO_CLOCK else [self.clock]

    def __str__(self):
        name = bus.CMD_NAMES.get(self.code, str(self.code)) + ("A" if self.ap and self.code in (CMD_RD, CMD_WR) else "")
        cycle, slot = divmod(self.clock, bus.SLOTS)
        return (f"{name} lane {self.lane} clock {self.clock} (cycle {cycle} slot {slot}) rank {self.rank} "
                f"bg {self.bg} ba {self.ba} row {self.row:#x} col {self.col:#x}")


@dataclass
class Bank:
    open: bool = False
    row: int = 0
    act: int = NEVER
    rd: int = NEVER
    wr: int = NEVER
    closed_at: int = NEVER  # clock of the last precharge, explicit or automatic
    auto_pre_at: int = NEVER  # auto-precharge clock while it is still ahead
    busy_until: int = NEVER  # REFsb and RFMsb

    def holds_row(self, clock):
        """Row still open in the DRAM at this clock, including a pending auto-precharge."""
        return self.open or clock < self.auto_pre_at


@dataclass
class Rank:
    acts: list = field(default_factory=list)  # (clock, bg, ba)
    rds: list = field(default_factory=list)  # (clock, bg)
    wrs: list = field(default_factory=list)
    pres: list = field(default_factory=list)
    busy_until: int = NEVER  # REFab and RFMab


class TimingModel:
    """Every timing rule of the specification over the commands issued so far."""

    def __init__(self, timing):
        self.t = timing
        self.banks = [Bank() for _ in range(bus.NUM_BANK)]
        self.ranks = [Rank() for _ in range(bus.NUM_RANK)]
        self.bursts = []  # (start, end, rank)
        self.bus_clocks = set()
        self.trace = []

    # BANKS A COMMAND COVERS
    def covered(self, cmd):
        if cmd.code in ALL_BANK:
            return [bus.bank_index(cmd.rank, bg, ba) for bg in range(bus.NUM_BG) for ba in range(bus.NUM_BA)]
        if cmd.code in SAME_BANK:
            return [bus.bank_index(cmd.rank, bg, cmd.ba) for bg in range(bus.NUM_BG)]
        return [cmd.bank]

    # RULES
    def violations(self, cmd, clock, extras=()):
        """Rules that cmd at this clock would break after the extras placed earlier in the same cycle.

        Between commands of one cycle the rules are applied in lane order, as the microarchitecture note
        resolves the lanes: a command must follow every command of an earlier lane that a rule ties it to,
        even where the specification alone would let it go in an earlier slot.
        """
        t = self.t
        bad = []
        taken = self.bus_clocks.union(*(extra.clocks() for extra in extras))
        span = [clock, clock + 1] if cmd.code in TWO_CLOCK else [clock]
        if any(item in taken for item in span):
            bad.append("command bus")
        rank = self.ranks[cmd.rank]
        if clock < rank.busy_until:
            bad.append("tRFC")
        for index in self.covered(cmd):
            if clock < self.banks[index].busy_until:
                bad.append("tRFCsb")
                break
        same_rank = [extra for extra in extras if extra.rank == cmd.rank]

        if cmd.code in PRECHARGES:
            pres = rank.pres + [extra.clock for extra in same_rank if extra.code in PRECHARGES]
            if any(clock - other < t.t_ppd for other in pres):
                bad.append("tPPD")
            for index in self.covered(cmd):
                bank = self.banks[index]
                if bank.holds_row(clock):
                    if clock - bank.act < t.t_ras:
                        bad.append("tRAS")
                    if clock - bank.rd < t.t_rtp:
                        bad.append("tRTP")
                    if clock - bank.wr < t.write_recovery:
                        bad.append("tWR")
        elif cmd.code in REFRESHES:
            for index in self.covered(cmd):
                bank = self.banks[index]
                if bank.holds_row(clock):
                    bad.append("refresh of an open bank")
                elif clock - bank.closed_at < t.t_rp:
                    bad.append("tRP before refresh")
        elif cmd.code == CMD_ACT:
            bank = self.banks[cmd.bank]
            if bank.open:
                bad.append("ACT to an open bank")
            if clock - bank.act < t.t_rc:
                bad.append("tRC")
            if clock - bank.closed_at < t.t_rp:
                bad.append("tRP")
            acts = rank.acts + [(extra.clock, extra.bg, extra.ba) for extra in same_rank if extra.code == CMD_ACT]
            for other, bg, ba in acts:
                if (bg, ba) == (cmd.bg, cmd.ba):
                    continue
                need = t.t_rrd_l if bg == cmd.bg else t.t_rrd_s
                if clock - other < need:
                    bad.append("tRRD_L" if bg == cmd.bg else "tRRD_S")
            window = sorted([other for other, _, _ in acts] + [clock])
            if any(window[i + 4] - window[i] < t.t_faw for i in range(len(window) - 4)):
                bad.append("tFAW")
        else:
            bank = self.banks[cmd.bank]
            if not bank.open:
                bad.append("column command to a closed bank")
            elif bank.row != cmd.row:
                bad.append("column command to a row that is not open")
            if clock - bank.act < t.t_rcd:
                bad.append("tRCD")
            if cmd.code == CMD_RD:
                for other, bg in rank.rds:
                    if clock - other < (t.t_ccd_l if bg == cmd.bg else t.t_ccd_s):
                        bad.append("tCCD_L" if bg == cmd.bg else "tCCD_S")
                for other, bg in rank.wrs:
                    if clock - other < t.write_to_read(bg == cmd.bg):
                        bad.append("tWTR_L" if bg == cmd.bg else "tWTR_S")
                start = clock + t.cl
            else:
                for other, bg in rank.wrs:
                    if clock - other < (t.t_ccd_l if bg == cmd.bg else t.t_ccd_s):
                        bad.append("tCCD_L" if bg == cmd.bg else "tCCD_S")
                for other, _ in rank.rds:
                    if clock - other < t.t_rtw:
                        bad.append("tRTW")
                start = clock + t.cwl
            # bursts follow their commands in command order, and never overlap
            for other_start, other_end, other_rank in self.bursts:
                gap = t.t_rtrs if other_rank != cmd.rank else 0
                if start < other_end:
                    bad.append("data bus order" if start < other_start else "data bus overlap")
                elif start < other_end + gap:
                    bad.append("tRTRS")
        return bad

    def bank_allows(self, index, code, clock):
        """Rules of the bank itself for a command at this clock, rank and bus rules aside."""
        t = self.t
        bank = self.banks[index]
        if clock < bank.busy_until or clock < self.ranks[index >> 5].busy_until:
            return False
        if code == CMD_ACT:
            return not bank.open and clock - bank.act >= t.t_rc and clock - bank.closed_at >= t.t_rp
        if code == CMD_PRE:
            return (bank.open and clock - bank.act >= t.t_ras and clock - bank.rd >= t.t_rtp
                    and clock - bank.wr >= t.write_recovery)
        return bank.open and clock - bank.act >= t.t_rcd

    def earliest_slot(self, cmd, cycle, extras=()):
        """First slot of the cycle at which cmd breaks no rule, or None."""
        for slot in range(bus.SLOTS):
            if not self.violations(cmd, bus.SLOTS * cycle + slot, extras):
                return slot
        return None

    # STATE UPDATE
    def apply(self, cmd):
        t = self.t
        clock = cmd.clock
        self.trace.append(cmd)
        self.bus_clocks.update(cmd.clocks())
        self.bus_clocks = {item for item in self.bus_clocks if item >= clock - bus.SLOTS}
        rank = self.ranks[cmd.rank]
        if cmd.code in PRECHARGES:
            rank.pres = (rank.pres + [clock])[-HISTORY:]
            for index in self.covered(cmd):
                bank = self.banks[index]
                bank.open = False
                bank.auto_pre_at = NEVER
                bank.closed_at = max(bank.closed_at, clock)
        elif cmd.code in (CMD_REFAB, CMD_RFMAB):
            rank.busy_until = clock + t.t_rfc
        elif cmd.code in (CMD_REFSB, CMD_RFMSB):
            for index in self.covered(cmd):
                self.banks[index].busy_until = clock + t.t_rfcsb
        elif cmd.code == CMD_ACT:
            bank = self.banks[cmd.bank]
            bank.open = True
            bank.row = cmd.row
            bank.act = clock
            bank.rd = NEVER
            bank.wr = NEVER
            rank.acts = (rank.acts + [(clock, cmd.bg, cmd.ba)])[-HISTORY:]
        else:
            bank = self.banks[cmd.bank]
            if cmd.code == CMD_RD:
                bank.rd = clock
                rank.rds = (rank.rds + [(clock, cmd.bg)])[-HISTORY:]
                start = clock + t.cl
            else:
                bank.wr = clock
                rank.wrs = (rank.wrs + [(clock, cmd.bg)])[-HISTORY:]
                start = clock + t.cwl
            self.bursts = (self.bursts + [(start, start + BURST_CLOCKS, cmd.rank)])[-HISTORY:]
            if cmd.ap:
                if cmd.code == CMD_RD:
                    # the device holds a read's auto-precharge until write recovery of the row's last WR ends
                    precharge = max(clock + t.t_rtp, bank.act + t.t_ras, bank.wr + t.write_recovery)
                else:
                    precharge = max(clock + t.write_recovery, bank.act + t.t_ras)
                bank.open = False
                bank.auto_pre_at = precharge
                bank.closed_at = precharge

    def copy(self):
        other = TimingModel(self.t)
        other.banks = [replace(bank) for bank in self.banks]
        other.ranks = [Rank(list(rank.acts), list(rank.rds), list(rank.wrs), list(rank.pres), rank.busy_until)
                       for rank in self.ranks]
        other.bursts = list(self.bursts)
        other.bus_clocks = set(self.bus_clocks)
        return other
