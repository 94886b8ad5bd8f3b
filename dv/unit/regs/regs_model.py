"""Register table of the controller and the packed layout of the configuration outputs."""

from dataclasses import dataclass, field


@dataclass
class Field:
    name: str
    lsb: int
    width: int
    reset: int
    cfg: str | None = None  # path in qdc_cfg_t, or None

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    name: str
    offset: int
    access: str  # RW, RWL (locked while enabled or after bring-up), RO, W1C, STAGED, COMMIT, WO (reads zero)
    fields: list[Field] = field(default_factory=list)

    @property
    def mask(self):
        value = 0
        for item in self.fields:
            value |= item.mask
        return value

    @property
    def reset(self):
        value = 0
        for item in self.fields:
            value |= item.reset << item.lsb
        return value


TIMING_RESET = {
    "cl": 42, "cwl": 40, "t_rcd": 42, "t_rp": 42, "t_ras": 84, "t_rc": 126, "t_wr": 78,
    "t_rtp": 20, "t_ccd_s": 8, "t_ccd_l": 13, "t_rrd_s": 8, "t_rrd_l": 13, "t_faw": 32,
    "t_wtr_s": 7, "t_wtr_l": 26, "t_rfc": 767, "t_rfcsb": 338, "t_refi": 10140,
    "t_rtw": 14, "t_rtrs": 2, "t_ppd": 2, "phy_rd_lat": 2,
}


def _tim(name, lsb, width=8):
    return Field(name, lsb, width, TIMING_RESET[name], "tim." + name)


REGISTERS = [
    Register("CTRL", 0x000, "RW", [
        Field("enable", 0, 1, 0, "enable"),
        Field("auto_precharge", 1, 1, 0, "sched.auto_precharge"),
        Field("ref_same_bank", 2, 1, 0, "refresh.same_bank"),
        Field("rfm_all_bank", 3, 1, 0, "refresh.rfm_all_bank"),
    ]),
    Register("STATUS", 0x004, "RO", [
        Field("init_done", 0, 1, 0),
        Field("phy_fatal", 1, 1, 0),
        Field("commit_refused", 2, 1, 0),
        Field("commit_pending", 3, 1, 0),
    ]),
    Register("VERSION", 0x008, "RO", [Field("version", 0, 32, 0x0001_0000)]),
    Register("INT_STATUS", 0x00C, "W1C", [Field("status", 0, 4, 0)]),
    Register("INT_ENABLE", 0x010, "RW", [Field("enable", 0, 4, 0)]),
    Register("TIM_ACT", 0x020, "RWL",
             [_tim("t_rcd", 0), _tim("t_rp", 8), _tim("t_ras", 16), _tim("t_rc", 24)]),
    Register("TIM_CAS", 0x024, "RWL",
             [_tim("cl", 0), _tim("cwl", 8), _tim("t_wr", 16), _tim("t_rtp", 24)]),
    Register("TIM_CCD", 0x028, "RWL",
             [_tim("t_ccd_s", 0), _tim("t_ccd_l", 8), _tim("t_rrd_s", 16), _tim("t_rrd_l", 24)]),
    Register("TIM_TURN", 0x02C, "RWL",
             [_tim("t_faw", 0), _tim("t_wtr_s", 8), _tim("t_wtr_l", 16), _tim("t_rtw", 24)]),
    Register("TIM_MISC", 0x030, "RWL",
             [_tim("t_rtrs", 0), _tim("t_ppd", 8), _tim("phy_rd_lat", 16, 4)]),
    Register("TIM_RFC", 0x034, "RWL", [_tim("t_rfc", 0, 12), _tim("t_rfcsb", 16, 12)]),
    Register("TIM_REFI", 0x038, "RWL", [_tim("t_refi", 0, 16)]),
    Register("ADDR_MAP", 0x040, "RWL", [
        Field("row_bits", 0, 5, 16, "map.row_bits"),
        Field("two_ranks", 8, 1, 1, "map.two_ranks"),
    ]),
    Register("HASH_BG01", 0x044, "RWL", [
        Field("bg0", 0, 16, 0, "map.hash_bg0"),
        Field("bg1", 16, 16, 0, "map.hash_bg1"),
    ]),
    Register("HASH_BG2_BA0", 0x048, "RWL", [
        Field("bg2", 0, 16, 0, "map.hash_bg2"),
        Field("ba0", 16, 16, 0, "map.hash_ba0"),
    ]),
    Register("HASH_BA1_RANK", 0x04C, "RWL", [
        Field("ba1", 0, 16, 0, "map.hash_ba1"),
        Field("rank", 16, 16, 0, "map.hash_rank"),
    ]),
    Register("SCHED_WM", 0x050, "RW", [
        Field("wm_high", 0, 7, 40, "sched.wm_high"),
        Field("wm_low", 8, 7, 16, "sched.wm_low"),
        Field("min_wr_batch", 16, 7, 8, "sched.min_wr_batch"),
    ]),
    Register("SCHED_PAGE", 0x054, "RW", [
        Field("hit_cap", 0, 6, 16, "sched.hit_cap"),
        Field("idle_timeout", 8, 8, 32, "sched.idle_timeout"),
    ]),
    Register("REF_CFG", 0x060, "RW", [
        Field("postpone_max", 0, 3, 4, "refresh.postpone_max"),
        Field("pullin_max", 4, 3, 0, "refresh.pullin_max"),
    ]),
    Register("RH_CFG", 0x064, "RWL", [Field("rh_threshold", 0, 14, 4096, "refresh.rh_threshold")]),
    Register("ACCT_LAG", 0x06C, "RW", [Field("lag", 0, 16, 512, "acct.lag")]),
    Register("ACCT_WINDOW", 0x070, "RW", [Field("length", 0, 20, 20000, "acct.window_len")]),
    Register("ACCT_ACT_WINDOW", 0x074, "RW", [Field("length", 0, 20, 128, "acct.act_window")]),
    Register("ACCT_COST", 0x078, "RW", [
        Field("act_cost", 0, 8, 8, "acct.act_cost"),
        Field("pre_cost", 8, 8, 8, "acct.pre_cost"),
    ]),
    Register("PART_COMMIT", 0x07C, "COMMIT", [Field("commit", 0, 1, 0)]),
]

