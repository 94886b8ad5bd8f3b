import os
import random
from collections import deque
from dataclasses import replace

import cocotb

from qdc_tb.device_model import CMD_ACT, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, Timing
from qdc_tb.env import (
    REG_PART_CFG0,
    REG_PART_COMMIT,
    REG_STATUS,
    STATUS_INIT_DONE,
    STATUS_PHY_FATAL,
    Config,
    TopEnv,
    value_of,
)
from qdc_tb.tlm import RESP_OKAY, RESP_SLVERR, STRB_ALL, Tlm

SEED = int(os.environ.get("QDC_SEED", "1"))

# tREFI of about 200 cycles puts the postponement budget of four refreshes near 1,000 cycles. It is not a whole
# number of cycles, so a refresh interval rounded to cycles drifts out of the bounds within a few tREFI.
REFRESH_TIMING = Timing(t_refi=1606, t_rfc=200, t_rfcsb=100)
REFI_CYCLES = REFRESH_TIMING.t_refi // 8 + 1

# A read may wait behind an urgent refresh and an RFM sequence, but never this long.
WATCHDOG_CYCLES = 6000

# After a fatal PHY error, B responses of writes accepted from then on, as the Errors table gives them
FATAL_WRITE_RESP = RESP_SLVERR


async def start(dut, config, seed=SEED, parts=()):
    env = TopEnv(dut, config, seed)
    await env.start()
    await env.bring_up(enable=False)
    for part, word in parts:
        await env.reg_write(REG_PART_CFG0 + 4 * part, word)
    if parts:
        await env.reg_write(REG_PART_COMMIT, 1)
    await env.enable()
    return env


def line_addr(line):
    return line << 6


def part_word(weight=1, floor=0, ceiling=100, reserve=0, act_limit=255):
    return weight | floor << 4 | ceiling << 11 | reserve << 18 | act_limit << 24


def sets_of(env):
    return [(rank, ba) for rank in range(2 if env.config.two_ranks else 1) for ba in range(4)]


def refresh_summary(env, name):
    device = env.device
    low = min(device.lead_low.values())
    high = max(device.lead_high.values(), default=0)
    codes = {}
    for entry in device.refresh_log:
        codes[entry[1]] = codes.get(entry[1], 0) + 1
    cocotb.log.info(
        "%s: lead from %d to %d, REFab per set %d, REFsb %d, RFMab %d, RFMsb %d, most ACTs of a row %d",
        name, low, high, codes.get(CMD_REFAB, 0), codes.get(CMD_REFSB, 0),
        sum(1 for m in device.mitigations if m[1] == CMD_RFMAB),
        sum(1 for m in device.mitigations if m[1] == CMD_RFMSB), device.max_row_acts,
    )
    return low, high


async def keep_busy(env, cycles, make_request, keep=16):
    """Keeps the mesh's pending lists filled for a number of cycles."""
    end = env.cycle + cycles
    while env.cycle < end:
        while len(env.pending_ar) + len(env.pending_aw) < keep:
            make_request()
        await env.cycles(1)


async def read_back(env, lines, rid=0x5A):
    reads = [env.read(line_addr(line), rid=rid) for line in lines]
    await env.wait(reads, limit=WATCHDOG_CYCLES)
    for line, read in zip(lines, reads):
        assert read.data == env.tlm.newest(line), f"final contents of line {line:#x}"


def random_mix(env, rng, lines, write_share=0.35, partial_share=0.3, parts=16):
    def make():
        line = rng.choice(lines)
        part = rng.randrange(parts)
        if rng.random() < write_share:
            strb = rng.randrange(1, STRB_ALL) if rng.random() < partial_share else STRB_ALL
            env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(16), part=part)
        else:
            env.read(line_addr(line), rid=rng.randrange(16), part=part)

    return make


# REFRESH BOUNDS


async def refresh_under_load(dut, same_bank):
    config = Config(timing=REFRESH_TIMING, ref_same_bank=same_bank)
    env = await start(dut, config)
    rng = random.Random(SEED + 200 + same_bank)
    lines = [rng.randrange(config.capacity) for _ in range(2000)]
    await keep_busy(env, 12 * REFI_CYCLES, random_mix(env, rng, lines), keep=24)
    await env.drain(limit=WATCHDOG_CYCLES)
    low, high = refresh_summary(env, "saturating load")

    # Requests were queued for every rank and set all along, so refresh went to its budget
    postpone = REFRESH_TIMING.postpone_max
    assert low <= 1 - postpone, f"refresh postponed by at most {1 - low} tREFI under saturating load"
    code = CMD_REFSB if same_bank else CMD_REFAB
    refreshed = {(entry[2], entry[3]) for entry in env.device.refresh_log if entry[1] == code}
    assert refreshed == set(sets_of(env)), f"sets refreshed by {code}: {sorted(refreshed)}"
    await read_back(env, sorted(set(rng.sample(lines, 64))))


