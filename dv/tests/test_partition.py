import math
import os
import random
from collections import defaultdict

import cocotb
from cocotb.triggers import RisingEdge

from qdc_tb.device_model import (
    CMD_ACT,
    CMD_PRE,
    CMD_PREAB,
    CMD_PRESB,
    CMD_RD,
    CMD_REFAB,
    CMD_REFSB,
    CMD_RFMAB,
    CMD_RFMSB,
    CMD_WR,
    NUM_BA,
    NUM_BG,
    Timing,
)
from qdc_tb.env import REG_CTRL, REG_INT_ENABLE, REG_STATUS, STATUS_INIT_DONE, Config, PartitionStream, TopEnv, \
    value_of
from qdc_tb.obs_model import DRAM_TIME, read_counter
from qdc_tb.part_model import (
    COLUMN_COST,
    ACT_OVERSHOOT,
    NUM_PART,
    REG_PART_CFG0,
    REG_PART_COMMIT,
    SLOTS,
    AcctCfg,
    ChargeTracer,
    PartCfg,
    ceiling_clocks,
    floor_clocks,
    ideal_shares,
    shared_pool,
)

SEED = int(os.environ.get("QDC_SEED", "1"))
RESULTS = os.environ.get("QDC_RESULTS")

CTRL_ENABLE = 1 << 0
CTRL_AUTO_PRECHARGE = 1 << 1
CTRL_REF_SAME_BANK = 1 << 2
ROWS_PER_PART = 1 << 12  # partition p owns rows p * 4096 to p * 4096 + 4095 of every bank
FAIRNESS_SPAN = 20000  # cycles over which weighted shares must hold
FAIRNESS_TOLERANCE = 0.05  # of each share
ISOLATION_FACTOR = 3


def owner(rank, bg, ba, row, col):
    return row // ROWS_PER_PART


def line_addr(line):
    return line << 6


def record_band(name, value, target, tolerance):
    verdict = "PASS" if abs(value - target) <= tolerance else "MISS"
    text = f"{name} {value:.3f} target {target:.3f} +/- {tolerance:.3f} {verdict}"
    cocotb.log.info("RESULT %s", text)
    if RESULTS:
        with open(RESULTS, "a") as handle:
            handle.write(text + "\n")
    return verdict == "PASS"


def record_bound(name, value, bound, asserted=True):
    verdict = "PASS" if value <= bound else "MISS"
    note = "" if asserted else " (reported)"
    text = f"{name} {value:.1f} bound {bound:.1f} {verdict}{note}"
    cocotb.log.info("RESULT %s", text)
    if RESULTS:
        with open(RESULTS, "a") as handle:
            handle.write(text + "\n")
    return verdict == "PASS"


# BRING-UP


async def bring_up(dut, parts=None, acct=None, config=None, same_bank=False, seed=SEED, env=None):
    """Bring-up with the accounting registers and every PART_CFG written and committed before CTRL.ENABLE.

    Given a drained env, the controller is reset and brought up again with that env's configuration.
    """
    fresh = env is None
    env = env or TopEnv(dut, config or Config(), seed)
    env.acct = acct or AcctCfg()
    env.parts = parts or [PartCfg() for _ in range(NUM_PART)]
    if fresh:
        await env.start()
    else:
        await env.core_reset()
        # The model keeps its lines because the DRAM keeps its data. The charge model replays every handshake and
        # command from an idle controller, so both lists restart here.
        env.accepted.clear()
        env.device.trace.clear()
    for addr, data in env.config.register_writes() + env.acct.register_writes():
        await env.reg_write(addr, data)
    await write_parts(env, env.parts)
    await env.reg_write(REG_INT_ENABLE, 0xF)
    env.axi_may_accept = True
    await env.reg_write(REG_CTRL, CTRL_ENABLE | int(env.config.auto_precharge) * CTRL_AUTO_PRECHARGE
                        | (CTRL_REF_SAME_BANK if same_bank else 0))
    start_cycle = env.cycle
    while not await env.reg_read(REG_STATUS) & STATUS_INIT_DONE:
        assert env.cycle - start_cycle < 4000, "STATUS.INIT_DONE not set 4000 cycles after CTRL.ENABLE"
    env.init_cycle = env.cycle
    env.last_progress = env.cycle
    if fresh:
        env.stream_map = {}
        env.use_streams(env.stream_map)
    return env


async def write_parts(env, parts):
    for part, cfg in enumerate(parts):
        await env.reg_write(REG_PART_CFG0 + 4 * part, cfg.word())
    await env.reg_write(REG_PART_COMMIT, 1)


async def commit_boundary(env, limit):
    """Polls PART_COMMIT after a commit. Returns (lo, hi): the window boundary lies in cycles lo to hi."""
    first = last_pending = env.cycle
    while True:
        before = env.cycle
        pending = await env.reg_read(REG_PART_COMMIT)
        if not pending & 1:
            return last_pending, env.cycle
        last_pending = before
        assert env.cycle - first < limit, f"PART_COMMIT still reads 1 after {limit} cycles"


async def run_until(env, cycle):
    while env.cycle < cycle:
        await env.cycles(1)


# STREAMS


def random_line(env, rng, part, bank_groups=range(8), rows=None):
    """A line of the partition's own rows: random rank, bank group, bank, row and column."""
    row = part * ROWS_PER_PART + (rng.choice(rows) if rows is not None else rng.randrange(ROWS_PER_PART))
    return env.config.encode(rng.randrange(2), rng.choice(bank_groups), rng.randrange(4), row, rng.randrange(128))


def saturating_reads(env, rng, part, **where):
    def make(cycle):
        request = env.new_request(False, line_addr(random_line(env, rng, part, **where)), rid=16 * part
                                  + rng.randrange(16), part=part)
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


def saturating_writes(env, rng, part, **where):
    def make(cycle):
        request = env.new_request(True, line_addr(random_line(env, rng, part, **where)), rid=16 * part
                                  + rng.randrange(16), part=part, data=rng.randbytes(64))
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


def saturating_mix(env, rng, part, write_share=1 / 3):
    reads = saturating_reads(env, rng, part)
    writes = saturating_writes(env, rng, part)

    def make(cycle):
        return (writes if rng.random() < write_share else reads).make(cycle)

    return PartitionStream(make)


