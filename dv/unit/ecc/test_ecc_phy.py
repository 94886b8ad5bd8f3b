"""Unit tests of the ECC encoder and decoder and the PHY slot interface."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import ecc_ref

# COMMAND CODES AND ISSUE LAYOUT
CMD_RD = 2
CMD_WR = 3
LANE_COL = 0
LANE_MAINT = 3
NUM_LANE = 4
SLOTS = 8

# qdc_issue_t fields, most significant first
ISSUE_FIELDS = [("valid", 1), ("slot", 3), ("cmd", 4), ("ap", 1), ("rank", 1), ("bg", 3),
                ("ba", 2), ("row", 16), ("col", 7), ("write", 1), ("idx", 6), ("part", 4),
                ("charged", 1), ("tag", 8)]
ISSUE_W = sum(width for _, width in ISSUE_FIELDS)

# Reference DDR5-5200 figures
CL = 42
CWL = 40
T_RC = 126
T_REFI = 10140


def pack_issue(**fields) -> int:
    value = 0
    for name, width in ISSUE_FIELDS:
        field = fields.get(name, 0)
        assert 0 <= field < (1 << width), name
        value = (value << width) | field
    return value


def pack_lanes(lanes: dict) -> int:
    flat = 0
    for lane, value in lanes.items():
        flat |= value << (lane * ISSUE_W)
    return flat


def val(signal) -> int:
    return int(signal.value)


async def idle_cycles(dut, count):
    for _ in range(count):
        await FallingEdge(dut.clk_i)


async def start(dut, **config):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    assert len(dut.tc_issue_flat_i) == NUM_LANE * ISSUE_W
    await reset(dut, **config)


async def reset(dut, cl=CL, cwl=CWL, rd_lat=2, t_rc=T_RC, t_refi=T_REFI, two_ranks=1, enable=0):
    dut.rst_ni.value = 0
    dut.cfg_enable_i.value = 0
    dut.cfg_cl_i.value = cl
    dut.cfg_cwl_i.value = cwl
    dut.cfg_phy_rd_lat_i.value = rd_lat
    dut.cfg_t_rc_i.value = t_rc
    dut.cfg_t_refi_i.value = t_refi
    dut.cfg_two_ranks_i.value = two_ranks
    dut.tc_issue_flat_i.value = 0
    for name in ("enc_valid_i", "enc_poison_i", "enc_data_i", "dec_valid_i", "dec_tag_i",
                 "dec_phy_error_i", "dec_data_i", "wdb_valid_i", "wdb_poison_i", "wdb_data_i",
                 "phy_rddata_valid_i", "phy_rddata_i", "cfg_t_rfc_i", "cfg_t_rfcsb_i",
                 "cfg_same_bank_i", "cfg_rfm_all_bank_i", "cfg_postpone_max_i", "cfg_pullin_max_i",
                 "rq_valid_i", "rq_bank_i", "rq_part_i", "wq_valid_i", "wq_bank_i", "part_urgent_i",
                 "rfm_pending_i"):
        getattr(dut, name).value = 0
    await idle_cycles(dut, 3)
    dut.rst_ni.value = 1
    dut.cfg_enable_i.value = enable
    await FallingEdge(dut.clk_i)


# ENCODER
@cocotb.test()
async def test_encoder_against_galois(dut):
    """Random and edge lines, clean and poisoned, one line per cycle."""
    await start(dut)
    rng = random.Random(11)
    lines = [0, (1 << 512) - 1] + [rng.getrandbits(512) for _ in range(300)]
    stimulus = [(line, index % 5 == 3) for index, line in enumerate(lines)]
    expected = [ecc_ref.encode_line(line, poison) for line, poison in stimulus]
    seen = []
    for cycle in range(len(stimulus) + 4):
        if dut.enc_valid_o.value == 1:
            seen.append(val(dut.enc_burst_o))
        if cycle < len(stimulus):
            dut.enc_valid_i.value = 1
            dut.enc_data_i.value = stimulus[cycle][0]
            dut.enc_poison_i.value = int(stimulus[cycle][1])
        else:
            dut.enc_valid_i.value = 0
        await FallingEdge(dut.clk_i)
        if cycle == 2:
            assert dut.enc_valid_o.value == 1, "encoder latency is not two cycles"
    assert len(seen) == len(expected)
    for index, (got, want) in enumerate(zip(seen, expected)):
        assert got == want, f"line {index}: burst {got:#x} expected {want:#x}"


# DECODER
async def run_decoder(dut, cases):
    """Stream (burst, phy_error, tag) one per cycle and compare with the reference decode."""
    expected = [ecc_ref.decode_burst(burst, phy_error) for burst, phy_error, _ in cases]
    seen = []
    for cycle in range(len(cases) + 4):
        if dut.dec_valid_o.value == 1:
            seen.append((val(dut.dec_tag_o), val(dut.dec_ce_o), val(dut.dec_ue_o),
                         val(dut.dec_device_o), val(dut.dec_syndrome_o), val(dut.dec_data_o)))
        if cycle < len(cases):
            burst, phy_error, tag = cases[cycle]
            dut.dec_valid_i.value = 1
            dut.dec_data_i.value = burst
            dut.dec_phy_error_i.value = int(phy_error)
            dut.dec_tag_i.value = tag
        else:
            dut.dec_valid_i.value = 0
        await FallingEdge(dut.clk_i)
    assert len(seen) == len(cases), "decoder dropped or added lines"
    for index, (got, want, case) in enumerate(zip(seen, expected, cases)):
        tag, ce, ue, device, syndrome, data = got
        where = f"case {index}"
        assert tag == case[2], where
        assert (ce, ue) == (int(want.ce), int(want.ue)), f"{where}: ce/ue {ce}/{ue} expected {want}"
        assert device == want.device, f"{where}: device {device} expected {want.device}"
        assert syndrome == want.syndrome, f"{where}: syndrome {syndrome:#x} expected {want.syndrome:#x}"
        assert data == want.data, f"{where}: data mismatch"
    return expected


@cocotb.test()
async def test_decoder_clean(dut):
    await start(dut)
    rng = random.Random(21)
    lines = [0, (1 << 512) - 1] + [rng.getrandbits(512) for _ in range(100)]
    cases = [(ecc_ref.encode_line(line), False, index & 0xFF) for index, line in enumerate(lines)]
    results = await run_decoder(dut, cases)
    assert all(not r.ce and not r.ue for r in results)
    assert [r.data for r in results] == lines


@cocotb.test()
async def test_decoder_single_device(dut):
    """Every device, stuck-at-0, stuck-at-1 and random, whole line and one codeword."""
    await start(dut)
    rng = random.Random(31)
    cases = []
    lines = []
    for device in range(ecc_ref.NUM_DEV):
        for pattern in ("stuck0", "stuck1", "random", "random"):
            for codewords in (range(ecc_ref.NUM_CW), [rng.randrange(ecc_ref.NUM_CW)]):
                line = rng.getrandbits(512)
                burst = ecc_ref.corrupt_device(ecc_ref.encode_line(line), device, pattern, rng,
                                               codewords)
                cases.append((burst, False, len(cases) & 0xFF))
                lines.append((line, device, burst != ecc_ref.encode_line(line)))
    results = await run_decoder(dut, cases)
    for (line, device, corrupted), result in zip(lines, results):
        assert not result.ue
        assert result.data == line
        if corrupted:
            assert result.ce and result.device == device


@cocotb.test()
async def test_decoder_two_devices(dut):
    """Two failed devices on every codeword are uncorrectable."""
    await start(dut)
    rng = random.Random(41)
    cases = []
    for first in range(ecc_ref.NUM_DEV):
        for second in range(first + 1, ecc_ref.NUM_DEV):
            burst = ecc_ref.encode_line(rng.getrandbits(512))
            for device in (first, second):
                for cw in range(ecc_ref.NUM_CW):
                    error = rng.randrange(1, 256)
                    burst ^= (error & 0xF) << (ecc_ref.BEAT_W * 2 * cw + 4 * device)
                    burst ^= (error >> 4) << (ecc_ref.BEAT_W * (2 * cw + 1) + 4 * device)
            cases.append((burst, False, len(cases) & 0xFF))
    # Each codeword alone is correctable here, but the line names two devices.
    for first in range(ecc_ref.NUM_DEV):
        second = (first + 1 + rng.randrange(ecc_ref.NUM_DEV - 1)) % ecc_ref.NUM_DEV
        burst = ecc_ref.encode_line(rng.getrandbits(512))
        split = rng.randrange(1, ecc_ref.NUM_CW)
        for device, codewords in ((first, range(split)), (second, range(split, ecc_ref.NUM_CW))):
            for cw in codewords:
                error = rng.randrange(1, 256)
                burst ^= (error & 0xF) << (ecc_ref.BEAT_W * 2 * cw + 4 * device)
                burst ^= (error >> 4) << (ecc_ref.BEAT_W * (2 * cw + 1) + 4 * device)
        cases.append((burst, False, len(cases) & 0xFF))
    results = await run_decoder(dut, cases)
    assert all(r.ue and not r.ce for r in results)


@cocotb.test()
async def test_decoder_poison_and_phy_error(dut):
    await start(dut)
    rng = random.Random(51)
    cases = []
    for index in range(40):
        line = rng.getrandbits(512)
        if index % 2:
            cases.append((ecc_ref.encode_line(line, poison=True), False, index))
        else:
            cases.append((ecc_ref.encode_line(line), True, index))
    results = await run_decoder(dut, cases)
    assert all(r.ue and not r.ce for r in results)
    poisoned = [r for index, r in enumerate(results) if index % 2]
    assert all((r.syndrome & 0xFF) == 0 and (r.syndrome >> 8) != 0 for r in poisoned)


# PHY INTERFACE
@cocotb.test()
async def test_phy_write_launch(dut):
    """WR at every slot for several CWL values: WDB read at L-3, burst and slot at L."""
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    for cwl in (32, 40, 47, 72):
        await reset(dut, cwl=cwl)
        rng = random.Random(cwl)
        issues = {}  # cycle -> (slot, idx, line, poison)
        cycle = 0
        for slot in list(range(SLOTS)) * 2:
            issues[cycle] = (slot, rng.randrange(63), rng.getrandbits(512), rng.random() < 0.2)
            cycle += 2
        # then one WR per cycle at a fixed slot, one launch per cycle
        cycle += 1
        for _ in range(12):
            issues[cycle] = (SLOTS - 1, rng.randrange(63), rng.getrandbits(512), False)
            cycle += 1
        launches = {n + (s + cwl) // 8: (n, s, idx, line, poison)
                    for n, (s, idx, line, poison) in issues.items()}
        assert len(launches) == len(issues)
        last = max(launches) + 3
        pending_wdb = None
        seen_launch = 0
        for now in range(last):
            # outputs of this cycle
            if dut.wdb_rd_valid_o.value == 1:
                match = launches.get(now + 3)
                assert match is not None, f"cwl {cwl}: WDB read in cycle {now} not due"
                assert val(dut.wdb_rd_idx_o) == match[2]
                pending_wdb = match
            else:
                assert (now + 3) not in launches, f"cwl {cwl}: WDB read missing in {now}"
                pending_wdb = None
            if dut.phy_wrdata_valid_o.value == 1:
                match = launches.get(now)
                assert match is not None, f"cwl {cwl}: launch in cycle {now} not due"
                n, s, _, line, poison = match
                assert val(dut.phy_wrdata_slot_o) == (s + cwl) % 8
                assert val(dut.phy_wrdata_o) == ecc_ref.encode_line(line, poison)
                seen_launch += 1
            else:
                assert now not in launches, f"cwl {cwl}: launch missing in {now}"
            # inputs of this cycle
            if now in issues:
                s, idx, _, _ = issues[now]
                dut.tc_issue_flat_i.value = pack_lanes(
                    {LANE_COL: pack_issue(valid=1, slot=s, cmd=CMD_WR, write=1, idx=idx, col=5)})
            else:
                dut.tc_issue_flat_i.value = 0
            wdb_now = pending_wdb  # RAM data one cycle after the read
            await FallingEdge(dut.clk_i)
            if wdb_now is not None:
                dut.wdb_valid_i.value = 1
                dut.wdb_data_i.value = wdb_now[3]
                dut.wdb_poison_i.value = int(wdb_now[4])
            else:
                dut.wdb_valid_i.value = 0
        assert seen_launch == len(issues)


@cocotb.test()
async def test_phy_command_lanes(dut):
    await start(dut)
    rng = random.Random(61)
    for _ in range(50):
        lanes = {}
        fields = {}
        for lane in range(NUM_LANE):
            # No RD or WR on the column lane and nothing valid on the maintenance lane, because
            # those start read checks, launches and refresh bookkeeping that this test does not feed.
            cmd = rng.choice([c for c in range(11) if lane != LANE_COL or c not in (CMD_RD, CMD_WR)])
            f = dict(valid=rng.randrange(2) if lane != LANE_MAINT else 0, slot=rng.randrange(8), cmd=cmd,
                     ap=rng.randrange(2), rank=rng.randrange(2), bg=rng.randrange(8),
                     ba=rng.randrange(4), row=rng.randrange(1 << 16), col=rng.randrange(128))
            fields[lane] = f
            lanes[lane] = pack_issue(**f)
        dut.tc_issue_flat_i.value = pack_lanes(lanes)
        await FallingEdge(dut.clk_i)
        for lane, f in fields.items():
            assert (val(dut.phy_cmd_valid_o) >> lane) & 1 == f["valid"]
            assert (val(dut.phy_cmd_slot_o) >> (3 * lane)) & 7 == f["slot"]
            assert (val(dut.phy_cmd_code_o) >> (4 * lane)) & 15 == f["cmd"]
            assert (val(dut.phy_cmd_rank_o) >> lane) & 1 == f["rank"]
            assert (val(dut.phy_cmd_bg_o) >> (3 * lane)) & 7 == f["bg"]
            assert (val(dut.phy_cmd_ba_o) >> (2 * lane)) & 3 == f["ba"]
            assert (val(dut.phy_cmd_row_o) >> (16 * lane)) & 0xFFFF == f["row"]
            assert (val(dut.phy_cmd_col_o) >> (11 * lane)) & 0x7FF == f["col"] << 4
            assert (val(dut.phy_cmd_ap_o) >> lane) & 1 == f["ap"]
    dut.tc_issue_flat_i.value = 0


def read_schedule(rng, count, cl, rd_lat, spacing=(1, 3)):
    """RD issue cycles and slots whose bursts never share a cycle."""
    reads = []
    cycle = 2
    last_due = -1
    while len(reads) < count:
        slot = rng.randrange(8)
        due = cycle + (slot + cl) // 8 + rd_lat
        if due > last_due:
            reads.append((cycle, slot, due, rng.randrange(256)))
            last_due = due
        cycle += rng.randrange(*spacing)
    return reads


async def run_reads(dut, reads, deliver, stray=()):
    """Drive RD events and bursts; deliver(due) gives the cycle each burst is sent, or None.

    stray lists cycles with an extra burst that belongs to no read.
    """
    issue_at = {cycle: (slot, tag) for cycle, slot, _, tag in reads}
    send_at = {cycle: 0 for cycle in stray}
    for cycle, _, due, tag in reads:
        when = deliver(due)
        if when is not None:
            send_at[when] = tag
    outputs = []
    fatal_cycle = None
    horizon = max(max(due for _, _, due, _ in reads), max(send_at, default=0)) + 40
    for now in range(horizon):
        if dut.rd_valid_o.value == 1:
            outputs.append((now, val(dut.rd_tag_o), val(dut.rd_phy_error_o), val(dut.rd_data_o)))
        if fatal_cycle is None and dut.phy_fatal_o.value == 1:
            fatal_cycle = now
        if now in issue_at:
            slot, tag = issue_at[now]
            dut.tc_issue_flat_i.value = pack_lanes(
                {LANE_COL: pack_issue(valid=1, slot=slot, cmd=CMD_RD, tag=tag)})
        else:
            dut.tc_issue_flat_i.value = 0
        if now in send_at:
            dut.phy_rddata_valid_i.value = 1
            dut.phy_rddata_i.value = (send_at[now] << 600) | now
        else:
            dut.phy_rddata_valid_i.value = 0
        await FallingEdge(dut.clk_i)
    return outputs, fatal_cycle


@cocotb.test()
async def test_phy_read_capture(dut):
    """Bursts at exactly the due cycle pass to the decoder in order, with no fatal error."""
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    for cl, rd_lat, spacing in ((32, 0, (1, 3)), (42, 2, (1, 2)), (47, 5, (1, 3)), (80, 15, (1, 2))):
        await reset(dut, cl=cl, rd_lat=rd_lat)
        rng = random.Random(cl)
        reads = read_schedule(rng, 60, cl, rd_lat, spacing)
        outputs, fatal_cycle = await run_reads(dut, reads, lambda due: due)
        assert fatal_cycle is None, f"cl {cl}: fatal error in cycle {fatal_cycle}"
        assert [o[1] for o in outputs] == [tag for _, _, _, tag in reads]
        for (now, tag, error, data), (_, _, due, _) in zip(outputs, reads):
            assert now == due + 1 and error == 0 and data == (tag << 600) | due


async def check_fatal_drain(dut, reads, deliver, first_bad_due):
    """Every read completes once in RD order: on time before the fault, with phy_error after."""
    outputs, fatal_cycle = await run_reads(dut, reads, deliver)
    assert fatal_cycle is not None, "fatal error not raised"
    assert [o[1] for o in outputs] == [tag for _, _, _, tag in reads]
    good = [o for o in outputs if o[2] == 0]
    bad = [o for o in outputs if o[2] == 1]
    assert len(good) == sum(1 for _, _, due, _ in reads if due < first_bad_due)
    assert all(o[0] <= fatal_cycle for o in good)
    assert all(o[0] > fatal_cycle for o in bad)
    assert dut.phy_fatal_o.value == 1
    return fatal_cycle


@cocotb.test()
async def test_phy_fatal_late_burst(dut):
    """One burst a cycle late: fatal, and every outstanding read drains with phy_error."""
    await start(dut)
    rng = random.Random(71)
    reads = read_schedule(rng, 30, CL, 2, spacing=(1, 2))
    late_due = reads[10][2]
    fatal_cycle = await check_fatal_drain(
        dut, reads, lambda due: due + 1 if due >= late_due else due, late_due)
    assert fatal_cycle == late_due + 1


@cocotb.test()
async def test_phy_fatal_early_and_unexpected(dut):
    await start(dut)
    rng = random.Random(81)
    reads = read_schedule(rng, 20, CL, 2, spacing=(2, 4))
    early = next(i for i in range(5, 20) if reads[i][2] - reads[i - 1][2] >= 2)
    early_due = reads[early][2]
    fatal_cycle = await check_fatal_drain(
        dut, reads, lambda due: due - 1 if due == early_due else due, early_due - 1)
    assert fatal_cycle == early_due

    # a burst before the first RD after reset belongs to a discarded read and is dropped
    await reset(dut)
    for now in range(12):
        dut.phy_rddata_valid_i.value = int(now == 3)
        await FallingEdge(dut.clk_i)
        assert dut.phy_fatal_o.value == 0 and dut.rd_valid_o.value == 0, f"stale burst taken in cycle {now}"
    dut.phy_rddata_valid_i.value = 0

    # a burst with nothing outstanding after a read has completed
    reads = read_schedule(random.Random(82), 1, CL, 2)
    stray = reads[0][2] + 5
    outputs, fatal_cycle = await run_reads(dut, reads, lambda due: due, stray=(stray,))
    assert fatal_cycle == stray + 1
    assert len(outputs) == 1 and outputs[0][2] == 0


@cocotb.test()
async def test_phy_fatal_missing_burst(dut):
    await start(dut)
    rng = random.Random(91)
    reads = read_schedule(rng, 25, CL, 2)
    missing_due = reads[7][2]
    fatal_cycle = await check_fatal_drain(
        dut, reads, lambda due: None if due == missing_due else due, missing_due)
    assert fatal_cycle == missing_due + 1