@cocotb.test()
async def test_refresh_postponed_all_bank(dut):
    await refresh_under_load(dut, same_bank=False)


@cocotb.test()
async def test_refresh_postponed_same_bank(dut):
    await refresh_under_load(dut, same_bank=True)


async def refresh_pull_in(dut, same_bank):
    pull_in = 3
    config = Config(timing=replace(REFRESH_TIMING, pullin_max=pull_in), ref_same_bank=same_bank)
    env = await start(dut, config)
    rng = random.Random(SEED + 210 + same_bank)

    # Idle: every rank or set is refreshed ahead up to PULLIN_MAX, and never further (the model's upper bound)
    await env.cycles(6 * REFI_CYCLES)
    for key in sets_of(env):
        lead = env.device.lead_high.get(key)
        assert lead == 1 + pull_in, f"rank {key[0]} set {key[1]}: refreshed at most {lead} ahead when idle"

    # Then saturating load spends the credit and the postponement budget, and never more
    lines = [rng.randrange(config.capacity) for _ in range(2000)]
    await keep_busy(env, 14 * REFI_CYCLES, random_mix(env, rng, lines), keep=24)
    await env.drain(limit=WATCHDOG_CYCLES)
    low, _ = refresh_summary(env, "pull-in then load")
    assert low <= 0, "refreshes pulled in while idle were never spent under load"


@cocotb.test()
async def test_refresh_pull_in_all_bank(dut):
    await refresh_pull_in(dut, same_bank=False)


@cocotb.test()
async def test_refresh_pull_in_same_bank(dut):
    await refresh_pull_in(dut, same_bank=True)


# ROW HAMMER


async def stream(env, next_line, until, rid, part=0, depth=2):
    """Reads from next_line() with depth outstanding, one ID, until the cycle given."""
    inflight = deque()
    while env.cycle < until:
        while len(inflight) < depth:
            inflight.append(env.read(line_addr(next_line()), rid=rid, part=part))
        await env.wait([inflight.popleft()], limit=WATCHDOG_CYCLES)
    await env.wait(list(inflight), limit=WATCHDOG_CYCLES)


def hammer_banks(ranks, count, rng):
    banks = []
    for rank in ranks:
        chosen = rng.sample([(bg, ba) for bg in range(8) for ba in range(4)], count)
        banks.extend((rank, bg, ba) for bg, ba in chosen)
    return banks


def pattern_lines(config, bank, pattern, rng):
    """Line generator for one bank: single-sided, double-sided or many rows in turn."""
    rank, bg, ba = bank
    victim = rng.randrange(2, 1 << 15)
    rows = [rng.randrange(1 << 16) for _ in range(17)]
    state = {"turn": 0}

    def next_line():
        turn = state["turn"]
        state["turn"] += 1
        if pattern == "single":
            row = victim if turn % 2 == 0 else rng.randrange(1 << 16)
        elif pattern == "double":
            row = victim - 1 if turn % 2 == 0 else victim + 1
        else:
            row = rows[turn % len(rows)]
        return config.encode(rank, bg, ba, row, rng.randrange(128))

    return next_line


async def row_hammer(dut, pattern, all_bank, ranks=(0,), threshold=32, cycles=2600, banks_per_rank=8):
    # Auto-precharge turns every read of a stream into an ACT
    timing = replace(REFRESH_TIMING, rh_threshold=threshold)
    config = Config(timing=timing, rfm_all_bank=all_bank, auto_precharge=True)
    env = await start(dut, config)
    rng = random.Random(SEED + 300 + len(pattern) + 2 * all_bank + 4 * len(ranks))
    until = env.cycle + cycles
    tasks = []
    for index, bank in enumerate(hammer_banks(ranks, banks_per_rank, rng)):
        next_line = pattern_lines(config, bank, pattern, rng)
        tasks.append(cocotb.start_soon(stream(env, next_line, until, rid=index, part=index % 16)))
    for task in tasks:
        await task
    await env.drain(limit=WATCHDOG_CYCLES)
    refresh_summary(env, f"{pattern}-sided hammer" if pattern != "many" else "17 rows per bank")

    # The device model checked the rule at every ACT; the run must also have needed mitigation. An RFMab clears
    # every table of its rank, so all-bank mode needs fewer.
    code = CMD_RFMAB if all_bank else CMD_RFMSB
    mitigated = [m for m in env.device.mitigations if m[1] == code]
    needed = 2 if all_bank else 4
    assert len(mitigated) >= needed, f"only {len(mitigated)} mitigations in the attack"
    assert {m[2] for m in mitigated} == set(ranks), "not every hammered rank was mitigated"
    return env