def paced_reads(env, rng, part, rate, **where):
    """Reads made at random at the given rate per cycle; each keeps the cycle it was made in."""
    state = {"next": env.cycle}

    def make(cycle):
        if cycle < state["next"]:
            return None
        while state["next"] <= cycle:
            state["next"] += 1
            while rng.random() >= rate:
                state["next"] += 1
        request = env.new_request(False, line_addr(random_line(env, rng, part, **where)), rid=16 * part
                                  + rng.randrange(16), part=part)
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


def row_hammer(env, rng, part, bank=(0, 5, 2), rows=None):
    """Reads alternating between two rows of one bank."""
    rows = rows or (part * ROWS_PER_PART + 17, part * ROWS_PER_PART + 2049)
    turn = {"row": 0}

    def make(cycle):
        turn["row"] ^= 1
        line = env.config.encode(*bank, rows[turn["row"]], rng.randrange(128))
        request = env.new_request(False, line_addr(line), rid=16 * part + rng.randrange(16), part=part)
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


def row_conflicts(env, rng, part, bank_group=3):
    """Every read a new random row in one bank group, so every access is a row miss."""
    return saturating_reads(env, rng, part, bank_groups=[bank_group])


# DRAM TIME FROM THE TRACE


def charges(env):
    """Replays the host handshakes and the command trace through the charge model."""
    tracer = ChargeTracer(owner, env.acct)
    events = []
    for request in env.accepted:
        key = env.config.decode(request.addr >> 6)
        events.append((request.accept_cycle, 0, ("accept", request, key)))
        if not request.write and getattr(request, "r_cycle", None) is not None:
            events.append((request.r_cycle, 2, ("done", request, key)))
    for command in env.device.trace:
        events.append((command.cycle, 1, ("command", command, None)))
    events.sort(key=lambda event: (event[0], event[1]))
    for _, _, (kind, item, key) in events:
        if kind == "accept":
            tracer.request_accepted(item.accept_cycle, item.write, item.part, key)
        elif kind == "done":
            tracer.read_completed(key)
        else:
            tracer.command(item)
    return tracer


def read_latencies(requests, first=None, end=None):
    """AR handshake to R handshake, in cycles, of completed reads accepted in the span."""
    values = []
    for request in requests:
        if request.write or getattr(request, "r_cycle", None) is None:
            continue
        if first is not None and not first <= request.accept_cycle < end:
            continue
        values.append(request.r_cycle - request.accept_cycle)
    return sorted(values)


def percentile(values, fraction):
    assert values, "no completed reads to measure"
    return values[min(len(values) - 1, int(fraction * len(values)))]


def windows_from(bracket, window_len, first, end):
    """Candidate window starts: for each boundary in the bracket, the whole windows from first to end."""
    lo, hi = bracket
    for boundary in range(lo, hi + 1):
        starts = []
        start = boundary
        while start < first:
            start += window_len
        while start + window_len <= end:
            starts.append(start)
            start += window_len
        yield boundary, starts


# FAIRNESS


async def fairness(dut, conflict_part):
    rng = random.Random(SEED + 200 + conflict_part)
    weights = {0: 4, 1: 3, 2: 2, 3: 1}
    parts = [PartCfg() for _ in range(NUM_PART)]
    for part, weight in weights.items():
        parts[part].weight = weight
        parts[part].reserve = 15  # each keeps requests queued whatever the others hold
    env = await bring_up(dut, parts)
    for part in weights:
        if part == conflict_part:
            env.stream_map[part] = row_conflicts(env, rng, part)
        else:
            env.stream_map[part] = saturating_reads(env, rng, part)
    warmup = 1000
    first = env.cycle + warmup
    spans = 2
    await run_until(env, first + spans * FAIRNESS_SPAN)
    env.stream_map.clear()
    await env.drain(limit=10000)
    tracer = charges(env)
    expected = ideal_shares(weights)
    name = f"fairness_conflict_w{weights[conflict_part]}"
    passed = True
    for span in range(spans):
        start = first + span * FAIRNESS_SPAN
        usage = tracer.usage(start, start + FAIRNESS_SPAN)
        total = sum(usage[part] for part in weights)
        others = sum(clocks for part, clocks in usage.items() if part not in weights)
        assert others == 0, f"charges of partitions with no traffic: {dict(usage)}"
        for part, share in expected.items():
            passed &= record_band(f"{name}_span{span}_p{part}", usage[part] / total, share,
                                  FAIRNESS_TOLERANCE * share)
        acts = tracer.act_counts(start, start + FAIRNESS_SPAN)
        cocotb.log.info("span %d: DRAM time %s, ACTs %s, unattributed %d", span, dict(usage), dict(acts),
                        tracer.unattributed(start, start + FAIRNESS_SPAN))
        for part in weights:
            reads = [request for request in env.accepted if request.part == part
                     and start <= request.accept_cycle < start + FAIRNESS_SPAN and hasattr(request, "r_cycle")]
            held = sum(request.r_cycle - request.accept_cycle for request in reads) / FAIRNESS_SPAN
            cocotb.log.info("span %d partition %d: %d reads, %.1f entries held on average", span, part, len(reads),
                            held)
    assert passed, "a partition's share of DRAM time is off its weighted share by more than 5%"


@cocotb.test()
async def test_fairness_conflict_on_weight_4(dut):
    await fairness(dut, conflict_part=0)


@cocotb.test()
async def test_fairness_conflict_on_weight_1(dut):
    await fairness(dut, conflict_part=3)


# FAIRNESS IN ONE BANK GROUP

FAIRNESS_WARMUP = 4000
SHARE_AGREEMENT = 0.01  # counter shares against trace shares, absolute


def two_column_rows(env, rng, part, bank_groups, write_share):
    """Random rows of the partition's own bank groups on both ranks, two columns of each row in turn."""
    state = {"row": None, "left": 0}

    def make(cycle):
        if not state["left"]:
            state["row"] = (rng.randrange(2), rng.choice(bank_groups), rng.randrange(4),
                            part * ROWS_PER_PART + rng.randrange(ROWS_PER_PART))
            state["left"] = 2
        state["left"] -= 1
        line = line_addr(env.config.encode(*state["row"], rng.randrange(128)))
        rid = 16 * part + rng.randrange(16)
        if rng.random() < write_share:
            request = env.new_request(True, line, rid=rid, part=part, data=rng.randbytes(64))
        else:
            request = env.new_request(False, line, rid=rid, part=part)
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


