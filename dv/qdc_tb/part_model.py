from collections import defaultdict, deque
from dataclasses import dataclass, field

from .device_model import CMD_ACT, CMD_PRE, CMD_PREAB, CMD_PRESB, CMD_RD, CMD_WR, NUM_BA, NUM_BG

NUM_PART = 16
COLUMN_COST = 8
SLOTS = 8
VT_SCALE = 4096
OVERSHOOT_CYCLES = 8  # charges past a ceiling
SHORTFALL_CYCLES = 6  # charges short of a floor
ACT_OVERSHOOT = 12
FLOOR_SUM_LIMIT = 60
RESERVE_SUM_LIMIT = 60
READ_ENTRIES = 60
WRITE_ENTRIES = 63

# REGISTERS
REG_ACCT_WINDOW = 0x070
REG_ACCT_ACT_WINDOW = 0x074
REG_ACCT_COST = 0x078
REG_PART_COMMIT = 0x07C
REG_PART_CFG0 = 0x080


def inv_weight(weight):
    """round(4096 / weight), a weight of 0 counting as 1."""
    weight = weight or 1
    return (2 * VT_SCALE + weight) // (2 * weight)


@dataclass
class PartCfg:
    weight: int = 1
    floor_pct: int = 0
    ceil_pct: int = 100
    reserve: int = 0
    act_limit: int = 255

    def word(self):
        return (
            self.weight
            | self.floor_pct << 4
            | self.ceil_pct << 11
            | self.reserve << 18
            | self.act_limit << 24
        )

    @classmethod
    def from_word(cls, word):
        return cls(word & 0xF, (word >> 4) & 0x7F, (word >> 11) & 0x7F, (word >> 18) & 0x3F, (word >> 24) & 0xFF)


@dataclass
class AcctCfg:
    window_len: int = 20000
    act_window: int = 128
    act_cost: int = 8
    pre_cost: int = 8

    def register_writes(self):
        return [
            (REG_ACCT_WINDOW, self.window_len),
            (REG_ACCT_ACT_WINDOW, self.act_window),
            (REG_ACCT_COST, self.act_cost | self.pre_cost << 8),
        ]

    @property
    def window_clocks(self):
        return SLOTS * self.window_len

    @property
    def overshoot(self):
        """Charges of the commands picked before a cap takes hold, in DRAM clocks."""
        return OVERSHOOT_CYCLES * self.cycle_charge

    @property
    def shortfall(self):
        """How far below its floor share a partition may end a window, in DRAM clocks."""
        return SHORTFALL_CYCLES * self.cycle_charge

    @property
    def cycle_charge(self):
        """The most one cycle's commands of one partition can be charged."""
        return COLUMN_COST + 2 * max(self.act_cost, self.pre_cost)


# RULES OF THE SPECIFICATION


def floor_clocks(part_cfg, acct):
    return part_cfg.floor_pct * acct.window_clocks / 100


def ceiling_clocks(part_cfg, acct):
    """Usage at which the partition is capped, or None when CEIL_PCT never caps."""
    if part_cfg.ceil_pct >= 100:
        return None
    return part_cfg.ceil_pct * acct.window_clocks / 100


def is_capped(usage, part_cfg, acct):
    return part_cfg.ceil_pct < 100 and 100 * usage >= part_cfg.ceil_pct * acct.window_clocks


def is_urgent(usage, elapsed, backlogged, part_cfg, capped=False, act_limited=False):
    """A partition that is capped or activation-limited is never urgent."""
    if capped or act_limited:
        return False
    return backlogged and 100 * usage < part_cfg.floor_pct * SLOTS * elapsed


def ideal_shares(weights, floors=None, ceilings=None, total=1.0):
    """Weighted shares of total among saturating partitions, each held between its floor and its ceiling.

    weights, floors and ceilings are dicts by partition. Partitions held at a bound take it, and the rest is
    divided by weight among the others, repeated until no share crosses a bound.
    """
    floors = floors or {}
    ceilings = ceilings or {}
    weights = {part: (weight or 1) for part, weight in weights.items()}
    fixed = {}
    while True:
        free = [part for part in weights if part not in fixed]
        left = total - sum(fixed.values())
        weight_sum = sum(weights[part] for part in free)
        shares = {part: left * weights[part] / weight_sum for part in free} if weight_sum else {}
        low = [part for part in free if shares[part] < floors.get(part, 0)]
        high = [part for part in free if ceilings.get(part) is not None and shares[part] > ceilings[part]]
        if not low and not high:
            shares.update(fixed)
            return shares
        for part in low:
            fixed[part] = floors[part]
        for part in high:
            fixed[part] = ceilings[part]


# CHARGES FROM THE COMMAND TRACE


@dataclass
class Charge:
    cycle: int
    kind: int  # command code
    clocks: int
    part: object = None  # None until attributed
    waiting: tuple = ()  # for a PRE, the partitions with requests for another row of the bank


@dataclass
class PendingRequest:
    cycle: int
    write: bool
    part: int
    key: tuple  # (rank, bg, ba, row, col)