REGISTERS += [
    Register("ECC_CE_COUNT", 0x100, "RO", [Field("count", 0, 16, 0)]),
    Register("ECC_UE_COUNT", 0x104, "RO", [Field("count", 0, 16, 0)]),
    Register("ECC_CE_THRESHOLD", 0x108, "RW", [Field("threshold", 0, 16, 0)]),
    Register("ECC_LOG_CLEAR", 0x10C, "WO", [
        Field("ce_count", 0, 1, 0),
        Field("ue_count", 1, 1, 0),
        Field("ce_log", 2, 1, 0),
        Field("ue_log", 3, 1, 0),
    ]),
    Register("ECC_CE_ADDR", 0x110, "RO", [Field("addr", 0, 29, 0)]),
    Register("ECC_CE_INFO", 0x114, "RO", [
        Field("valid", 0, 1, 0),
        Field("source", 1, 2, 0),
        Field("device", 4, 4, 0),
        Field("syndrome", 16, 16, 0),
    ]),
    Register("ECC_UE_ADDR", 0x118, "RO", [Field("addr", 0, 29, 0)]),
    Register("ECC_UE_INFO", 0x11C, "RO", [
        Field("valid", 0, 1, 0),
        Field("source", 1, 2, 0),
        Field("overflow", 3, 1, 0),
        Field("lost", 4, 1, 0),
        Field("syndrome", 16, 16, 0),
    ]),
    Register("SCRUB_CTRL", 0x120, "RW", [Field("enable", 0, 1, 0)]),
    Register("SCRUB_INTERVAL", 0x124, "RW", [Field("interval", 0, 24, 0)]),
    Register("SCRUB_POS", 0x128, "RW", [Field("line", 0, 29, 0)]),
    Register("SCRUB_PASSES", 0x12C, "RO", [Field("passes", 0, 16, 0)]),
    Register("PERF_CTRL", 0x200, "WO", [Field("clear", 0, 1, 0)]),
]