@cocotb.test()
async def test_row_hammer_single_sided_same_bank_rfm(dut):
    await row_hammer(dut, "single", all_bank=False)


@cocotb.test()
async def test_row_hammer_single_sided_all_bank_rfm(dut):
    await row_hammer(dut, "single", all_bank=True)


@cocotb.test()
async def test_row_hammer_double_sided_same_bank_rfm(dut):
    await row_hammer(dut, "double", all_bank=False)


@cocotb.test()
async def test_row_hammer_double_sided_all_bank_rfm(dut):
    await row_hammer(dut, "double", all_bank=True)


# Seventeen rows in turn miss the 16-entry table on every ACT, so counts climb by replacement. A threshold of 6
# brings the first RFM after about 100 ACTs of a bank instead of 500.
@cocotb.test()
async def test_row_hammer_many_rows_same_bank_rfm(dut):
    await row_hammer(dut, "many", all_bank=False, threshold=6, cycles=3200)


@cocotb.test()
async def test_row_hammer_many_rows_all_bank_rfm(dut):
    await row_hammer(dut, "many", all_bank=True, threshold=6, cycles=3200)


@cocotb.test()
async def test_row_hammer_both_ranks_same_bank_rfm(dut):
    await row_hammer(dut, "single", all_bank=False, ranks=(0, 1), banks_per_rank=6)


@cocotb.test()
async def test_row_hammer_both_ranks_all_bank_rfm(dut):
    await row_hammer(dut, "double", all_bank=True, ranks=(0, 1), banks_per_rank=6)


# CORNER CASES


@cocotb.test()
async def test_refresh_urgent_in_write_drain(dut):
    # Partial writes to rank 0 keep fills and WRs in the queue while refresh reaches its budget
    config = Config(timing=REFRESH_TIMING, wm_high=24, wm_low=8)
    env = await start(dut, config)
    rng = random.Random(SEED + 400)
    lines = [config.encode(0, rng.randrange(8), rng.randrange(4), rng.randrange(64), rng.randrange(128))
             for _ in range(400)]
    make = random_mix(env, rng, lines, write_share=0.8, partial_share=0.7)
    await keep_busy(env, 10 * REFI_CYCLES, make, keep=32)
    await env.drain(limit=WATCHDOG_CYCLES)
    low, _ = refresh_summary(env, "write drain")
    assert low <= 1 - REFRESH_TIMING.postpone_max, "refresh never reached its budget under the write load"
    await read_back(env, sorted(set(lines)))


@cocotb.test()
async def test_rfm_on_floor_read_row(dut):
    # Partition 1 has a floor and streams row hits of one bank; partition 0 hammers another row of the same bank,
    # so the bank turns RFM-pending while the floor partition needs its open row.
    timing = replace(REFRESH_TIMING, rh_threshold=16)
    config = Config(timing=timing)
    env = await start(dut, config, parts=[(1, part_word(floor=50))])
    rng = random.Random(SEED + 410)
    bank = (0, 2, 1)
    floor_row = 0x1234
    aggressor = 0x4321
    until = env.cycle + 3000

    def floor_line():
        return config.encode(*bank, floor_row, rng.randrange(128))

    def hammer_line():
        row = aggressor if rng.random() < 0.5 else rng.randrange(1 << 16)
        return config.encode(*bank, row, rng.randrange(128))

    tasks = [
        cocotb.start_soon(stream(env, floor_line, until, rid=1, part=1, depth=8)),
        cocotb.start_soon(stream(env, hammer_line, until, rid=2, part=0, depth=2)),
        cocotb.start_soon(stream(env, hammer_line, until, rid=3, part=0, depth=2)),
    ]
    for task in tasks:
        await task
    await env.drain(limit=WATCHDOG_CYCLES)
    refresh_summary(env, "RFM on a floor partition's row")
    covering = [m for m in env.device.mitigations if m[2] == bank[0] and (m[1] == CMD_RFMAB or m[3] == bank[2])]
    assert covering, "the hammered bank was never mitigated"