def one_bank_group_conflicts(env, rng, part, write_share, all_misses=False, bank_group=0):
    """Rank 0, one bank group, its four banks. Each request takes one column of a row drawn from 32 random rows, or,
    with all_misses, the next row of its bank, so that no two requests of a bank share a row."""
    rows = [part * ROWS_PER_PART + row for row in rng.sample(range(ROWS_PER_PART), 32)]
    next_row = [0] * 4

    def make(cycle):
        bank = rng.randrange(4)
        if all_misses:
            row = part * ROWS_PER_PART + next_row[bank]
            next_row[bank] = (next_row[bank] + 1) % ROWS_PER_PART
        else:
            row = rng.choice(rows)
        line = line_addr(env.config.encode(0, bank_group, bank, row, rng.randrange(128)))
        rid = 16 * part + rng.randrange(16)
        if rng.random() < write_share:
            request = env.new_request(True, line, rid=rid, part=part, data=rng.randbytes(64))
        else:
            request = env.new_request(False, line, rid=rid, part=part)
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


async def dram_time_counters(env, parts):
    """DRAM_TIME of each partition, with the cycle in which its low half was read."""
    values = {}
    for part in parts:
        cycle = env.cycle
        value, _ = await read_counter(env, part, DRAM_TIME)
        values[part] = (cycle, value)
    return values


async def shares_over_span(dut, name, weights, make_streams, seed_offset, env=None):
    """Saturating partitions with RESERVE 15 each, shares of DRAM time over one span after warm-up.

    Returns the verdict and the env, which a later call can take to run again after a core reset.
    """
    rng = random.Random(SEED + 900 + seed_offset)
    parts = [PartCfg() for _ in range(NUM_PART)]
    for part, weight in weights.items():
        parts[part].weight = weight
        parts[part].reserve = 15
    env = await bring_up(dut, parts, config=Config(timing=Timing(postpone_max=1)), env=env)
    for part, stream in make_streams(env, rng).items():
        env.stream_map[part] = stream
    await run_until(env, env.cycle + FAIRNESS_WARMUP)
    start = env.cycle
    before = await dram_time_counters(env, weights)
    await run_until(env, start + FAIRNESS_SPAN)
    after = await dram_time_counters(env, weights)
    env.stream_map.clear()
    await env.drain(limit=10000)

    # DRAM time from the trace
    tracer = charges(env)
    usage = tracer.usage(start, start + FAIRNESS_SPAN)
    total = sum(usage[part] for part in weights)
    assert sum(clocks for part, clocks in usage.items() if part not in weights) == 0, \
        f"charges of partitions with no traffic: {dict(usage)}"
    bus = env.device.bursts_between(start, start + FAIRNESS_SPAN) / FAIRNESS_SPAN
    cocotb.log.info("%s: DRAM time %s, %.2f clocks a cycle, data bus %.3f busy, ACTs %s, unattributed %d", name,
                    dict(usage), total / FAIRNESS_SPAN, bus, dict(tracer.act_counts(start, start + FAIRNESS_SPAN)),
                    tracer.unattributed(start, start + FAIRNESS_SPAN))

    # The same shares from the counters
    counted = {part: after[part][1] - before[part][1] for part in weights}
    traced = {part: tracer.usage(before[part][0], after[part][0])[part] for part in weights}
    cocotb.log.info("%s: DRAM_TIME counters %s, trace over the same cycles %s", name, counted, traced)
    for part in weights:
        counter_share = counted[part] / sum(counted.values())
        trace_share = traced[part] / sum(traced.values())
        assert abs(counter_share - trace_share) <= SHARE_AGREEMENT, \
            f"partition {part}: share {counter_share:.3f} from DRAM_TIME against {trace_share:.3f} from the trace"

    passed = True
    for part, share in ideal_shares(weights).items():
        passed &= record_band(f"{name}_p{part}", usage[part] / total, share, FAIRNESS_TOLERANCE * share)
    return passed, env


OWN_BANK_GROUPS = {0: [0, 1], 1: [2, 3], 2: [4, 5], 3: [6, 7]}


def conflicts_beside_pairs(write_share, all_misses=False, conflict_part=0, bank_group=0):
    def make(env, rng):
        streams = {}
        for part in range(4):
            if part == conflict_part:
                streams[part] = one_bank_group_conflicts(env, rng, part, write_share, all_misses, bank_group)
            else:
                streams[part] = two_column_rows(env, rng, part, OWN_BANK_GROUPS[part], write_share)
        return streams

    return make


@cocotb.test()
async def test_fairness_one_bank_group_on_weight_4(dut):
    """Partition 0 confines its row conflicts to bank group 0 of rank 0, with 75% reads on every partition."""
    passed, _ = await shares_over_span(dut, "one_bank_group_w4", {0: 4, 1: 3, 2: 2, 3: 1},
                                       conflicts_beside_pairs(0.25), 0)
    assert passed, "a partition's share of DRAM time is off its weighted share by more than 5%"


@cocotb.test()
async def test_fairness_one_bank_group_misses_reads_only(dut):
    """As above with reads only, and every request of partition 0 a row miss."""
    passed, _ = await shares_over_span(dut, "one_bank_group_misses_w4", {0: 4, 1: 3, 2: 2, 3: 1},
                                       conflicts_beside_pairs(0, all_misses=True), 1)
    assert passed, "a partition's share of DRAM time is off its weighted share by more than 5%"


# Traffic seeds run back to back, each after a core reset and a new bring-up
ONE_BANK_GROUP_W1_SEEDS = (29, 3, 22)