NUM_PART = 16
PART_FIELDS = [
    Field("weight", 0, 4, 1),
    Field("floor_pct", 4, 7, 0),
    Field("ceil_pct", 11, 7, 100),
    Field("reserve", 18, 6, 0),
    Field("act_limit", 24, 8, 255),
]
for _part in range(NUM_PART):
    REGISTERS.append(Register(f"PART_CFG{_part}", 0x080 + 4 * _part, "STAGED", list(PART_FIELDS)))

# Per-partition counters, not in REGISTERS because there are 192 words
PERF_BASE = 0x400
PERF_NAMES = ["reads", "writes", "dram_time", "acts", "capped"]
PERF_MAX_RD_LAT = 5  # word index of the maximum read latency
PERF_WORDS = 6
PERF_WIDTH = 48
RD_LAT_MAX = 0xFFFF
SCRUB_LINE_MASK = (1 << 29) - 1
SCRUB_PASSES_MASK = 0xFFFF
RD_WR_COST = 8
ECC_COUNT_MAX = 0xFFFF
SOURCE_HOST, SOURCE_FILL, SOURCE_SCRUB = 0, 1, 2
CMD_ACT, CMD_RD, CMD_WR, CMD_PRE = 1, 2, 3, 4
WQ_SCRUB_IDX = 63
CHARGED_LANES = (0, 1, 2)


def perf_offset(part, index, high=False):
    return PERF_BASE + 64 * part + 8 * index + (4 if high else 0)


def perf_decode(offset):
    """Return (part, index, high) for a mapped counter word, else None."""
    if not PERF_BASE <= offset < PERF_BASE + 64 * NUM_PART or offset & 3:
        return None
    index = (offset >> 3) & 7
    if index >= PERF_WORDS:
        return None
    return (offset >> 6) & 0xF, index, bool(offset & 4)


def dram_addr(rank, bg, ba, row, col):
    """Packed line DRAM address as in ECC_CE_ADDR and ECC_UE_ADDR."""
    return (rank << 28) | (bg << 25) | (ba << 23) | (row << 7) | col


def line_address(logged, row_bits, two_ranks, masks):
    """Map a logged DRAM address back to the line address (byte address >> 6)."""
    col = logged & 0x7F
    row = (logged >> 7) & 0xFFFF
    ba = (logged >> 23) & 3
    bg = (logged >> 25) & 7
    rank = (logged >> 28) & 1

    def parity(mask):
        return bin(row & mask).count("1") & 1

    bg ^= parity(masks["bg0"]) | parity(masks["bg1"]) << 1 | parity(masks["bg2"]) << 2
    ba ^= parity(masks["ba0"]) | parity(masks["ba1"]) << 1
    if two_ranks:
        rank ^= parity(masks["rank"])
    line = bg | col << 3 | ba << 10 | row << 12
    if two_ranks:
        line |= rank << (12 + row_bits)
    return line


class ErrorLog:
    """Counts and captures of the error log."""

    def __init__(self):
        self.ce_count = 0
        self.ue_count = 0
        self.ce = None  # (source, device, syndrome, addr)
        self.ue = None  # (source, syndrome, addr, lost)
        self.overflow = False

    def decode(self, ce, ue, source, device, syndrome, addr, lost, threshold):
        """Apply one decoder output; return True when it raises CE_THRESHOLD."""
        raised = False
        if ce:
            before = self.ce_count
            self.ce_count = min(self.ce_count + 1, ECC_COUNT_MAX)
            raised = threshold != 0 and self.ce_count == threshold and self.ce_count != before
            self.ce = (source, device, syndrome, addr)
        if ue:
            self.ue_count = min(self.ue_count + 1, ECC_COUNT_MAX)
            if self.ue is None:
                self.ue = (source, 0 if lost else syndrome, addr, lost)
                self.overflow = False
            else:
                self.overflow = True
        return raised

    def clear(self, bits):
        if bits & 1:
            self.ce_count = 0
        if bits & 2:
            self.ue_count = 0
        if bits & 4:
            self.ce = None
        if bits & 8:
            self.ue = None
            self.overflow = False

    def read(self, name):
        if name == "ECC_CE_COUNT":
            return self.ce_count
        if name == "ECC_UE_COUNT":
            return self.ue_count
        if name == "ECC_CE_ADDR":
            return 0 if self.ce is None else self.ce[3]
        if name == "ECC_CE_INFO":
            if self.ce is None:
                return 0
            source, device, syndrome, _ = self.ce
            return 1 | source << 1 | device << 4 | syndrome << 16
        if name == "ECC_UE_ADDR":
            return 0 if self.ue is None else self.ue[2]
        if name == "ECC_UE_INFO":
            if self.ue is None:
                return 0
            source, syndrome, _, lost = self.ue
            return 1 | source << 1 | int(self.overflow) << 3 | int(lost) << 4 | syndrome << 16
        raise KeyError(name)


