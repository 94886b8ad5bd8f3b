RQ_DEPTH = 64
WQ_DEPTH = 64
RQ_HOST = 60
NUM_LANE = 4
LANE_COL = 0
LANE_ROW0 = 1
NUM_BANK = 64

CMD_ACT = 1
CMD_RD = 2
CMD_WR = 3
CMD_PRE = 4

RTAG_HOST = 0
RTAG_FILL = 1

ADDR_FIELDS = [("rank", 1), ("bg", 3), ("ba", 2), ("row", 16), ("col", 7)]
TAG_FIELDS = [("kind", 2), ("idx", 6)]

LAYOUTS = {
    "dram_addr": ADDR_FIELDS,
    "rd_tag": TAG_FIELDS,
    "rd_install": [("valid", 1), ("idx", 6), ("part", 4), ("addr", 29)],
    "wr_install": [("valid", 1), ("part", 4), ("addr", 29), ("strb", 64), ("data", 512)],
    "wq_lookup": [("valid", 1), ("idx", 6), ("forwarded", 1)],
    "fill_req": [("valid", 1), ("wq_idx", 6), ("part", 4), ("addr", 29)],
    "fill_abort": [("valid", 1), ("wq_idx", 6)],
    "wq_release": [("free_valid", 1), ("free_part", 4), ("merge_valid", 1), ("merge_part", 4)],
    "sched_entry": [("valid", 1), ("hit", 1), ("bank", 6), ("row", 16), ("col", 7), ("part", 4),
                    ("tag", 8)],
    "col_pick": [("valid", 1), ("write", 1), ("ap", 1), ("idx", 6), ("bank", 6), ("row", 16),
                 ("col", 7), ("part", 4), ("tag", 8)],
    "issue": [("valid", 1), ("slot", 3), ("cmd", 4), ("ap", 1), ("rank", 1), ("bg", 3), ("ba", 2),
              ("row", 16), ("col", 7), ("write", 1), ("idx", 6), ("part", 4), ("charged", 1),
              ("tag", 8)],
    "bank_state": [("open", 1), ("row", 16), ("act_ok", 1), ("pre_ok", 1), ("rd_ok", 1),
                   ("wr_ok", 1)],
    "dec_out": [("valid", 1), ("tag", 8), ("ce", 1), ("ue", 1), ("device", 4), ("syndrome", 16),
                ("data", 512)],
    "fwd": [("valid", 1), ("idx", 6), ("err", 1), ("data", 512)],
    "rd_cpl": [("valid", 1), ("idx", 6)],
    "wdb_rd": [("valid", 1), ("idx", 6)],
    "wr_data": [("valid", 1), ("poison", 1), ("data", 512)],
}


def width(layout: str) -> int:
    return sum(bits for _, bits in LAYOUTS[layout])


def pack(layout: str, /, **fields) -> int:
    value = 0
    for name, bits in LAYOUTS[layout]:
        field = fields.pop(name, 0)
        assert 0 <= field < (1 << bits), f"{layout}.{name} = {field:#x} does not fit {bits} bits"
        value = (value << bits) | field
    assert not fields, f"{layout} has no fields {sorted(fields)}"
    return value


def unpack(layout: str, value: int) -> dict:
    fields = {}
    for name, bits in reversed(LAYOUTS[layout]):
        fields[name] = value & ((1 << bits) - 1)
        value >>= bits
    return fields


def addr(rank=0, bg=0, ba=0, row=0, col=0) -> int:
    return pack("dram_addr", rank=rank, bg=bg, ba=ba, row=row, col=col)


def tag(kind: int, idx: int) -> int:
    return pack("rd_tag", kind=kind, idx=idx)


def bank_of(line: int) -> int:
    fields = unpack("dram_addr", line)
    return (fields["rank"] << 5) | (fields["bg"] << 2) | fields["ba"]