@cocotb.test()
async def test_fairness_one_bank_group_on_weight_1(dut):
    """Partition 3 confines its row conflicts to bank group 6 of rank 0, with 75% reads on every partition."""
    env = None
    missed = []
    for traffic_seed in ONE_BANK_GROUP_W1_SEEDS:
        streams = conflicts_beside_pairs(0.25, conflict_part=3, bank_group=6)
        passed, env = await shares_over_span(dut, f"one_bank_group_w1_seed{traffic_seed}", {0: 4, 1: 3, 2: 2, 3: 1},
                                             streams, 100 + traffic_seed, env)
        if not passed:
            missed.append(traffic_seed)
    assert not missed, f"a partition's share of DRAM time is off its weighted share by more than 5% on traffic " \
        f"seeds {missed}"


@cocotb.test()
async def test_fairness_weights_6_2_2_2(dut):
    """Equal reserves and no conflicting partition: the weight-6 partition gets half of the DRAM time."""

    def make(env, rng):
        return {part: two_column_rows(env, rng, part, OWN_BANK_GROUPS[part], 0.25) for part in range(4)}

    passed, _ = await shares_over_span(dut, "weights_6_2_2_2", {0: 6, 1: 2, 2: 2, 3: 2}, make, 2)
    assert passed, "a partition's share of DRAM time is off its weighted share by more than 5%"


# ISOLATION

VICTIM_PERCENT = 10  # of peak, one read per cycle
RANK_CODES = (CMD_PREAB, CMD_REFAB, CMD_RFMAB)
SET_CODES = (CMD_PRESB, CMD_REFSB, CMD_RFMSB)
CAUSES = ("refresh or RFM of its bank", "another partition's row in its bank", "write batch",
          "data bus and queueing only")


def demand_floor_pct(percent_of_peak, acct):
    """FLOOR_PCT that covers a random reader's own charged DRAM time, a RD, an ACT and a PRE for every read."""
    return math.ceil(percent_of_peak * (COLUMN_COST + acct.act_cost + acct.pre_cost) / SLOTS)


class BankHistory:
    """Commands that touch each bank, from the slot-interface trace, for the wait of one read."""

    def __init__(self, trace):
        self.events = defaultdict(list)  # bank -> commands that open, close or refresh it
        self.writes = []
        for command in trace:
            if command.code == CMD_WR:
                self.writes.append(command.cycle)
            if command.code in RANK_CODES:
                banks = [(command.rank, bg, ba) for bg in range(NUM_BG) for ba in range(NUM_BA)]
            elif command.code in SET_CODES:
                banks = [(command.rank, bg, command.ba) for bg in range(NUM_BG)]
            else:
                banks = [(command.rank, command.bg, command.ba)]
            for bank in banks:
                self.events[bank].append(command)

    def open_row(self, bank, cycle):
        """Row open in the bank when the cycle starts, or None."""
        row = None
        for command in self.events[bank]:
            if command.cycle >= cycle:
                break
            if command.code == CMD_ACT:
                row = command.row
            elif command.code in (CMD_PRE,) + RANK_CODES + SET_CODES or (command.code in (CMD_RD, CMD_WR)
                                                                          and command.ap):
                row = None
        return row

    def causes(self, bank, row, first, last, victim_rows=None):
        """Causes of a wait, and (maintenance commands, other partitions' ACTs, WRs) counted in it.

        victim_rows, when given, holds the (bank, row) pairs of the reader, whose rows are not its own range.
        """
        def foreign_row(other):
            if victim_rows is not None:
                return other != row and (bank, other) not in victim_rows
            return other != row and owner(0, 0, 0, other, 0) != 0

        found = set()
        during = [command for command in self.events[bank] if first <= command.cycle <= last]
        maintenance = sum(1 for command in during if command.code in RANK_CODES + SET_CODES)
        if maintenance:
            found.add(CAUSES[0])
        foreign = [command.row for command in during if command.code == CMD_ACT and foreign_row(command.row)]
        opened = self.open_row(bank, first)
        if foreign or (opened is not None and foreign_row(opened)):
            found.add(CAUSES[1])
        writes = sum(1 for cycle in self.writes if first <= cycle <= last)
        if writes:
            found.add(CAUSES[2])
        return found or {CAUSES[3]}, (maintenance, len(foreign), writes)


def log_tail_causes(env, reads, bound, mode, victim_rows=None):
    """Logs what each victim read above the bound waited for, and a table of the causes."""
    history = BankHistory(env.device.trace)
    counts = defaultdict(int)
    slow = [request for request in reads if request.r_cycle - request.accept_cycle > bound]
    for request in slow:
        rank, bg, ba, row, _ = env.config.decode(request.addr >> 6)
        found, (maintenance, foreign, writes) = history.causes((rank, bg, ba), row, request.accept_cycle,
                                                               request.r_cycle, victim_rows)
        for cause in found:
            counts[cause] += 1
        cocotb.log.info("%s: read of rank %d bg %d ba %d row %#x accepted in cycle %d waited %d cycles with %d "
                        "maintenance commands, %d foreign ACTs to its bank and %d WRs: %s", mode, rank, bg, ba, row,
                        request.accept_cycle, request.r_cycle - request.accept_cycle, maintenance, foreign, writes,
                        ", ".join(sorted(found)))
    lines = [f"{'cause':<40} {'reads':>5}"] + [f"{cause:<40} {counts[cause]:>5}" for cause in CAUSES]
    cocotb.log.info("%s: causes of the %d reads above %d cycles (a read may have several)\n%s", mode, len(slow),
                    bound, "\n".join(lines))
    if RESULTS:
        with open(RESULTS, "a") as handle:
            handle.write(f"isolation_causes_{mode} {len(slow)} reads above {bound}: "
                         + ", ".join(f"{cause} {counts[cause]}" for cause in CAUSES) + "\n")


