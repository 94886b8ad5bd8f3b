import random
from collections import deque
from dataclasses import dataclass, field

from . import ecc_ref

NUM_RANK = 2
NUM_BG = 8
NUM_BA = 4
SLOTS = 8
BURST_CLOCKS = 8

CMD_NOP = 0
CMD_ACT = 1
CMD_RD = 2
CMD_WR = 3
CMD_PRE = 4
CMD_PREAB = 5
CMD_PRESB = 6
CMD_REFAB = 7
CMD_REFSB = 8
CMD_RFMAB = 9
CMD_RFMSB = 10

CMD_NAMES = {
    CMD_NOP: "NOP",
    CMD_ACT: "ACT",
    CMD_RD: "RD",
    CMD_WR: "WR",
    CMD_PRE: "PRE",
    CMD_PREAB: "PREab",
    CMD_PRESB: "PREsb",
    CMD_REFAB: "REFab",
    CMD_REFSB: "REFsb",
    CMD_RFMAB: "RFMab",
    CMD_RFMSB: "RFMsb",
}

LANE_COMMANDS = {
    0: {CMD_RD, CMD_WR},
    1: {CMD_ACT, CMD_PRE},
    2: {CMD_ACT, CMD_PRE},
    3: {CMD_PREAB, CMD_PRESB, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB},
}

TWO_CLOCK_COMMANDS = {CMD_ACT, CMD_RD, CMD_WR}
PRE_TYPE_COMMANDS = {CMD_PRE, CMD_PREAB, CMD_PRESB}
NEVER = -(10**9)
TRACKER_ENTRIES = 16

# The last ACT or column command that may still reach an RFM-pending bank shows this many cycles after the ACT
# that made it pending.
RFM_PENDING_WINDOW = 5


@dataclass
class Timing:
    """Timing register values in DRAM clocks (PHY_RD_LAT in cycles), reset values of the interface."""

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
    postpone_max: int = 4
    pullin_max: int = 0
    rh_threshold: int = 4096


@dataclass
class Command:
    cycle: int
    slot: int
    lane: int
    code: int
    rank: int = 0
    bg: int = 0
    ba: int = 0
    row: int = 0
    col: int = 0  # DRAM column address, low four bits zero
    ap: int = 0

    @property
    def clock(self):
        return SLOTS * self.cycle + self.slot

    def __str__(self):
        name = CMD_NAMES.get(self.code, str(self.code))
        return (
            f"{name}{'A' if self.ap and self.code in (CMD_RD, CMD_WR) else ''} cycle {self.cycle} slot {self.slot} "
            f"lane {self.lane} rank {self.rank} bg {self.bg} ba {self.ba} row {self.row:#x} col {self.col:#x}"
        )


class DeviceViolation(AssertionError):
    def __init__(self, rule, message):
        super().__init__(f"{rule}: {message}")
        self.rule = rule


@dataclass
class Bank:
    known: bool = False  # closed by a PREab or PRE since reset
    open: bool = False
    row: int = 0
    act: int = NEVER
    closed_at: int = NEVER  # clock of the last PRE, explicit or automatic
    last_rd: int = NEVER
    last_wr: int = NEVER
    busy_until: int = NEVER  # REFsb and RFMsb


@dataclass
class Rank:
    initialised: bool = False
    acts: deque = field(default_factory=lambda: deque(maxlen=4))
    last_act: int = NEVER
    last_act_bg: list = field(default_factory=lambda: [NEVER] * NUM_BG)
    last_rd: int = NEVER
    last_rd_bg: list = field(default_factory=lambda: [NEVER] * NUM_BG)
    last_wr: int = NEVER
    last_wr_bg: list = field(default_factory=lambda: [NEVER] * NUM_BG)
    last_pre: int = NEVER
    busy_until: int = NEVER
    refreshes: float = 0.0
    set_refreshes: list = field(default_factory=lambda: [0] * NUM_BA)