@cocotb.test()
async def test_rank_switch_in_faw_with_refresh(dut):
    # tFAW above four tRRD_S binds while the ranks alternate, with refresh pending most of the time
    timing = replace(REFRESH_TIMING, t_faw=48)
    config = Config(timing=timing)
    env = await start(dut, config)
    rng = random.Random(SEED + 420)
    lines = []
    for index in range(512):
        rank = index & 1
        lines.append(config.encode(rank, rng.randrange(8), rng.randrange(4), rng.randrange(1 << 16),
                                   rng.randrange(128)))
    await keep_busy(env, 8 * REFI_CYCLES, random_mix(env, rng, lines, write_share=0.3), keep=24)
    await env.drain(limit=WATCHDOG_CYCLES)
    low, _ = refresh_summary(env, "rank switches in tFAW")
    cocotb.log.info("ACTs with the other rank inside tFAW: %d", env.device.rank_switches_in_faw)
    assert env.device.rank_switches_in_faw > 50
    assert low <= 0, "no refresh was ever pending during the run"
    await read_back(env, sorted(set(rng.sample(lines, 64))))


# REVIEW FINDINGS


@cocotb.test()
async def test_row_hits_until_refresh_urgent(dut):
    # DR-9: every bank streams hits to one open row, so refresh is postponed until it turns urgent. The device
    # model checks the deadline and that no ACT or column command reaches a set once it is due at its budget.
    config = Config(timing=REFRESH_TIMING, hit_cap=63, idle_timeout=255)
    env = await start(dut, config)
    rng = random.Random(SEED + 500)
    rows = {(rank, bg, ba): rng.randrange(1 << 16) for rank in range(2) for bg in range(8) for ba in range(4)}
    banks = sorted(rows)

    def make():
        bank = rng.choice(banks)
        line = config.encode(*bank, rows[bank], rng.randrange(128))
        env.read(line_addr(line), rid=rng.randrange(32), part=rng.randrange(16))

    await keep_busy(env, 9 * REFI_CYCLES, make, keep=32)
    await env.drain(limit=WATCHDOG_CYCLES)
    low, _ = refresh_summary(env, "row-hit stream")
    assert low <= 1 - REFRESH_TIMING.postpone_max, "refresh never turned urgent under the row-hit stream"


@cocotb.test()
async def test_act_burst_after_refresh(dut):
    # DR-13: rows hammered close to the threshold, then right after a refresh of both ranks an ACT burst of row
    # misses across every bank of both ranks, with the hammered rows among them
    threshold = 32
    timing = replace(REFRESH_TIMING, rh_threshold=threshold)
    config = Config(timing=timing, auto_precharge=True)
    env = await start(dut, config)
    rng = random.Random(SEED + 510)
    banks = hammer_banks((0, 1), 8, rng)
    aggressors = {bank: rng.randrange(1 << 16) for bank in banks}
    until = env.cycle + 1200
    tasks = []
    for index, bank in enumerate(banks):
        def next_line(bank=bank):
            return config.encode(*bank, aggressors[bank], rng.randrange(128))

        tasks.append(cocotb.start_soon(stream(env, next_line, until, rid=index, depth=1)))
    for task in tasks:
        await task

    # Wait for a refresh of each rank
    seen = len(env.device.refresh_log)
    for _ in range(4 * REFI_CYCLES):
        ranks = {entry[2] for entry in env.device.refresh_log[seen:]}
        if ranks == {0, 1}:
            break
        await env.cycles(1)
    else:
        raise AssertionError("no refresh of both ranks within four tREFI")

    burst_start = env.cycle
    all_banks = [(rank, bg, ba) for rank in range(2) for bg in range(8) for ba in range(4)]

    def make():
        bank = rng.choice(all_banks)
        row = aggressors.get(bank, rng.randrange(1 << 16)) if rng.random() < 0.5 else rng.randrange(1 << 16)
        env.read(line_addr(config.encode(*bank, row, rng.randrange(128))), rid=rng.randrange(64),
                 part=rng.randrange(16))

    await keep_busy(env, 1500, make, keep=48)
    await env.drain(limit=WATCHDOG_CYCLES)
    refresh_summary(env, "ACT burst after refresh")

    acts = {}
    for command in env.device.trace:
        if command.code == CMD_ACT and command.cycle >= burst_start:
            acts.setdefault(command.cycle, set()).add(command.rank)
    both = sum(1 for ranks in acts.values() if len(ranks) == 2)
    cocotb.log.info("burst: %d cycles with ACTs, %d with ACTs on both ranks", len(acts), both)
    assert both >= 50, f"only {both} cycles carried ACTs on both ranks"
    assert env.device.mitigations, "no RFM during the burst"