async def isolation(dut, same_bank):
    """Partition 0 reads at 10% of peak, first alone, then beside 15 saturating partitions."""
    rng = random.Random(SEED + 300 + int(same_bank))
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=4, floor_pct=demand_floor_pct(VICTIM_PERCENT, AcctCfg()), reserve=8)
    env = await bring_up(dut, parts, same_bank=same_bank)
    victim = paced_reads(env, rng, 0, VICTIM_PERCENT / 100)
    env.stream_map[0] = victim

    idle_cycles = 2000
    first = env.cycle + 200
    await run_until(env, first + idle_cycles)
    idle = read_latencies(victim.sent, first, first + idle_cycles)
    idle_mean = sum(idle) / len(idle)

    env.stream_map[1] = row_hammer(env, rng, 1)
    for part in range(2, NUM_PART):
        env.stream_map[part] = saturating_mix(env, rng, part)
    loaded_cycles = 8000
    first = env.cycle + 1000
    await run_until(env, first + loaded_cycles)
    env.stream_map.clear()
    loaded = read_latencies(victim.sent, first, first + loaded_cycles)
    tail = percentile(loaded, 0.99)
    mode = "same_bank" if same_bank else "all_bank"
    cocotb.log.info("%s refresh: FLOOR_PCT %d, idle latency mean %.1f over %d reads, p99 %d; loaded p99 %d, median "
                    "%d over %d reads, %d refresh commands", mode, parts[0].floor_pct, idle_mean, len(idle),
                    percentile(idle, 0.99), tail, percentile(loaded, 0.5), len(loaded),
                    env.device.refreshes(0) + env.device.refreshes(1))
    passed = record_bound(f"isolation_p99_{mode}", tail, ISOLATION_FACTOR * idle_mean)
    await env.drain(limit=10000)
    measured = [request for request in victim.sent if not request.write
                and first <= request.accept_cycle < first + loaded_cycles and hasattr(request, "r_cycle")]
    log_tail_causes(env, measured, percentile(loaded, 0.99), mode)
    return passed, tail, idle_mean


@cocotb.test()
async def test_isolation_same_bank_refresh(dut):
    passed, tail, idle = await isolation(dut, same_bank=True)
    assert passed, f"p99 read latency {tail} under load, more than {ISOLATION_FACTOR} x idle {idle:.1f}"


@cocotb.test()
async def test_isolation_all_bank_refresh(dut):
    passed, tail, idle = await isolation(dut, same_bank=False)
    assert passed, f"p99 read latency {tail} under load, more than {ISOLATION_FACTOR} x idle {idle:.1f}"


# ISOLATION WITH A PRIORITY READER

PACED_READS = 1500
IDLE_READS = 150
READ_INTERVAL = 10  # cycles, one line a cycle being peak
LOADED_WARMUP = 500
HAMMER_ROWS = (4000, 4001)


def every_interval_reads(env, rng, part, ids, count):
    """Uniformly random lines, one made every READ_INTERVAL cycles until count have been made."""
    state = {"next": env.cycle, "made": 0}

    def make(cycle):
        if cycle < state["next"] or state["made"] == count:
            return None
        state["next"] += READ_INTERVAL
        state["made"] += 1
        request = env.new_request(False, line_addr(rng.randrange(env.config.capacity)), rid=rng.choice(ids),
                                  part=part)
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


def uniform_mix(env, rng, part, write_share):
    def make(cycle):
        line = line_addr(rng.randrange(env.config.capacity))
        rid = 16 * part + rng.randrange(16)
        if rng.random() < write_share:
            request = env.new_request(True, line, rid=rid, part=part, data=rng.randbytes(64))
        else:
            request = env.new_request(False, line, rid=rid, part=part)
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


async def priority_reader_isolation(dut, name, same_bank, write_share):
    """Partition 0 reads every 10 cycles ahead of the other traffic, alone and then beside 15 saturating
    partitions. Every reserve is 0 and partition 0 has FLOOR_PCT 30."""
    rng = random.Random(SEED + 950 + 2 * int(same_bank) + int(write_share == 0))
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0].floor_pct = demand_floor_pct(VICTIM_PERCENT, AcctCfg())
    env = await bring_up(dut, parts, config=Config(timing=Timing(postpone_max=1)), same_bank=same_bank)
    env.stream_first = (0,)
    ids = range(4)

    idle_reader = every_interval_reads(env, rng, 0, ids, IDLE_READS)
    env.stream_map[0] = idle_reader
    while len(idle_reader.sent) < IDLE_READS:
        await env.cycles(READ_INTERVAL)
    await env.drain(limit=2000)
    idle = read_latencies(idle_reader.sent)
    idle_mean = sum(idle) / len(idle)

    for part in range(1, NUM_PART - 1):
        env.stream_map[part] = uniform_mix(env, rng, part, write_share)
    env.stream_map[NUM_PART - 1] = row_hammer(env, rng, NUM_PART - 1, bank=(1, 3, 2), rows=HAMMER_ROWS)
    await env.cycles(LOADED_WARMUP)
    reader = every_interval_reads(env, rng, 0, ids, PACED_READS)
    env.stream_map[0] = reader
    while len(reader.sent) < PACED_READS:
        await env.cycles(READ_INTERVAL)
    await env.wait(reader.sent, limit=5000)
    end = env.cycle
    for part in range(1, NUM_PART):
        del env.stream_map[part]
    await env.drain(limit=10000)

    loaded = read_latencies(reader.sent)
    assert len(loaded) == PACED_READS, f"{len(loaded)} of the reader's {PACED_READS} reads completed"
    tail = percentile(loaded, 0.99)
    bound = ISOLATION_FACTOR * idle_mean
    first = reader.sent[0].accept_cycle
    refreshes = sum(1 for command in env.device.trace if command.code in (CMD_REFAB, CMD_REFSB)
                    and first <= command.cycle < end)
    writes = sum(1 for request in env.accepted if request.write and first <= request.accept_cycle < end)
    cocotb.log.info("%s: FLOOR_PCT %d, idle mean %.1f over %d reads, loaded p50 %d, p99 %d over %d reads, %d "
                    "refreshes and %d writes taken meanwhile", name, parts[0].floor_pct, idle_mean, len(idle),
                    percentile(loaded, 0.5), tail, len(loaded), refreshes, writes)
    passed = record_bound(name, tail, bound)
    victim_rows = set()
    for request in reader.sent:
        rank, bg, ba, row, _ = env.config.decode(request.addr >> 6)
        victim_rows.add(((rank, bg, ba), row))
    log_tail_causes(env, reader.sent, tail, name, victim_rows)
    assert passed, f"p99 read latency {tail} beside 15 saturating partitions, more than {ISOLATION_FACTOR} x idle " \
        f"{idle_mean:.1f}"