@dataclass
class BankTrack:
    open_row: object = None
    act: object = None  # Charge of the ACT whose first column command has not come yet
    pre: object = None  # Charge of a forced PRE waiting for the bank's next ACT
    act_pre: object = None  # that PRE once the ACT is seen, resolved with it


class ChargeTracer:
    """Charges per partition from the slot-interface command trace.

    owner(rank, bg, ba, row, col) gives the partition of an address, so every test gives each partition its own
    address range. A RD or WR goes to the owner of its line, an ACT to the request of the first column command
    that uses its row, and a PRE to the next ACT on its bank. A PRE is charged only when a request for another row
    of the bank is pending when it issues and the bank's next ACT follows within pre_to_act cycles, which is what
    a row miss forcing it looks like at the ports. The second condition leaves out idle-timeout precharges of banks
    whose waiting requests belong to a capped partition. Maintenance lane commands are never charged.
    """

    def __init__(self, owner, acct=None, pre_to_act=32):
        self.owner = owner
        self.acct = acct or AcctCfg()
        self.pre_to_act = pre_to_act
        self.charges = []
        self.banks = defaultdict(BankTrack)
        self.pending = defaultdict(deque)  # bank -> PendingRequest
        self.acts = []  # (cycle, Charge)

    # HOST EVENTS

    def request_accepted(self, cycle, write, part, key):
        self.pending[key[:3]].append(PendingRequest(cycle, write, part, key))

    def read_completed(self, key):
        """A read that got its data without a RD of its own, forwarded from a write."""
        queue = self.pending[key[:3]]
        for request in queue:
            if not request.write and request.key == key:
                queue.remove(request)
                return

    # COMMANDS

    def command(self, command):
        if command.lane == 3:
            if command.code in (CMD_PREAB, CMD_PRESB):
                self._maintenance_close(command)
            return
        bank_key = (command.rank, command.bg, command.ba)
        bank = self.banks[bank_key]
        if command.code in (CMD_RD, CMD_WR):
            self._column(command, bank_key, bank)
        elif command.code == CMD_ACT:
            self._activate(command, bank_key, bank)
        elif command.code == CMD_PRE:
            self._precharge(command, bank_key, bank)

    def _charge(self, cycle, kind, clocks, part=None):
        charge = Charge(cycle, kind, clocks, part)
        self.charges.append(charge)
        return charge

    def _column(self, command, bank_key, bank):
        row = bank.open_row if bank.open_row is not None else command.row
        key = bank_key + (row, command.col >> 4)
        part = self.owner(*key)
        self._charge(command.cycle, command.code, COLUMN_COST, part)
        self._serve(bank_key, key, command.code == CMD_WR, command.cycle)
        if bank.act is not None:
            bank.act.part = part
            if bank.act_pre is not None:
                bank.act_pre.part = part
            bank.act = None
            bank.act_pre = None
        if command.ap:
            self._close(bank_key, bank)

    def _serve(self, bank_key, key, write, cycle):
        queue = self.pending[bank_key]
        if write:
            # Writes to one line accepted before the WR may have merged into its entry.
            served = [request for request in queue if request.write and request.key == key and request.cycle < cycle]
        else:
            served = [next((request for request in queue if not request.write and request.key == key), None)]
        for request in served:
            if request is not None:
                queue.remove(request)

    def _activate(self, command, bank_key, bank):
        self._close(bank_key, bank)
        bank.open_row = command.row
        bank.act = self._charge(command.cycle, CMD_ACT, self.acct.act_cost)
        bank.act_pre = bank.pre
        if bank.pre is not None and command.cycle - bank.pre.cycle > self.pre_to_act:
            bank.pre.clocks = 0
            bank.act_pre = None
        bank.pre = None
        self.acts.append(bank.act)

    def _precharge(self, command, bank_key, bank):
        closed_row = bank.open_row
        self._close(bank_key, bank)
        waiting = tuple(sorted({request.part for request in self.pending[bank_key] if request.key[3] != closed_row}))
        if waiting:
            bank.pre = self._charge(command.cycle, CMD_PRE, self.acct.pre_cost)
            bank.pre.waiting = waiting

    def _maintenance_close(self, command):
        if command.code == CMD_PREAB:
            banks = [(command.rank, bg, ba) for bg in range(NUM_BG) for ba in range(NUM_BA)]
        else:
            banks = [(command.rank, bg, command.ba) for bg in range(NUM_BG)]
        for bank_key in banks:
            self._close(bank_key, self.banks[bank_key])

    def _close(self, bank_key, bank):
        """An ACT that no column command used goes to the owner of its row."""
        if bank.act is not None:
            part = self.owner(*bank_key, bank.open_row, 0)
            bank.act.part = part
            if bank.act_pre is not None:
                bank.act_pre.part = part
        bank.act = None
        bank.act_pre = None
        bank.open_row = None

    # DRAM TIME

    def usage(self, first_cycle, end_cycle):
        """DRAM clocks per partition charged in cycles first_cycle to end_cycle - 1."""
        totals = defaultdict(int)
        for charge in self.charges:
            if first_cycle <= charge.cycle < end_cycle and charge.part is not None:
                totals[charge.part] += charge.clocks
        return totals

    def unattributed(self, first_cycle, end_cycle):
        return sum(
            charge.clocks
            for charge in self.charges
            if first_cycle <= charge.cycle < end_cycle and charge.part is None
        )

    def act_counts(self, first_cycle, end_cycle):
        counts = defaultdict(int)
        for charge in self.acts:
            if first_cycle <= charge.cycle < end_cycle:
                counts[charge.part] += 1
        return counts

    def usage_curve(self, part, first_cycle, end_cycle):
        """(cycle, usage after that cycle's charges) for one partition, in cycle order."""
        total = 0
        curve = []
        for charge in sorted(self.charges, key=lambda item: item.cycle):
            if first_cycle <= charge.cycle < end_cycle and charge.part == part:
                total += charge.clocks
                curve.append((charge.cycle, total))
        return curve


