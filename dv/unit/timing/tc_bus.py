NUM_RANK = 2
NUM_BG = 8
NUM_BA = 4
BANKS_PER_RANK = NUM_BG * NUM_BA
NUM_BANK = NUM_RANK * BANKS_PER_RANK
NUM_LANE = 4
SLOTS = 8

LANE_COL = 0
LANE_ROW0 = 1
LANE_ROW1 = 2
LANE_MAINT = 3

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
    CMD_NOP: "NOP", CMD_ACT: "ACT", CMD_RD: "RD", CMD_WR: "WR", CMD_PRE: "PRE", CMD_PREAB: "PREab",
    CMD_PRESB: "PREsb", CMD_REFAB: "REFab", CMD_REFSB: "REFsb", CMD_RFMAB: "RFMab", CMD_RFMSB: "RFMsb",
}

TIMING_FIELDS = [
    ("t_rcd", 8), ("t_rp", 8), ("t_ras", 8), ("t_rc", 8), ("cl", 8), ("cwl", 8), ("t_wr", 8), ("t_rtp", 8),
    ("t_ccd_s", 8), ("t_ccd_l", 8), ("t_rrd_s", 8), ("t_rrd_l", 8), ("t_faw", 8), ("t_wtr_s", 8),
    ("t_wtr_l", 8), ("t_rtw", 8), ("t_rtrs", 8), ("t_ppd", 8), ("phy_rd_lat", 4), ("t_rfc", 12),
    ("t_rfcsb", 12), ("t_refi", 16),
]

LAYOUTS = {
    "cfg": [("enable", 1), ("tim", sum(bits for _, bits in TIMING_FIELDS)), ("map", 102), ("sched", 36),
            ("refresh", 24), ("acct", 72)],
    "timing": TIMING_FIELDS,
    "col_pick": [("valid", 1), ("write", 1), ("ap", 1), ("idx", 6), ("bank", 6), ("row", 16), ("col", 7),
                 ("part", 4), ("tag", 8)],
    "row_pick": [("valid", 1), ("pre", 1), ("write", 1), ("idx", 6), ("bank", 6), ("row", 16), ("part", 4),
                 ("charged", 1)],
    "maint": [("valid", 1), ("cmd", 4), ("rank", 1), ("bg", 3), ("ba", 2)],
    "issue": [("valid", 1), ("slot", 3), ("cmd", 4), ("ap", 1), ("rank", 1), ("bg", 3), ("ba", 2), ("row", 16),
              ("col", 7), ("write", 1), ("idx", 6), ("part", 4), ("charged", 1), ("tag", 8)],
    "bank_state": [("open", 1), ("row", 16), ("act_ok", 1), ("pre_ok", 1), ("rd_ok", 1), ("wr_ok", 1)],
}


def width(layout):
    return sum(bits for _, bits in LAYOUTS[layout])


def pack(layout, /, **fields):
    value = 0
    for name, bits in LAYOUTS[layout]:
        field = fields.pop(name, 0)
        assert 0 <= field < (1 << bits), f"{layout}.{name} = {field:#x} does not fit {bits} bits"
        value = (value << bits) | field
    assert not fields, f"{layout} has no fields {sorted(fields)}"
    return value


def unpack(layout, value):
    fields = {}
    for name, bits in reversed(LAYOUTS[layout]):
        fields[name] = value & ((1 << bits) - 1)
        value >>= bits
    return fields


def pack_array(layout, items):
    """Element k of an unpacked array sits at bits [k*W +: W] of the flat port."""
    bits = width(layout)
    return sum(pack(layout, **item) << (index * bits) for index, item in enumerate(items))


def unpack_array(layout, value, count):
    bits = width(layout)
    mask = (1 << bits) - 1
    return [unpack(layout, (value >> (index * bits)) & mask) for index in range(count)]


def bank_index(rank, bg, ba):
    return (rank << 5) | (bg << 2) | ba


def bank_fields(bank):
    return bank >> 5, (bank >> 2) & 7, bank & 3