@cocotb.test()
async def test_isolation_priority_reader_same_bank(dut):
    await priority_reader_isolation(dut, "priority_reader_same_bank", same_bank=True, write_share=0.3)


@cocotb.test()
async def test_isolation_priority_reader_all_bank(dut):
    await priority_reader_isolation(dut, "priority_reader_all_bank", same_bank=False, write_share=0.3)


@cocotb.test()
async def test_isolation_priority_reader_reads_only(dut):
    await priority_reader_isolation(dut, "priority_reader_reads_only", same_bank=True, write_share=0)


# FLOORS AND CEILINGS


SHORT_WINDOW = AcctCfg(window_len=2500)


async def floors_and_ceilings(dut, parts, streams, windows=2, seed_offset=0, config=None):
    rng = random.Random(SEED + 400 + seed_offset)
    env = await bring_up(dut, parts, SHORT_WINDOW, config)
    for part, make in streams.items():
        env.stream_map[part] = make(env, rng, part)
    await env.reg_write(REG_PART_COMMIT, 1)
    bracket = await commit_boundary(env, 2 * SHORT_WINDOW.window_len)
    first = bracket[1] + 1
    end = first + (windows + 1) * SHORT_WINDOW.window_len
    await run_until(env, end)
    env.stream_map.clear()
    await env.drain(limit=10000)
    return env, bracket, first, end


def log_past_limit(tracer, part, limit, first, end, window_len):
    """Logs the charges of a partition after its usage passed the limit, window by window."""
    names = {1: "ACT", 2: "RD", 3: "WR", 4: "PRE"}
    for start in range(first, end - window_len + 1, window_len):
        total = 0
        late = []
        for charge in sorted(tracer.charges, key=lambda item: item.cycle):
            if charge.part != part or not start <= charge.cycle < start + window_len or not charge.clocks:
                continue
            total += charge.clocks
            if total - charge.clocks >= limit or (total >= limit and not late):
                waiting = "/" + ",".join(map(str, charge.waiting)) if charge.waiting else ""
                late.append(f"{names.get(charge.kind, charge.kind)}@{charge.cycle}{waiting}")
        cocotb.log.info("window at %d: partition %d at %d clocks, charges from the limit on: %s", start, part,
                        total, " ".join(late))


def check_whole_windows(env, tracer, bracket, first, end, check, parts=(0, 1)):
    """Passes when, for some boundary in the bracket, check(start, usage) holds for every window."""
    failures = []
    for boundary, starts in windows_from(bracket, env.acct.window_len, first, end):
        problems = [problem for start in starts
                    if (problem := check(start, tracer.usage(start, start + env.acct.window_len)))]
        if not problems and starts:
            for start in starts:
                usage = tracer.usage(start, start + env.acct.window_len)
                cocotb.log.info("window at %d: DRAM time %s", start, {part: usage[part] for part in parts})
            return boundary, starts
        failures.append((boundary, problems[:2]))
    raise AssertionError(f"no window phase in {bracket} meets the rule: {failures[:3]}")


@cocotb.test()
async def test_floor(dut):
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0].weight = 15
    parts[3].floor_pct = 50  # well above what its weight gives it, and its reads are mostly row hits

    def hits(env, rng, part):
        return saturating_reads(env, rng, part, rows=[5])

    for part in range(4):
        parts[part].reserve = 15
    streams = {0: saturating_reads, 1: saturating_reads, 2: saturating_reads, 3: hits}
    env, bracket, first, end = await floors_and_ceilings(dut, parts, streams)
    tracer = charges(env)
    floor = floor_clocks(parts[3], env.acct)
    bound = floor - env.acct.shortfall

    def check(start, usage):
        return None if usage[3] >= bound else (start, usage[3], bound)

    check_whole_windows(env, tracer, bracket, first, end, check, parts=range(4))
    cocotb.log.info("floor %d clocks a window, less %d", floor, env.acct.shortfall)


@cocotb.test()
async def test_ceiling_beside_normal_partition(dut):
    """A capped partition saturating beside a normal one: the ceiling holds and the normal one keeps the rest."""
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=15, ceil_pct=20, reserve=20)
    parts[1] = PartCfg(weight=1, reserve=20)
    streams = {0: saturating_mix, 1: saturating_reads}
    # Auto-precharge leaves no PRE to attribute, because an idle precharge of a bank on which only the capped
    # partition waits cannot be told from a forced one at the ports.
    env, bracket, first, end = await floors_and_ceilings(dut, parts, streams, seed_offset=1,
                                                         config=Config(auto_precharge=True))
    tracer = charges(env)
    ceiling = ceiling_clocks(parts[0], env.acct)

    def check(start, usage):
        if not ceiling - env.acct.overshoot <= usage[0] <= ceiling + env.acct.overshoot:
            return (start, "capped", usage[0])
        return None

    log_past_limit(tracer, 0, ceiling, bracket[1], end, env.acct.window_len)

    # Once the capped partition stops, the normal one takes the column slots the two shared before the cap
    boundary, starts = check_whole_windows(env, tracer, bracket, first, end, check)
    columns = sorted(charge.cycle for charge in tracer.charges if charge.kind in (CMD_RD, CMD_WR) and charge.part == 1)
    both = sorted(charge.cycle for charge in tracer.charges if charge.kind in (CMD_RD, CMD_WR))
    for start in starts:
        curve = tracer.usage_curve(0, start, start + env.acct.window_len)
        cap = next(cycle for cycle, total in curve if total >= ceiling)
        before = sum(1 for cycle in both if start <= cycle < cap) / (cap - start)
        settled = cap + 50
        after = sum(1 for cycle in columns if settled <= cycle < start + env.acct.window_len) / (
            start + env.acct.window_len - settled)
        cocotb.log.info("window at %d: capped at %d, %.3f column commands a cycle before, normal partition %.3f "
                        "after", start, cap, before, after)
        assert after >= 0.8 * before, f"window at {start}: the normal partition issues {after:.3f} column " \
            f"commands a cycle beside the capped one, against {before:.3f} for both before the cap"