class PerfCounters:
    """Per-partition counters, the high-half snapshot and the staged preset half."""

    def __init__(self):
        self.clear()
        self.high = 0
        self.preset_high = 0

    def clear(self):
        self.counts = [[0] * len(PERF_NAMES) for _ in range(NUM_PART)]
        self.max_rd_lat = [0] * NUM_PART

    def read_done(self, part, cycles):
        """A read of the partition completed cycles after its AR handshake."""
        self.max_rd_lat[part] = max(self.max_rd_lat[part], min(cycles, RD_LAT_MAX))

    def add(self, part, name, amount):
        index = PERF_NAMES.index(name)
        self.counts[part][index] = (self.counts[part][index] + amount) % (1 << PERF_WIDTH)

    def cycle(self, rd=None, wr=None, lanes=(), capped=0, act_cost=8, pre_cost=8):
        """One cycle of events. lanes holds (lane, cmd, part, charged, kind, idx)."""
        if rd is not None:
            self.add(rd, "reads", 1)
        if wr is not None:
            self.add(wr, "writes", 1)
        for lane, cmd, part, charged, kind, idx in lanes:
            if lane not in CHARGED_LANES:
                continue
            charge = 0
            if cmd == CMD_RD and kind != SOURCE_SCRUB:
                charge = RD_WR_COST
            elif cmd == CMD_WR and idx != WQ_SCRUB_IDX:
                charge = RD_WR_COST
            elif cmd == CMD_ACT and charged:
                charge = act_cost
                self.add(part, "acts", 1)
            elif cmd == CMD_PRE and charged:
                charge = pre_cost
            self.add(part, "dram_time", charge)
        for part in range(NUM_PART):
            if capped >> part & 1:
                self.add(part, "capped", 1)

    def write(self, part, index, high, data):
        """A counter word write. Returns True when PSLVERR is expected."""
        if index == PERF_MAX_RD_LAT:
            return True
        if high:
            self.preset_high = data & 0xFFFF
        else:
            self.counts[part][index] = self.preset_high << 32 | data
            self.preset_high = 0
        return False

    def read(self, part, index, high):
        if high:
            return self.high
        value = self.max_rd_lat[part] if index == PERF_MAX_RD_LAT else self.counts[part][index]
        self.high = value >> 32
        return value & 0xFFFF_FFFF


BY_NAME = {reg.name: reg for reg in REGISTERS}
BY_OFFSET = {reg.offset: reg for reg in REGISTERS}

RESERVE_SUM_MAX = 60
CL_RANGE = (32, 80)
CWL_RANGE = (32, 72)
ROW_BITS_RANGE = (10, 16)
WINDOW_LEN_RANGE = (256, 1_048_575)
ACT_WINDOW_RANGE = (16, 1_048_575)
RH_THRESHOLD_RANGE = (2, 16383)
WM_HIGH_RANGE = (1, 63)  # the write side's host entries


def sched_wm_legal(data):
    """WM_HIGH in range, WM_LOW below it, MIN_WR_BATCH at most the batch length."""
    high = data & 0x7F
    low = (data >> 8) & 0x7F
    batch = (data >> 16) & 0x7F
    return WM_HIGH_RANGE[0] <= high <= WM_HIGH_RANGE[1] and low < high and batch <= high - low


def part_limits_legal(data):
    """CEIL_PCT and ACT_LIMIT both at least 1."""
    return (data >> 11) & 0x7F != 0 and (data >> 24) & 0xFF != 0