# FATAL PHY ERROR


class FatalTlm(Tlm):
    """Transaction model that lets chosen writes answer OKAY or SLVERR.

    The Errors table gives no B response for a write whose handshake came before a fatal PHY error but whose B had
    not been sent, such as one held in the front end behind a full queue.
    """

    def __init__(self, log=None):
        super().__init__(log)
        self.either = set()  # write numbers

    def write_response(self, cycle, bid, bresp):
        if self.writes and self.writes[0].number in self.either and bresp in (RESP_OKAY, RESP_SLVERR):
            self.writes[0].resp = bresp
        return super().write_response(cycle, bid, bresp)


@cocotb.test()
async def test_phy_fatal_with_write_queue_full(dut):
    config = Config(timing=REFRESH_TIMING)
    env = await start(dut, config)
    env.tlm = FatalTlm(env.log)
    rng = random.Random(SEED + 600)
    lines = [rng.randrange(config.capacity) for _ in range(400)]

    # A burst before the first RD after reset is dropped without error, so some reads go first
    await env.wait([env.read(line_addr(line), rid=7) for line in lines[-4:]], limit=WATCHDOG_CYCLES)

    # phy_ready low holds every command back, so the write queue fills
    stall = env.cycle + 2
    env.phy_ready_low.update(range(stall, stall + 400))
    early = [env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(8), part=rng.randrange(4))
             for line in lines[:80]]
    for _ in range(300):
        await env.cycles(1)
        if value_of(dut.wr_part_ready) == 0 and env.pending_aw:
            break
    else:
        raise AssertionError("the write queue never filled while phy_ready was low")
    await env.cycles(20)

    # A burst where none is due is a fatal PHY error. The full queue takes no write until then, and every write
    # still waiting, at the head of the channel or behind it, is answered as one accepted after the error.
    env.device.spurious_read(env.cycle + 1, burst=rng.randrange(1 << 640))
    env.device.stop_refresh()
    fault = env.cycle + 1
    waiting = [write for write in early if write.record is None]
    for write in waiting:
        write.resp = {FATAL_WRITE_RESP}
    unanswered = [write for write in early if write.record is not None and not write.done.is_set()]
    env.tlm.either.update(write.record.number for write in unanswered)
    cocotb.log.info("%d writes accepted before the error, %d of them without B, %d waiting",
                    len(early) - len(waiting), len(unanswered), len(waiting))
    await env.cycles(30)
    assert await env.reg_read(REG_STATUS) & STATUS_PHY_FATAL, "STATUS.PHY_FATAL not set after a spurious burst"
    await env.wait(early, limit=WATCHDOG_CYCLES)

    # At least 200 more requests on several IDs and partitions, each answered as the Errors table states
    later = []
    for index in range(240):
        line = rng.choice(lines)
        part = rng.randrange(6)
        if index % 2:
            later.append(env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(6), part=part,
                                   resp={FATAL_WRITE_RESP}))
        else:
            later.append(env.read(line_addr(line), rid=rng.randrange(6), part=part, resp={RESP_SLVERR}))
        if len(env.pending_ar) + len(env.pending_aw) > 16:
            await env.cycles(1)
    await env.wait(later, limit=WATCHDOG_CYCLES)
    late_okay = [(cycle, resp) for cycle, resp in env.r_beats if cycle > fault + 8 and resp == RESP_OKAY]
    assert not late_okay, f"R beats with OKAY after the fatal error: {late_okay[:4]}"
    late_commands = [cycle for cycle in env.command_cycles if cycle > fault + 4]
    assert not late_commands, f"commands issued after the fatal error: cycles {late_commands[:8]}"

    # Core reset, bring-up and normal traffic with read-back
    await env.core_reset()
    env.tlm = Tlm(env.log)
    await env.bring_up()
    assert await env.reg_read(REG_STATUS) & (STATUS_PHY_FATAL | STATUS_INIT_DONE) == STATUS_INIT_DONE
    fresh = sorted(set(rng.randrange(config.capacity) for _ in range(64)))
    requests = []
    for line in fresh:
        requests.append(env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(8), part=rng.randrange(16)))
    await env.wait(requests, limit=WATCHDOG_CYCLES)
    await read_back(env, fresh)