@cocotb.test()
async def test_reconfigure_at_ceiling(dut):
    """A commit while a partition sits at its ceiling takes effect at the next boundary, all values together."""
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=15, ceil_pct=10, reserve=20)
    parts[1] = PartCfg(reserve=20)
    rng = random.Random(SEED + 450)
    env = await bring_up(dut, parts, SHORT_WINDOW, Config(auto_precharge=True))
    env.stream_map[0] = saturating_reads(env, rng, 0)
    env.stream_map[1] = saturating_reads(env, rng, 1)
    await env.reg_write(REG_PART_COMMIT, 1)
    bracket = await commit_boundary(env, 2 * SHORT_WINDOW.window_len)
    window = env.acct.window_len

    # Wait until partition 0 is well into its cap, then stage a higher ceiling and a new weight, and commit
    await run_until(env, bracket[1] + window // 2)
    staged = [PartCfg() for _ in range(NUM_PART)]
    staged[0] = PartCfg(weight=2, ceil_pct=30, reserve=20)
    staged[1] = PartCfg(weight=6, reserve=20)
    await write_parts(env, staged)
    commit_cycle = env.cycle
    new_bracket = await commit_boundary(env, 2 * window)
    cocotb.log.info("commit at %d, PART_COMMIT cleared between %d and %d", commit_cycle, *new_bracket)
    assert new_bracket[1] - bracket[0] >= window - 40, "commit applied before the window boundary"
    assert new_bracket[0] - bracket[1] <= window + 40, "commit not applied at the next window boundary"
    await run_until(env, new_bracket[1] + 2 * window)
    env.stream_map.clear()
    await env.drain(limit=10000)
    tracer = charges(env)
    old_ceiling = ceiling_clocks(parts[0], env.acct)
    new_ceiling = ceiling_clocks(staged[0], env.acct)
    overshoot = env.acct.overshoot
    boundary_lo, boundary_hi = new_bracket
    results = []
    for boundary in range(boundary_lo, boundary_hi + 1):
        before = tracer.usage(boundary - window, boundary)
        after = tracer.usage(boundary, boundary + window)
        results.append((boundary, before[0], after[0], before[1], after[1]))
    for boundary, before, after, normal_before, normal_after in results:
        if before <= old_ceiling + overshoot and new_ceiling - overshoot <= after <= new_ceiling + overshoot:
            cocotb.log.info("boundary %d: %d clocks under the old ceiling, %d under the new", boundary, before, after)
            break
    else:
        raise AssertionError(f"usage around the boundary does not follow the two ceilings {old_ceiling} and "
                             f"{new_ceiling}: {results[:3]}")


@cocotb.test()
async def test_act_limit(dut):
    """A row-conflict partition stops taking ACTs at its limit in each ACT window, within the 12 already picked."""
    acct = AcctCfg(window_len=2560, act_window=128)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=15, act_limit=6, reserve=20)
    parts[1] = PartCfg(weight=1, reserve=20)
    rng = random.Random(SEED + 470)
    env = await bring_up(dut, parts, acct)
    env.stream_map[0] = row_conflicts(env, rng, 0)
    env.stream_map[1] = saturating_reads(env, rng, 1)
    await env.reg_write(REG_PART_COMMIT, 1)
    bracket = await commit_boundary(env, 2 * acct.window_len)
    first = bracket[1] + 1
    end = first + acct.window_len
    await run_until(env, end)
    env.stream_map.clear()
    await env.drain(limit=10000)
    tracer = charges(env)
    limit = parts[0].act_limit + ACT_OVERSHOOT
    phases = []
    for boundary, starts in windows_from(bracket, acct.act_window, first, end):
        counts = [tracer.act_counts(start, start + acct.act_window)[0] for start in starts]
        phases.append((max(counts), boundary, counts))
    most, boundary, counts = min(phases)
    cocotb.log.info("ACTs of the limited partition per ACT window (boundary %d): %s", boundary, counts)
    assert most <= limit, f"{most} ACTs in one ACT window with ACT_LIMIT {parts[0].act_limit}: {counts}"
    assert sum(count >= parts[0].act_limit for count in counts) >= len(counts) // 2, \
        f"the partition rarely reached its ACT limit, so the test shows nothing: {counts}"
    usage = tracer.usage(first, end)
    cocotb.log.info("DRAM time over the run: limited %d, normal %d", usage[0], usage[1])


# RESERVES


@cocotb.test()
async def test_reserve_raised_under_full_occupancy(dut):
    """DR-2: a commit raising a reserve while the read entries are full drives the pool negative.

    Set ready bits must keep their promise throughout (checked on every presentation), the raised partition gets
    entries up to its reserve, and no other partition's bit is set while the pool is not positive.
    """
    rng = random.Random(SEED + 500)
    env = await bring_up(dut, acct=SHORT_WINDOW)
    for part in range(1, NUM_PART):
        env.stream_map[part] = saturating_reads(env, rng, part)
    occupancy = [0] * NUM_PART
    reserves = [0] * NUM_PART
    violations = []
    monitor = cocotb.start_soon(watch_read_pool(env, occupancy, reserves, violations))
    await env.cycles(1500)
    assert sum(occupancy) >= 55, f"read entries not full before the commit: {sum(occupancy)}"

    staged = [PartCfg() for _ in range(NUM_PART)]
    staged[0].reserve = 20
    await write_parts(env, staged)
    bracket = await commit_boundary(env, 2 * env.acct.window_len)
    reserves[0] = 20
    env.stream_map[0] = saturating_reads(env, rng, 0)
    await env.cycles(3000)
    env.stream_map.clear()
    monitor.kill()
    cocotb.log.info("boundary in %s, %d ready-bit promises checked, partition 0 holds %d entries", bracket,
                    env.ready_promise_checks, occupancy[0])
    assert not violations, f"ready bits set while the pool was not positive: {violations[:4]}"
    taken = [request for request in env.accepted if request.part == 0]
    assert len(taken) >= 20, f"partition 0 had only {len(taken)} reads accepted after its reserve was raised"
    await env.drain(limit=10000)