# Packed layouts of qdc_pkg, most significant field first
CFG_LAYOUT = [
    ("enable", 1),
    ("tim", [
        ("t_rcd", 8), ("t_rp", 8), ("t_ras", 8), ("t_rc", 8), ("cl", 8), ("cwl", 8),
        ("t_wr", 8), ("t_rtp", 8), ("t_ccd_s", 8), ("t_ccd_l", 8), ("t_rrd_s", 8),
        ("t_rrd_l", 8), ("t_faw", 8), ("t_wtr_s", 8), ("t_wtr_l", 8), ("t_rtw", 8),
        ("t_rtrs", 8), ("t_ppd", 8), ("phy_rd_lat", 4), ("t_rfc", 12), ("t_rfcsb", 12),
        ("t_refi", 16),
    ]),
    ("map", [
        ("row_bits", 5), ("two_ranks", 1), ("hash_bg0", 16), ("hash_bg1", 16),
        ("hash_bg2", 16), ("hash_ba0", 16), ("hash_ba1", 16), ("hash_rank", 16),
    ]),
    ("sched", [
        ("wm_high", 7), ("wm_low", 7), ("min_wr_batch", 7), ("hit_cap", 6),
        ("idle_timeout", 8), ("auto_precharge", 1),
    ]),
    ("refresh", [
        ("same_bank", 1), ("postpone_max", 3), ("pullin_max", 3), ("rh_threshold", 16),
        ("rfm_all_bank", 1),
    ]),
    ("acct", [("window_len", 20), ("act_window", 20), ("act_cost", 8), ("pre_cost", 8), ("lag", 16)]),
]

PART_LAYOUT = [("weight", 4), ("floor_pct", 7), ("ceil_pct", 7), ("reserve", 6), ("act_limit", 8)]


def _flatten(layout, prefix=""):
    items = []
    for name, kind in layout:
        if isinstance(kind, list):
            items.extend(_flatten(kind, prefix + name + "."))
        else:
            items.append((prefix + name, kind))
    return items


CFG_FIELDS = _flatten(CFG_LAYOUT)
CFG_WIDTH = sum(width for _, width in CFG_FIELDS)
PART_WIDTH = sum(width for _, width in PART_LAYOUT)


def unpack(value, fields):
    """Split a packed value into a dict, first field in the most significant bits."""
    result = {}
    position = sum(width for _, width in fields)
    for name, width in fields:
        position -= width
        result[name] = (value >> position) & ((1 << width) - 1)
    return result