@dataclass
class Corruption:
    device: int
    mode: str  # "stuck" or "random"
    value: int = 0
    address: tuple = None  # (rank, bg, ba, row, col) or every line


class DeviceModel:
    """DRAM ranks behind the PHY slot interface: timing checks, per-device storage and read returns."""

    def __init__(self, timing=None, two_ranks=True, row_bits=16, check_column_row=True, seed=1):
        self.timing = timing or Timing()
        self.two_ranks = two_ranks
        self.row_bits = row_bits
        self.check_column_row = check_column_row
        self.rng = random.Random(seed)

        # After a fatal PHY error the controller issues nothing, refresh included.
        self.refresh_stopped = False

        # Refresh and RFM modes as sampled at CTRL.ENABLE; None leaves the mode unchecked.
        self.ref_same_bank = None
        self.rfm_all_bank = None

        # ACTs and column commands picked before a refresh block still issue. The block reaches the scheduler's
        # candidates a cycle or two after the tREFI boundary, and a pick takes four more cycles to the ports, so
        # the last of them shows up to about 70 clocks past the boundary. Ten cycles cover that.
        self.block_margin = 80
        self.check_rfm_pending = True
        self.observers = []  # objects with read_issued(command, key, burst, due) and write_issued(command, key)
        self.reset()

    def reset(self):
        self.banks = {}
        for rank in range(NUM_RANK):
            for bg in range(NUM_BG):
                for ba in range(NUM_BA):
                    self.banks[(rank, bg, ba)] = Bank()
        self.ranks = [Rank() for _ in range(NUM_RANK)]
        self.bursts = deque(maxlen=16)  # (start, end, rank)
        self.busy_clocks = set()
        self.first_clock = None
        self.pending_writes = {}  # due cycle -> (slot, key)
        self.pending_reads = deque()  # [due cycle, burst, tag]
        self.storage = {}
        self.corruptions = []
        self.read_faults = {}  # read number -> ("delay", cycles) or ("drop", 0)
        self.read_count = 0
        self.last_cycle = -1
        self.trace = []  # every command accepted
        self.column_cycles = []
        self.rank_switches_in_faw = 0
        self.fault_cycles = []
        self._reset_refresh_state()

    def _reset_refresh_state(self):
        self.row_acts = {key: {} for key in self.banks}  # ACTs per row since the bank's last mitigation
        self.tracker = {key: ([0] * TRACKER_ENTRIES, [0] * TRACKER_ENTRIES) for key in self.banks}
        self.rfm_pending = {}  # bank -> cycle of the ACT that made it RFM-pending
        self.rfm_pending_events = 0
        self.max_row_acts = 0
        self.mitigations = []  # (clock, code, rank, ba)
        self.refresh_log = []  # (clock, code, rank, ba, lead after it)
        self.lead_low = {}  # (rank, ba) -> smallest lead at a cycle end or just before a refresh
        self.lead_high = {}  # (rank, ba) -> largest lead right after a refresh

    def set_modes(self, same_bank, rfm_all_bank):
        """CTRL.REF_SAME_BANK and CTRL.RFM_ALL_BANK as written with CTRL.ENABLE."""
        self.ref_same_bank = bool(same_bank)
        self.rfm_all_bank = bool(rfm_all_bank)

    def controller_reset(self):
        """Core reset of the controller: commands in flight are lost, the DRAM keeps its state and data."""
        self.pending_writes.clear()
        self.pending_reads.clear()
        self.read_faults.clear()
        self.first_clock = None
        self.refresh_stopped = False
        for rank in self.ranks:
            rank.initialised = False
            rank.refreshes = 0.0
            rank.set_refreshes = [0] * NUM_BA

        # The controller's tracker starts empty again, so the row-hammer window restarts with the refresh bounds.
        self._reset_refresh_state()

    # STORAGE

    def num_ranks(self):
        return NUM_RANK if self.two_ranks else 1

    def load(self, key):
        return list(self.storage.get(key, [0] * ecc_ref.NUM_DEV))

    def store_burst(self, key, burst):
        self.storage[key] = ecc_ref.device_slices(burst)

    def stored_burst(self, key):
        return ecc_ref.burst_from_slices(self.load(key))

    def stored_burst_as_read(self, key):
        """Burst a read of key returns now, corruptions included."""
        return ecc_ref.burst_from_slices(self._read_slices(key))

    def corrupt(self, device, mode="stuck", value=0, address=None):
        self.corruptions.append(Corruption(device, mode, value, address))

    def clear_corruptions(self):
        self.corruptions.clear()

    def delay_read(self, after_reads, cycles):
        """Return the read numbered read_count + after_reads late by a number of cycles."""
        self.read_faults[self.read_count + after_reads] = ("delay", cycles)

    def drop_read(self, after_reads):
        self.read_faults[self.read_count + after_reads] = ("drop", 0)

    def spurious_read(self, cycle, burst=0):
        """Presents a burst in a cycle where none is due."""
        self.fault_cycles.append(cycle)
        self.pending_reads.append([cycle, burst, None])

    def _read_slices(self, key):
        slices = self.load(key)
        for fault in self.corruptions:
            if fault.address is not None and tuple(fault.address) != key:
                continue
            if fault.mode == "stuck":
                slices[fault.device] = fault.value & ecc_ref.DEVICE_MASK
            else:
                slices[fault.device] ^= self.rng.randrange(1, 1 << 64)
        return slices

    # CHECKS

    def _fail(self, rule, command, detail=""):
        raise DeviceViolation(rule, f"{command} {detail}".strip())

    def _need(self, condition, rule, command, detail=""):
        if not condition:
            self._fail(rule, command, detail)

    def _occupy(self, command):
        clocks = [command.clock]
        if command.code in TWO_CLOCK_COMMANDS:
            clocks.append(command.clock + 1)
        for clock in clocks:
            self._need(clock not in self.busy_clocks, "command_bus", command, f"clock {clock} already used")
            self.busy_clocks.add(clock)

    def _check_rank_free(self, rank, command):
        self._need(
            command.clock >= rank.busy_until,
            "tRFC",
            command,
            f"rank refreshing until clock {rank.busy_until}",
        )

    def _check_bank_free(self, bank, command):
        self._need(
            command.clock >= bank.busy_until,
            "tRFCsb",
            command,
            f"bank refreshing until clock {bank.busy_until}",
        )

    def _check_precharge(self, bank, command):
        t = self.timing
        clock = command.clock
        if not bank.open:
            return
        self._need(clock - bank.act >= t.t_ras, "tRAS", command, f"ACT at {bank.act}")
        self._need(clock - bank.last_rd >= t.t_rtp, "tRTP", command, f"RD at {bank.last_rd}")
        self._need(clock - bank.last_wr >= t.cwl + 8 + t.t_wr, "tWR", command, f"WR at {bank.last_wr}")

    def _close(self, bank, clock):
        bank.open = False
        bank.known = True
        bank.closed_at = max(bank.closed_at, clock)

    def _check_pre_spacing(self, rank, command):
        self._need(
            command.clock - rank.last_pre >= self.timing.t_ppd,
            "tPPD",
            command,
            f"previous precharge at {rank.last_pre}",
        )
        rank.last_pre = command.clock

    def _check_closed_for_refresh(self, banks, command):
        for bank in banks:
            self._need(bank.known and not bank.open, "refresh_bank_open", command)
            self._need(
                command.clock - bank.closed_at >= self.timing.t_rp,
                "tRP",
                command,
                f"bank closed at {bank.closed_at}",
            )

    def _rank_banks(self, rank_index):
        return [self.banks[(rank_index, bg, ba)] for bg in range(NUM_BG) for ba in range(NUM_BA)]

    def _set_banks(self, rank_index, ba):
        return [self.banks[(rank_index, bg, ba)] for bg in range(NUM_BG)]

    def _check_data_bus(self, command, start):
        end = start + BURST_CLOCKS
        for other_start, other_end, other_rank in self.bursts:
            gap = self.timing.t_rtrs if other_rank != command.rank else 0
            if start >= other_start:
                self._need(
                    start >= other_end + gap,
                    "tRTRS" if gap and start >= other_end else "data_bus_overlap",
                    command,
                    f"burst at {start} after burst {other_start}..{other_end - 1} of rank {other_rank}",
                )
            else:
                self._need(
                    other_start >= end + gap,
                    "tRTRS" if gap and other_start >= end else "data_bus_overlap",
                    command,
                    f"burst at {start} before burst {other_start}..{other_end - 1} of rank {other_rank}",
                )
        self.bursts.append((start, end, command.rank))

    # COMMANDS

    def _activate(self, command, rank, bank):
        t = self.timing
        clock = command.clock
        self._need(bank.known and not bank.open, "act_open_bank", command)
        self._need(clock - bank.act >= t.t_rc, "tRC", command, f"ACT at {bank.act}")
        self._need(clock - bank.closed_at >= t.t_rp, "tRP", command, f"closed at {bank.closed_at}")
        self._need(
            clock - rank.last_act_bg[command.bg] >= t.t_rrd_l,
            "tRRD_L",
            command,
            f"ACT at {rank.last_act_bg[command.bg]}",
        )
        self._need(clock - rank.last_act >= t.t_rrd_s, "tRRD_S", command, f"ACT at {rank.last_act}")
        if len(rank.acts) == 4:
            self._need(
                clock - rank.acts[0] >= t.t_faw,
                "tFAW",
                command,
                f"four ACTs from clock {rank.acts[0]}",
            )
        if self.two_ranks and clock - self.ranks[1 - command.rank].last_act < t.t_faw:
            self.rank_switches_in_faw += 1
        rank.acts.append(clock)
        rank.last_act = clock
        rank.last_act_bg[command.bg] = clock
        bank.open = True
        bank.row = command.row
        bank.act = clock
        bank.last_rd = NEVER
        bank.last_wr = NEVER

    def _column(self, command, rank, bank, key):
        t = self.timing
        clock = command.clock
        self._need(bank.open, "column_closed_bank", command)
        if self.check_column_row:
            self._need(command.row == bank.row, "column_wrong_row", command, f"open row {bank.row:#x}")
        self._need(clock - bank.act >= t.t_rcd, "tRCD", command, f"ACT at {bank.act}")
        if command.code == CMD_RD:
            self._need(
                clock - rank.last_rd_bg[command.bg] >= t.t_ccd_l,
                "tCCD_L",
                command,
                f"RD at {rank.last_rd_bg[command.bg]}",
            )
            self._need(clock - rank.last_rd >= t.t_ccd_s, "tCCD_S", command, f"RD at {rank.last_rd}")
            self._need(
                clock - rank.last_wr_bg[command.bg] >= t.cwl + 8 + t.t_wtr_l,
                "tWTR_L",
                command,
                f"WR at {rank.last_wr_bg[command.bg]}",
            )
            self._need(
                clock - rank.last_wr >= t.cwl + 8 + t.t_wtr_s,
                "tWTR_S",
                command,
                f"WR at {rank.last_wr}",
            )
            self._check_data_bus(command, clock + t.cl)
            rank.last_rd = clock
            rank.last_rd_bg[command.bg] = clock
            bank.last_rd = clock
        else:
            self._need(
                clock - rank.last_wr_bg[command.bg] >= t.t_ccd_l,
                "tCCD_L",
                command,
                f"WR at {rank.last_wr_bg[command.bg]}",
            )
            self._need(clock - rank.last_wr >= t.t_ccd_s, "tCCD_S", command, f"WR at {rank.last_wr}")
            self._need(clock - rank.last_rd >= t.t_rtw, "tRTW", command, f"RD at {rank.last_rd}")
            self._check_data_bus(command, clock + t.cwl)
            rank.last_wr = clock
            rank.last_wr_bg[command.bg] = clock
            bank.last_wr = clock
        self.column_cycles.append(command.cycle)

        if command.code == CMD_RD:
            self._issue_read(command, key)
        else:
            due = command.cycle + (command.slot + t.cwl) // SLOTS
            self._need(due not in self.pending_writes, "data_bus_overlap", command, "two write bursts in one cycle")
            self.pending_writes[due] = ((command.slot + t.cwl) % SLOTS, key, command)
            for observer in self.observers:
                observer.write_issued(command, key)

        if command.ap:
            if command.code == CMD_RD:
                precharge = max(clock + t.t_rtp, bank.act + t.t_ras)
            else:
                precharge = max(clock + t.cwl + 8 + t.t_wr, bank.act + t.t_ras)
            bank.open = False
            bank.closed_at = precharge

    def _issue_read(self, command, key):
        t = self.timing
        due = command.cycle + (command.slot + t.cl) // SLOTS + t.phy_rd_lat
        number = self.read_count
        self.read_count += 1
        burst = ecc_ref.burst_from_slices(self._read_slices(key))
        fault = self.read_faults.pop(number, None)
        if fault is not None:
            self.fault_cycles.append(due)
            if fault[0] == "drop":
                for observer in self.observers:
                    observer.read_issued(command, key, None, None)
                return
            due += fault[1]
        self.pending_reads.append([due, burst, command])
        for observer in self.observers:
            observer.read_issued(command, key, burst, due)

    def _precharge_all(self, command, rank, banks):
        self._check_pre_spacing(rank, command)
        for bank in banks:
            self._check_bank_free(bank, command)
            self._check_precharge(bank, command)
        for bank in banks:
            self._close(bank, command.clock)

    def _refresh(self, command, rank, banks, all_bank):
        t = self.timing
        self._check_closed_for_refresh(banks, command)
        for bank in banks:
            self._check_bank_free(bank, command)
        if all_bank:
            rank.busy_until = command.clock + t.t_rfc
        else:
            for bank in banks:
                bank.busy_until = command.clock + t.t_rfcsb
        if command.code in (CMD_REFAB, CMD_REFSB):
            self._count_refresh(command, rank)
        else:
            self._mitigate(command)

    def _elapsed_refi(self, clock):
        return (clock - self.first_clock) // self.timing.t_refi

    def _count_refresh(self, command, rank):
        t = self.timing
        if command.code == CMD_REFAB:
            rank.refreshes += 1
            sets = range(NUM_BA)
        else:
            self._need(self.ref_same_bank is not False, "refresh_mode", command, "REFsb in all-bank mode")
            rank.refreshes += 1 / NUM_BA
            sets = [command.ba]
        self._check_deadline_at(command.clock - 1, command.rank, sets)
        limit = self._elapsed_refi(command.clock) + 1 + t.pullin_max
        for ba in sets:
            rank.set_refreshes[ba] += 1
            count = rank.set_refreshes[ba]
            self._need(
                count <= limit,
                "refresh_pull_in",
                command,
                f"bank set {ba} at {count} refreshes, at most {limit} allowed (t0 clock {self.first_clock})",
            )
            lead = count - self._elapsed_refi(command.clock)
            key = (command.rank, ba)
            self.lead_high[key] = max(self.lead_high.get(key, lead), lead)
            self.refresh_log.append((command.clock, command.code, command.rank, ba, lead))

    def _mitigate(self, command):
        if command.code == CMD_RFMAB:
            self._need(self.rfm_all_bank is not False, "rfm_mode", command, "RFMab with CTRL.RFM_ALL_BANK clear")
            keys = [(command.rank, bg, ba) for bg in range(NUM_BG) for ba in range(NUM_BA)]
        else:
            self._need(self.rfm_all_bank is not True, "rfm_mode", command, "RFMsb with CTRL.RFM_ALL_BANK set")
            keys = [(command.rank, bg, command.ba) for bg in range(NUM_BG)]
        for key in keys:
            self.row_acts[key] = {}
            self.tracker[key][1][:] = [0] * TRACKER_ENTRIES
            self.rfm_pending.pop(key, None)
        self.mitigations.append((command.clock, command.code, command.rank, command.ba))

    def _check_row_hammer(self, command):
        acts = self.row_acts[(command.rank, command.bg, command.ba)]
        count = acts.get(command.row, 0) + 1
        acts[command.row] = count
        self.max_row_acts = max(self.max_row_acts, count)
        self._need(
            count <= self.timing.rh_threshold,
            "row_hammer",
            command,
            f"ACT number {count} of the row since its bank's last mitigation, RH_THRESHOLD {self.timing.rh_threshold}",
        )

    def _track(self, command, key):
        """The controller's space-saving table of the bank, as the specification defines it."""
        rows, counts = self.tracker[key]
        hits = [entry for entry in range(TRACKER_ENTRIES) if counts[entry] and rows[entry] == command.row]
        if hits:
            entry = hits[0]
        else:
            entry = min(range(TRACKER_ENTRIES), key=lambda index: (counts[index], index))
            rows[entry] = command.row
        counts[entry] += 1
        if counts[entry] >= self.timing.rh_threshold and key not in self.rfm_pending:
            self.rfm_pending[key] = command.cycle
            self.rfm_pending_events += 1

    def _check_rfm_pending(self, command, key):
        """No ACT or column command to an RFM-pending bank once the tracker latency has passed."""
        since = self.rfm_pending.get(key)
        self._need(
            since is None or not self.check_rfm_pending or command.cycle - since <= RFM_PENDING_WINDOW,
            "rfm_pending_access",
            command,
            f"bank RFM-pending since the ACT in cycle {since}",
        )

    def _check_refresh_block(self, command):
        """No ACT or column command to a set whose refresh has fallen due at its budget and not yet issued."""
        if self.first_clock is None or self.block_margin is None:
            return
        t = self.timing
        due = (command.clock - self.first_clock - self.block_margin) // t.t_refi
        count = self.ranks[command.rank].set_refreshes[command.ba]
        self._need(
            due - count < t.postpone_max,
            "refresh_block",
            command,
            f"bank set {command.ba} at {count} refreshes has been due at its budget since clock "
            f"{self.first_clock + (count + t.postpone_max) * t.t_refi} (t0 clock {self.first_clock})",
        )

    def _command(self, command):
        self._need(0 <= command.slot < SLOTS, "slot_range", command)
        self._need(command.code in LANE_COMMANDS[command.lane], "lane", command)
        self._need(command.rank < self.num_ranks(), "rank_range", command)
        if self.first_clock is None:
            self.first_clock = command.clock
        self._occupy(command)
        self.trace.append(command)

        rank = self.ranks[command.rank]
        self._check_rank_free(rank, command)
        if command.code == CMD_PREAB:
            self._precharge_all(command, rank, self._rank_banks(command.rank))
            rank.initialised = True
            return
        self._need(rank.initialised, "init_preab", command, "command before the rank's first PREab")

        if command.code == CMD_PRESB:
            self._precharge_all(command, rank, self._set_banks(command.rank, command.ba))
        elif command.code in (CMD_REFAB, CMD_RFMAB):
            self._refresh(command, rank, self._rank_banks(command.rank), True)
        elif command.code in (CMD_REFSB, CMD_RFMSB):
            self._refresh(command, rank, self._set_banks(command.rank, command.ba), False)
        else:
            bank_key = (command.rank, command.bg, command.ba)
            bank = self.banks[bank_key]
            self._check_bank_free(bank, command)
            if command.code == CMD_PRE:
                self._check_pre_spacing(rank, command)
                self._check_precharge(bank, command)
                if bank.open:
                    self._close(bank, command.clock)
            elif command.code == CMD_ACT:
                self._need(command.row >> self.row_bits == 0, "row_range", command)
                self._check_refresh_block(command)
                self._check_rfm_pending(command, bank_key)
                self._activate(command, rank, bank)
                self._check_row_hammer(command)
                self._track(command, bank_key)
            else:
                self._need(command.col & 0xF == 0, "column_low_bits", command)
                self._check_refresh_block(command)
                self._check_rfm_pending(command, bank_key)
                key = (command.rank, command.bg, command.ba, bank.row, command.col >> 4)
                self._column(command, rank, bank, key)

    def stop_refresh(self):
        """A fatal PHY error stops every command, so the lower refresh bound no longer applies."""
        self.refresh_stopped = True

    def _check_deadline_at(self, clock, rank_index, sets):
        if self.refresh_stopped:
            return
        elapsed = self._elapsed_refi(clock)
        owed = elapsed - self.timing.postpone_max
        for ba in sets:
            count = self.ranks[rank_index].set_refreshes[ba]
            key = (rank_index, ba)
            self.lead_low[key] = min(self.lead_low.get(key, count - elapsed), count - elapsed)
            if count < owed:
                raise DeviceViolation(
                    "refresh_deadline",
                    f"rank {rank_index} bank set {ba} has {count} refreshes at clock {clock}, needs {owed} "
                    f"(t0 clock {self.first_clock})",
                )

    # The count rises only at a refresh and the bound only at a boundary, so checking the clock before each
    # refresh and the last clock of each cycle covers every clock.
    def _check_refresh_deadline(self, cycle):
        if self.first_clock is None:
            return
        for index in range(self.num_ranks()):
            self._check_deadline_at(SLOTS * cycle + SLOTS - 1, index, range(NUM_BA))

    # CYCLE INTERFACE

    def step(self, cycle, commands, wrdata=None, phy_ready_before=True):
        """Take the outputs of one cycle: lane commands, the write burst (slot, data) if valid."""
        self._need(cycle > self.last_cycle, "cycle_order", f"cycle {cycle}")
        for missed in [due for due in self.pending_writes if due < cycle]:
            slot, key, command = self.pending_writes.pop(missed)
            self._fail("write_data_missing", command, f"data due in cycle {missed}")
        self.last_cycle = cycle
        self.busy_clocks = {clock for clock in self.busy_clocks if clock >= SLOTS * cycle}

        if wrdata is not None:
            slot, data = wrdata
            pending = self.pending_writes.pop(cycle, None)
            if pending is None:
                raise DeviceViolation("write_data_unexpected", f"write burst in cycle {cycle} with no WR due")
            due_slot, key, command = pending
            self._need(slot == due_slot, "write_data_slot", command, f"slot {slot}, expected {due_slot}")
            self.store_burst(key, data)

        if commands and not phy_ready_before:
            raise DeviceViolation("phy_ready", f"commands in cycle {cycle} after phy_ready low")
        for command in sorted(commands, key=lambda item: item.slot):
            self._command(command)
        self._check_refresh_deadline(cycle)

    def read_burst(self, cycle):
        """Burst to present with phy_rddata_valid in this cycle, or None."""
        ready = [entry for entry in self.pending_reads if entry[0] <= cycle]
        if not ready:
            return None
        self.pending_reads.remove(ready[0])

        # A delayed burst that lands on another one's cycle goes out in the next free cycle.
        for entry in ready[1:]:
            entry[0] = cycle + 1
        return ready[0][1]

    def bursts_between(self, first_cycle, last_cycle):
        return sum(1 for cycle in self.column_cycles if first_cycle <= cycle < last_cycle)

    def refreshes(self, rank):
        return self.ranks[rank].refreshes

    def set_refreshes(self, rank, ba):
        return self.ranks[rank].set_refreshes[ba]

    def pulled_in(self):
        """Refreshes issued ahead of the one owed at the time, over every rank and set."""
        return sum(1 for entry in self.refresh_log if entry[4] > 1)