async def watch_read_pool(env, occupancy, reserves, violations, settle=4):
    """Tracks read occupancy per partition from the AR and R handshakes, and checks the ready bits against it."""
    dut = env.dut
    h = env.handles
    quiet = defaultdict(int)
    while True:
        await RisingEdge(dut.clk)
        if value_of(h.s_axi_arvalid) and value_of(h.s_axi_arready):
            occupancy[value_of(h.s_axi_aruser)] += 1
        if value_of(h.s_axi_rvalid) and value_of(h.s_axi_rready) and value_of(h.s_axi_rlast):
            occupancy[value_of(h.s_axi_rid) // 16] -= 1  # every stream puts its partition in the ID's high bits
        pool = shared_pool(60, occupancy, reserves)
        ready = value_of(h.rd_part_ready)
        for part in range(NUM_PART):
            if occupancy[part] < reserves[part] or pool > 0:
                quiet[part] = 0
                continue
            quiet[part] += 1
            if quiet[part] > settle and (ready >> part) & 1:
                violations.append((env.cycle, part, pool, occupancy[part]))


# WRITE DRAIN


@cocotb.test()
async def test_capped_writer_does_not_hold_write_mode(dut):
    """DR-1 b: a capped writer with many entries queued leaves the reads of another partition flowing."""
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[1] = PartCfg(weight=15, ceil_pct=5, reserve=20)
    parts[0] = PartCfg(weight=1, reserve=20)
    rng = random.Random(SEED + 600)
    env = await bring_up(dut, parts, SHORT_WINDOW, Config(auto_precharge=True))
    env.stream_map[1] = saturating_writes(env, rng, 1)
    env.stream_map[0] = saturating_reads(env, rng, 0)
    await env.reg_write(REG_PART_COMMIT, 1)
    bracket = await commit_boundary(env, 2 * SHORT_WINDOW.window_len)
    first = bracket[1] + SHORT_WINDOW.window_len // 2
    end = first + SHORT_WINDOW.window_len // 3
    await run_until(env, end)
    env.stream_map.clear()
    await env.drain(limit=10000)
    tracer = charges(env)
    usage = tracer.usage(first, end)
    reads = read_latencies(env.accepted, first, end)
    share = usage[0] / max(1, usage[0] + usage[1])
    cocotb.log.info("capped writer: reader %d clocks, writer %d, reader p99 latency %d over %d reads", usage[0],
                    usage[1], percentile(reads, 0.99), len(reads))
    assert share >= 0.9, f"the reader got {share:.3f} of the DRAM time while the writer was capped"


@cocotb.test()
async def test_write_miss_precharge_beside_read_hits(dut):
    """DR-1 c: in write mode a write miss's PRE is not held by another partition's pending read hits."""
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=15)
    parts[1] = PartCfg(weight=1)
    rng = random.Random(SEED + 700)
    env = await bring_up(dut, parts)
    config = env.config
    hot_row = 0 * ROWS_PER_PART + 5
    bank = (0, 2, 1)

    def hits(cycle):
        line = config.encode(*bank, hot_row, rng.randrange(128))
        return env.new_request(False, line_addr(line), rid=rng.randrange(16), part=0)

    env.stream_map[0] = PartitionStream(hits)
    await env.cycles(300)

    # A burst of writes above WM_HIGH, one of them a miss in the hot bank
    miss_row = ROWS_PER_PART + 9
    miss = config.encode(*bank, miss_row, 7)
    lines = [random_line(env, rng, 1) for _ in range(30)] + [miss] + [random_line(env, rng, 1) for _ in range(30)]
    writes = [env.new_request(True, line_addr(line), rid=0x20, part=1, data=rng.randbytes(64)) for line in lines]
    burst = iter(writes)
    env.stream_map[1] = PartitionStream(lambda cycle: next(burst, None))
    start_cycle = env.cycle
    limit = 3000
    while not any(command.code == CMD_WR and (command.rank, command.bg, command.ba, command.row) == bank + (miss_row,)
                  for command in env.device.trace[-64:]):
        await env.cycles(1)
        assert env.cycle - start_cycle < limit, f"WR of the write miss not issued within {limit} cycles"
    cocotb.log.info("write miss sent its WR %d cycles after the burst", env.cycle - start_cycle)
    await env.wait(writes, limit=5000)
    env.stream_map.clear()
    await env.drain(limit=5000)


@cocotb.test()
async def test_floor_reads_beside_write_stream(dut):
    """DR-1 d: a steady write stream does not starve the reads of a partition with a floor."""
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=1, floor_pct=20, reserve=20)
    parts[1] = PartCfg(weight=15, reserve=20)
    rng = random.Random(SEED + 800)
    env = await bring_up(dut, parts, SHORT_WINDOW)
    reader = paced_reads(env, rng, 0, 0.10)
    env.stream_map[0] = reader
    first = env.cycle + 200
    await run_until(env, first + 2000)
    idle = read_latencies(reader.sent, first, first + 2000)
    idle_mean = sum(idle) / len(idle)

    env.stream_map[0] = saturating_reads(env, rng, 0)
    env.stream_map[1] = saturating_writes(env, rng, 1)
    await env.reg_write(REG_PART_COMMIT, 1)
    bracket = await commit_boundary(env, 2 * SHORT_WINDOW.window_len)
    first = bracket[1] + 1
    end = first + 3 * SHORT_WINDOW.window_len
    await run_until(env, end)
    env.stream_map.clear()
    await env.drain(limit=10000)
    tracer = charges(env)
    floor = floor_clocks(parts[0], env.acct)

    def check(start, usage):
        return None if usage[0] >= floor - env.acct.shortfall else (start, usage[0])

    check_whole_windows(env, tracer, bracket, first, end, check)
    reads = read_latencies(env.accepted, first, end)
    worst = reads[-1]
    cocotb.log.info("floor reader beside writes: idle mean %.1f, max %d over %d reads", idle_mean, worst, len(reads))
    # The reader keeps 60 entries' worth of reads queued, so its latency is bounded by its floor share, not by
    # the idle figure. The bound below is the time to serve a full read queue at the floor rate, doubled.
    bound = 2 * 60 * SLOTS * 3 / (parts[0].floor_pct / 100 * SLOTS)
    assert worst <= bound, f"a floor partition's read waited {worst} cycles beside a write stream, bound {bound:.0f}"