class RegModel:
    """Expected register contents, driven by the same accesses as the design."""

    def __init__(self):
        self.reset_core()

    def reset_core(self):
        self.values = {reg.name: reg.reset for reg in REGISTERS}
        self.active = [self.values[f"PART_CFG{part}"] for part in range(NUM_PART)]
        self.commit_pending = False
        self.commit_refused = False
        self.int_status = 0
        self.init_done = 0
        self.phy_fatal = 0
        self.log = ErrorLog()
        self.perf = PerfCounters()
        self.scrub_passes = 0

    @property
    def enabled(self):
        return bool(self.values["CTRL"] & 1)

    def write(self, offset, data, strb=0xF):
        """Apply a write; return True when PSLVERR is expected."""
        reg = BY_OFFSET.get(offset)
        counter = perf_decode(offset)
        if counter is not None:
            return strb != 0xF or self.perf.write(*counter, data)
        if reg is None or strb != 0xF or reg.access == "RO":
            return True
        if reg.name == "SCHED_WM" and not sched_wm_legal(data):
            return True
        if reg.name.startswith("PART_CFG") and not part_limits_legal(data):
            return True
        if reg.access == "RWL":
            if self.enabled or self.init_done:
                return True
            if reg.name == "TIM_CAS":
                cl = data & 0xFF
                cwl = (data >> 8) & 0xFF
                if not (CL_RANGE[0] <= cl <= CL_RANGE[1] and CWL_RANGE[0] <= cwl <= CWL_RANGE[1]):
                    return True
            if reg.name == "ADDR_MAP":
                row_bits = data & 0x1F
                if not ROW_BITS_RANGE[0] <= row_bits <= ROW_BITS_RANGE[1]:
                    return True
        if reg.name == "ACCT_WINDOW" and not WINDOW_LEN_RANGE[0] <= data & 0xFFFFF <= WINDOW_LEN_RANGE[1]:
            return True
        if reg.name == "ACCT_ACT_WINDOW" and not ACT_WINDOW_RANGE[0] <= data & 0xFFFFF <= ACT_WINDOW_RANGE[1]:
            return True
        if reg.name == "RH_CFG" and not RH_THRESHOLD_RANGE[0] <= data & 0x3FFF <= RH_THRESHOLD_RANGE[1]:
            return True
        if reg.access == "W1C":
            self.int_status &= ~data & reg.mask
        elif reg.access == "COMMIT":
            if data & 1:
                self.commit_pending = True
        elif reg.name == "ECC_LOG_CLEAR":
            self.log.clear(data)
        elif reg.name == "PERF_CTRL":
            if data & 1:
                self.perf.clear()
        else:
            self.values[reg.name] = data & reg.mask
        return False

    def read(self, offset):
        """Return (data, slverr)."""
        reg = BY_OFFSET.get(offset)
        counter = perf_decode(offset)
        if counter is not None:
            return self.perf.read(*counter), False
        if reg is None:
            return 0, True
        if reg.name.startswith("ECC_") and reg.access == "RO":
            return self.log.read(reg.name), False
        if reg.access == "WO":
            return 0, False
        if reg.name == "STATUS":
            return (self.init_done | (self.phy_fatal << 1) | (int(self.commit_refused) << 2) |
                    (int(self.commit_pending) << 3)), False
        if reg.name == "INT_STATUS":
            return self.int_status, False
        if reg.name == "PART_COMMIT":
            return int(self.commit_pending), False
        if reg.name == "SCRUB_PASSES":
            return self.scrub_passes & SCRUB_PASSES_MASK, False
        return self.values[reg.name], False

    def decode(self, ce, ue, source=0, device=0, syndrome=0, addr=0, lost=False):
        """A decoder output reaching the error log and the interrupt sources."""
        threshold = self.values["ECC_CE_THRESHOLD"]
        if self.log.decode(ce, ue, source, device, syndrome, addr, lost, threshold):
            self.int_status |= 1 << 1
        if ue:
            self.int_status |= 1 << 0

    def scrub_step(self):
        """The scrub unit moved on to the next line."""
        self.values["SCRUB_POS"] = (self.values["SCRUB_POS"] + 1) & SCRUB_LINE_MASK

    def expected_scrub(self):
        return {
            "enable": self.values["SCRUB_CTRL"] & 1,
            "interval": self.values["SCRUB_INTERVAL"],
            "pos": self.values["SCRUB_POS"],
        }

    def costs(self):
        cost = self.values["ACCT_COST"]
        return {"act_cost": cost & 0xFF, "pre_cost": (cost >> 8) & 0xFF}

    def staged_reserve_sum(self):
        return sum((self.values[f"PART_CFG{part}"] >> 18) & 0x3F for part in range(NUM_PART))

    def staged_floor_above_ceiling(self):
        words = [self.values[f"PART_CFG{part}"] for part in range(NUM_PART)]
        return any((word >> 4) & 0x7F > (word >> 11) & 0x7F for word in words)

    def window_end(self):
        if not self.commit_pending:
            return
        self.commit_pending = False
        if self.staged_reserve_sum() <= RESERVE_SUM_MAX and not self.staged_floor_above_ceiling():
            self.active = [self.values[f"PART_CFG{part}"] for part in range(NUM_PART)]
            self.commit_refused = False
        else:
            self.commit_refused = True

    def expected_cfg(self):
        cfg = {name: 0 for name, _ in CFG_FIELDS}
        for reg in REGISTERS:
            for item in reg.fields:
                if item.cfg is not None:
                    cfg[item.cfg] = (self.values[reg.name] >> item.lsb) & ((1 << item.width) - 1)
        return cfg

    def expected_part(self, part):
        word = self.active[part]
        return {item.name: (word >> item.lsb) & ((1 << item.width) - 1) for item in PART_FIELDS}