# ORDER OF SERVICE


@dataclass
class OrderModel:
    """Virtual time and service order of the partitions, cycle by cycle.

    Charges are given as they are seen on the command lanes. Vmin is taken from the current cycle, so a design
    whose registered copy is up to three cycles old can differ from it for those cycles only.
    """

    parts: list = field(default_factory=lambda: [PartCfg() for _ in range(NUM_PART)])
    acct: AcctCfg = field(default_factory=AcctCfg)
    vt_width: int = 32
    clamp_span: int = 1 << 28
    vt: list = field(default_factory=lambda: [0] * NUM_PART)
    usage: list = field(default_factory=lambda: [0] * NUM_PART)
    acts: list = field(default_factory=lambda: [0] * NUM_PART)
    elapsed: int = 0
    act_elapsed: int = 0

    @property
    def modulus(self):
        return 1 << self.vt_width

    def before(self, first, second):
        """Modular compare of two virtual times, as a signed difference."""
        difference = (self.vt[first] - self.vt[second]) % self.modulus
        if difference >= self.modulus // 2:
            difference -= self.modulus
        return difference < 0

    def charge(self, part, clocks, act=False):
        self.usage[part] += clocks
        self.vt[part] = (self.vt[part] + clocks * inv_weight(self.parts[part].weight)) % self.modulus
        if act:
            self.acts[part] += 1

    def clamp(self, backlogged):
        active = [part for part in range(NUM_PART) if backlogged[part]]
        if not active:
            return
        vmin = active[0]
        for part in active[1:]:
            if self.before(part, vmin):
                vmin = part
        base = self.vt[vmin]
        for part in range(NUM_PART):
            offset = (self.vt[part] - base) % self.modulus
            if offset >= self.modulus // 2:
                self.vt[part] = base
            elif offset > self.clamp_span:
                self.vt[part] = (base + self.clamp_span) % self.modulus

    def step(self, backlogged):
        """End of one cycle: clamp, then advance the window counters."""
        self.clamp(backlogged)
        self.elapsed += 1
        self.act_elapsed += 1
        if self.act_elapsed >= self.acct.act_window:
            self.act_elapsed = 0
            self.acts = [0] * NUM_PART
        if self.elapsed >= self.acct.window_len:
            self.elapsed = 0
            self.act_elapsed = 0
            self.usage = [0] * NUM_PART
            self.acts = [0] * NUM_PART
            return True
        return False

    def urgent(self, backlogged):
        return [is_urgent(self.usage[p], self.elapsed, backlogged[p], self.parts[p]) for p in range(NUM_PART)]

    def capped(self):
        return [is_capped(self.usage[p], self.parts[p], self.acct) for p in range(NUM_PART)]

    def act_limited(self):
        return [self.acts[p] >= self.parts[p].act_limit for p in range(NUM_PART)]

    def order(self, backlogged):
        urgent = self.urgent(backlogged)

        def goes_before(first, second):
            if urgent[first] != urgent[second]:
                return urgent[first]
            if self.vt[first] != self.vt[second]:
                return self.before(first, second)
            return first < second

        positions = [sum(goes_before(other, part) for other in range(NUM_PART) if other != part)
                     for part in range(NUM_PART)]
        order = [0] * NUM_PART
        for part, position in enumerate(positions):
            order[position] = part
        return order


# RESERVES


def shared_pool(entries, occupancy, reserves):
    """Entries left to the shared pool; negative after a commit raises reserves under occupancy."""
    return entries - sum(max(occupancy[p], reserves[p]) for p in range(NUM_PART))


def ready_allowed(entries, occupancy, reserves, part, free_entry=True, limited=False):
    """Whether the ready bit of a partition may be set; a capped or ACT-limited partition uses its reserve only."""
    if not free_entry:
        return False
    if occupancy[part] < reserves[part]:
        return True
    return not limited and shared_pool(entries, occupancy, reserves) > 0
