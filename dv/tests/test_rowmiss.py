import os
import random
from bisect import bisect_left, bisect_right
from collections import defaultdict

import cocotb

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
    Timing,
)
from qdc_tb.env import REG_CTRL, REG_PART_CFG0, REG_PART_COMMIT, Config, TopEnv
from qdc_tb.part_model import AcctCfg, ChargeTracer, PartCfg
from qdc_tb.tlm import STRB_ALL

SEED = int(os.environ.get("QDC_SEED", "1"))

QUIET_REFI = 65535  # no refresh inside a run of a few thousand cycles
SETTLE_CYCLES = 200  # lets the refresh owed at bring-up go before the traffic
WATCHDOG_CYCLES = 3000  # from the end of traffic until every request has completed
MAINTENANCE_LANE = 3

# A request shows to the scheduler at most 4 cycles after its handshake, and a row command is decided at most 4
# cycles before it issues.
VISIBLE_CYCLES = 4
DECISION_CYCLES = 8

# A grant lapses 48 to 64 cycles after the command that started it. A refresh or RFM stops commands to its banks at
# most 64 cycles before its own command on the maintenance lane.
GRANT_CYCLES = 48
MAINTENANCE_CYCLES = 64

REG_SCRUB_CTRL = 0x120
REG_SCRUB_INTERVAL = 0x124
REG_SCRUB_POS = 0x128
REG_PERF = 0x400
PERF_DRAM_TIME = 2
PERF_CAPPED = 4
LIMITED_NEIGHBOUR_CYCLES = 300
LIMITED_ROW_MISSES = 10  # ACTs of the limited partition's rows that show the case


def line_addr(line):
    return line << 6


# BRING-UP AND TRAFFIC


async def start(dut, config, parts=None, acct=None):
    """Bring-up with the accounting registers and the given PART_CFG words committed before CTRL.ENABLE."""
    env = TopEnv(dut, config, SEED)
    await env.start()
    await env.bring_up(enable=False)
    for addr, data in (acct or AcctCfg()).register_writes():
        await env.reg_write(addr, data)
    for part, cfg in (parts or {}).items():
        await env.reg_write(REG_PART_CFG0 + 4 * part, cfg.word())
    await env.reg_write(REG_PART_COMMIT, 1)
    await env.enable()
    await env.cycles(SETTLE_CYCLES)
    return env


class Feeder:
    """Keeps a number of requests outstanding, each made by make(index) through the mesh queues."""

    def __init__(self, env, make, depth):
        self.env = env
        self.make = make
        self.depth = depth
        self.requests = []
        self.live = []

    async def run(self, until):
        index = 0
        while self.env.cycle < until:
            self.live = [request for request in self.live if not request.done.is_set()]
            while len(self.live) < self.depth:
                request = self.make(index)
                index += 1
                self.live.append(request)
                self.requests.append(request)
            await self.env.cycles(1)


async def run_traffic(env, feeders, cycles):
    until = env.cycle + cycles
    tasks = [cocotb.start_soon(feeder.run(until)) for feeder in feeders]
    for task in tasks:
        await task


async def finish(env, limit=WATCHDOG_CYCLES):
    """Waits under an absolute watchdog until every queued and accepted request has completed."""
    start_cycle = env.cycle
    while env.pending_ar or env.pending_aw or env.presented_ar or env.presented_aw or env.tlm.outstanding():
        await env.cycles(1)
        assert env.cycle - start_cycle <= limit, (
            f"{env.tlm.outstanding()} requests outstanding and {len(env.pending_ar) + len(env.pending_aw)} not yet "
            f"accepted {limit} cycles after the traffic stopped (cycle {env.cycle})")
    env.tlm.check_drained()


async def read_back(env, lines, rid=0x7E):
    """Reads every written line once more, so the model checks each line's final contents."""
    reads = [env.read(line_addr(line), rid=rid) for line in sorted(set(lines))]
    await env.wait(reads, limit=WATCHDOG_CYCLES)


def reads_of(env, part, bank, rows, rid_base):
    """Reads of one partition to the given rows of one bank in turn, each to a column of its own."""
    config = env.config

    def make(index):
        row = rows[index % len(rows)]
        return env.read(line_addr(config.encode(*bank, row, index % 128)), rid=rid_base + index % 8, part=part)

    return make


def written(feeders):
    return [request.addr >> 6 for feeder in feeders for request in feeder.requests if request.write]


# SLOT-INTERFACE TRACE CHECKS


def covers(command, bank):
    rank, bg, ba = bank
    if command.rank != rank:
        return False
    if command.code in (CMD_PREAB, CMD_REFAB, CMD_RFMAB):
        return True
    if command.code in (CMD_PRESB, CMD_REFSB, CMD_RFMSB):
        return command.ba == ba
    return (command.bg, command.ba) == (bg, ba)


def bank_trace(env, bank, first_cycle=0):
    return [c for c in env.device.trace if c.cycle >= first_cycle and covers(c, bank)]


def unused_rows(env, bank, first_cycle=0, drained=None, rows=None):
    """Protected rows that a PRE closed before any column command reached them after their ACT.

    A row is protected for GRANT_CYCLES after its ACT at least. A PRE within MAINTENANCE_CYCLES of a refresh or RFM
    of the bank is let go, because the ports do not show when the refresh or RFM stopped column commands. So is one
    for which drained(bank, cycle) says the queues had no other way to drain.
    """
    candidates = []
    maintenance = []
    opened = None
    for command in bank_trace(env, bank, first_cycle):
        if command.lane == MAINTENANCE_LANE:
            maintenance.append(command.cycle)
            opened = None
        elif command.code == CMD_ACT:
            opened = command
        elif command.code in (CMD_RD, CMD_WR):
            opened = None
        elif command.code == CMD_PRE and opened is not None:
            if command.cycle - opened.cycle < GRANT_CYCLES and (rows is None or opened.row in rows):
                candidates.append((opened, command))
            opened = None
    problems = []
    for act, pre in candidates:
        if bisect_left(maintenance, pre.cycle) < bisect_right(maintenance, pre.cycle + MAINTENANCE_CYCLES):
            continue
        if drained is not None and drained(bank, pre.cycle):
            continue
        problems.append((act.cycle, f"row {act.row:#x} opened in cycle {act.cycle} closed in cycle {pre.cycle} "
                                    f"with no column command"))
    return problems


class RowQueue:
    """Reads accepted and not yet served, per row of one bank, from the handshakes and the trace."""

    def __init__(self, env, bank, requests):
        self.accepts = defaultdict(list)
        self.served = defaultdict(list)
        for request in requests:
            if request.write or request.record is None:
                continue
            rank, bg, ba, row, _ = env.config.decode(request.addr >> 6)
            if (rank, bg, ba) == bank:
                self.accepts[row].append(request.record.cycle)
        for command in env.device.trace:
            if command.code == CMD_RD and (command.rank, command.bg, command.ba) == bank:
                self.served[command.row].append(command.cycle)
        for cycles in list(self.accepts.values()) + list(self.served.values()):
            cycles.sort()

    def waiting(self, row, cycle):
        """At least one read of the row was visible to the scheduler and still unserved when the cycle began."""
        seen = bisect_right(self.accepts[row], cycle - DECISION_CYCLES)
        return seen > bisect_left(self.served[row], cycle)


def stolen_precharges(env, bank, queue, first_cycle=0):
    """PREs that closed a row with reads of it queued, so that a row miss of another row forced them.

    Within GRANT_CYCLES of the PRE the next ACT of the bank must open the row that forced it, never the row it
    closed. A refresh or RFM of the bank in between ends the reservation. Returns (forced PREs, problems).
    """
    forced = 0
    problems = []
    open_row = None
    closed = None
    for command in bank_trace(env, bank, first_cycle):
        if command.lane == MAINTENANCE_LANE:
            open_row = None
            closed = None
        elif command.code == CMD_ACT:
            if closed is not None and command.row == closed[1] and command.cycle - closed[0].cycle < GRANT_CYCLES:
                problems.append((closed[0].cycle, f"PRE in cycle {closed[0].cycle} closed row {closed[1]:#x} for "
                                                  f"another row's miss, and the ACT in cycle {command.cycle} opened it "
                                                  f"again"))
            closed = None
            open_row = command.row
        elif command.code == CMD_PRE:
            if open_row is not None and queue.waiting(open_row, command.cycle):
                forced += 1
                closed = (command, open_row)
            open_row = None
        elif command.ap:
            open_row = None
    return forced, problems


def log_bank_commands(env, bank, cycle, before=40, after=20):
    for command in bank_trace(env, bank, cycle - before):
        if command.cycle > cycle + after:
            break
        cocotb.log.info("bank %s: %s", bank, command)


def report(env, problems, what):
    """Fails with the first problems, after logging the commands of the first one's bank around it."""
    if not problems:
        return
    bank, (cycle, _) = problems[0]
    log_bank_commands(env, bank, cycle)
    raise AssertionError(f"{len(problems)} {what}: " + "; ".join(text for _, (_, text) in problems[:4]))


def conflict_checks(env, banks, first_cycle, least_forced, reservations=True, protections=True):
    """The reservation and protection rules on every bank, with enough forced PREs to show the case."""
    problems = []
    forced = 0
    for bank in banks:
        count, stolen = stolen_precharges(env, bank, RowQueue(env, bank, env.accepted), first_cycle)
        unused = unused_rows(env, bank, first_cycle)
        forced += count
        problems += [(bank, problem) for problem in sorted(stolen * reservations + unused * protections)]
        cocotb.log.info("bank %s: %d PREs forced by a row miss, %d reopened the closed row, %d rows closed unused",
                        bank, count, len(stolen), len(unused))
    report(env, problems, "problems")
    assert forced >= least_forced, f"only {forced} PREs forced by a row miss, so the case was hardly reached"


class WriteDrain:
    """Whether every queued write was a row miss on a protected bank, the case in which a write's PRE may close a
    protected row. Queued writes come from the handshakes and the trace, and bank states from the trace."""

    def __init__(self, env, first_cycle):
        trace = [c for c in env.device.trace if c.cycle >= first_cycle]
        wr_cycles = defaultdict(list)
        for command in trace:
            if command.code == CMD_WR:
                wr_cycles[(command.rank, command.bg, command.ba, command.row, command.col >> 4)].append(command.cycle)

        # A write counts as queued until the first WR of its line after its handshake
        self.writes = []
        for request in env.accepted:
            if request.write:
                key = env.config.decode(request.addr >> 6)
                cycles = wr_cycles[key]
                index = bisect_right(cycles, request.accept_cycle)
                served = cycles[index] if index < len(cycles) else env.cycle + 1
                self.writes.append((request.accept_cycle, served, key[:3], key[3]))

        # Bank state after each command: (open row, cycle of the ACT while no column command has followed)
        self.cycles = defaultdict(list)
        self.states = defaultdict(list)
        banks = {write[2] for write in self.writes}
        for command in trace:
            for bank in banks:
                if not covers(command, bank):
                    continue
                if command.code == CMD_ACT:
                    state = (command.row, command.cycle)
                elif command.code in (CMD_RD, CMD_WR) and not command.ap:
                    state = (command.row, None)
                else:
                    state = (None, None)
                self.cycles[bank].append(command.cycle)
                self.states[bank].append(state)

    def state(self, bank, cycle):
        index = bisect_left(self.cycles[bank], cycle)
        return self.states[bank][index - 1] if index else (None, None)

    def other_way(self, cycle):
        """A write queued in the cycle is a row hit, or goes to a bank with no protected row."""
        for accepted, served, bank, row in self.writes:
            if accepted <= cycle - VISIBLE_CYCLES and cycle < served:
                open_row, since = self.state(bank, cycle)
                if open_row == row or since is None or cycle - since >= GRANT_CYCLES:
                    return True
        return False

    def __call__(self, bank, cycle):
        return not all(self.other_way(decision) for decision in range(cycle - DECISION_CYCLES, cycle))


def charges(env, owners):
    """The charge model fed with the handshakes and the trace, each row owned by one partition."""
    tracer = ChargeTracer(lambda rank, bg, ba, row, col: owners[row])
    events = []
    for request in env.accepted:
        events.append((request.accept_cycle, 0, request))
    for command in env.device.trace:
        events.append((command.cycle, 1, command))
    for _, kind, item in sorted(events, key=lambda event: event[:2]):
        if kind == 0:
            tracer.request_accepted(item.accept_cycle, item.write, item.part, env.config.decode(item.addr >> 6))
        else:
            tracer.command(item)
    return tracer


def log_run(env, name, first_cycle):
    longest = defaultdict(int)
    for request in env.accepted:
        if not request.write and hasattr(request, "r_cycle"):
            longest[request.part] = max(longest[request.part], request.r_cycle - request.accept_cycle)
    cocotb.log.info("%s: %d requests by cycle %d (%d cycles of traffic and drain), longest read per partition %s",
                    name, len(env.accepted), env.cycle, env.cycle - first_cycle, dict(sorted(longest.items())))


# STOLEN PRE


@cocotb.test()
async def test_rowmiss_stolen_pre(dut):
    # Partition 1 reads one row and partition 2 another row of the same two banks. Partition 2 has the larger
    # weight, so it is usually ahead in the order when partition 1's PRE has issued.
    config = Config(timing=Timing(t_refi=QUIET_REFI), hit_cap=4, idle_timeout=255)
    env = await start(dut, config, {1: PartCfg(weight=1), 2: PartCfg(weight=15)})
    banks = [(0, 3, 1), (1, 6, 2)]
    first = env.cycle
    feeders = []
    for index, bank in enumerate(banks):
        feeders.append(Feeder(env, reads_of(env, 1, bank, [0x0A0], 0x10 + 8 * index), 3))
        feeders.append(Feeder(env, reads_of(env, 2, bank, [0x0B0], 0x20 + 8 * index), 5))
    await run_traffic(env, feeders, 2500)
    await finish(env)
    log_run(env, "stolen PRE", first)
    conflict_checks(env, banks, first, least_forced=20)

    # Every PRE here is forced by a row miss, so each is charged to the partition whose row the next ACT opens
    tracer = charges(env, {0x0A0: 1, 0x0B0: 2})
    expected = tracer.usage(0, env.cycle + 1)
    for part in (1, 2):
        counted = await env.reg_read(REG_PERF + 64 * part + 8 * PERF_DRAM_TIME)
        cocotb.log.info("partition %d: DRAM_TIME %d, model %d", part, counted, expected[part])
        assert counted == expected[part], f"partition {part} DRAM_TIME {counted}, model {expected[part]}"


# WRITE BATCH AGAINST A FRESHLY OPENED READ ROW


@cocotb.test()
async def test_rowmiss_write_batch_keeps_read_row(dut):
    # Partition 1 reads row misses and partition 2 writes other rows of the same banks, so write batches start
    # with write misses to banks whose row was just opened for a read. A long tRCD widens the span from a read's
    # ACT to its RD.
    config = Config(timing=Timing(t_rcd=64, t_refi=QUIET_REFI), wm_high=8, wm_low=2, min_wr_batch=2)
    env = await start(dut, config)
    rng = random.Random(SEED + 100)
    banks = [(0, 2, 0), (0, 5, 3), (1, 1, 2), (1, 6, 1)]
    read_rows = [0x300, 0x301, 0x302]
    write_rows = [0x400, 0x401]

    def read(index):
        line = config.encode(*rng.choice(banks), rng.choice(read_rows), rng.randrange(128))
        return env.read(line_addr(line), rid=index % 8, part=1)

    def write(index):
        line = config.encode(*rng.choice(banks), rng.choice(write_rows), rng.randrange(128))
        return env.write(line_addr(line), rng.randbytes(64), wid=8 + index % 8, part=2)

    first = env.cycle
    feeders = [Feeder(env, read, 8), Feeder(env, write, 3)]
    await run_traffic(env, feeders, 3000)
    await finish(env)
    log_run(env, "write batch beside read rows", first)

    # Read rows opened by an ACT that saw a WR, on any bank, up to the bank's next column command
    trace = [c for c in env.device.trace if c.cycle >= first]
    wr_cycles = [c.cycle for c in trace if c.code == CMD_WR]
    cut_in = 0
    for bank in banks:
        events = [c for c in trace if covers(c, bank)]
        for index, command in enumerate(events):
            if command.code != CMD_ACT or command.row not in read_rows:
                continue
            end = next((c.cycle for c in events[index + 1:] if c.code in (CMD_RD, CMD_WR)), env.cycle)
            cut_in += bisect_right(wr_cycles, end) > bisect_right(wr_cycles, command.cycle)
    cocotb.log.info("%d write batches reached a bank whose read row had not yet had its RD", cut_in)
    # A read's row stays protected through a write batch unless every queued write was a row miss on a protected
    # bank. A write's row loses its protection when read mode starts, so only read rows are checked.
    drained = WriteDrain(env, first)
    problems = [(bank, problem) for bank in banks for problem in unused_rows(env, bank, first, drained, read_rows)]
    report(env, problems, "read rows closed unused")
    await read_back(env, written(feeders))


# HANG CASES


@cocotb.test()
async def test_rowmiss_fill_withdrawn(dut):
    # Partition 3 writes a line in part and then in full a random few cycles later, so the partial write's fill
    # can be withdrawn after its PRE. Device 3 is stuck, so every scrub read is corrected and its write-back needs
    # a fill as well, which a full host write of the line sent a random time after the scrub RD withdraws. Host
    # reads of other rows of the same banks make the fills row misses. The ports do not show whether a withdrawal
    # fell between a PRE and its ACT, so the traffic repeats the race many times.
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    env = await start(dut, config)
    rng = random.Random(SEED + 200)
    env.device.corrupt(3, "stuck", 0x5)
    scrub_row = 0x40
    await env.reg_write(REG_SCRUB_INTERVAL, 0)
    await env.reg_write(REG_SCRUB_POS, config.encode(0, 0, 0, scrub_row, 0))
    await env.reg_write(REG_SCRUB_CTRL, 1)
    first = env.cycle
    until = first + 4000

    def host_read(index):
        line = config.encode(0, rng.randrange(8), 0, rng.choice([0x41, 0x42]), rng.randrange(128))
        return env.read(line_addr(line), rid=index % 8, part=1)

    pairs = []

    async def partial_then_full():
        while env.cycle < until:
            line = config.encode(0, rng.randrange(8), 0, 0x43, rng.randrange(128))
            partial = env.write(line_addr(line), rng.randbytes(64), strb=rng.randrange(1, STRB_ALL), wid=0x20, part=3)
            await env.cycles(rng.randrange(2, 30))
            full = env.write(line_addr(line), rng.randbytes(64), wid=0x21, part=3)
            pairs.append(line)
            await env.wait([partial, full], limit=WATCHDOG_CYCLES)

    async def overwrite_scrubbed():
        scanned = 0
        due = []
        scrubbed = set()
        while env.cycle < until:
            for command in env.device.trace[scanned:]:
                key = (command.rank, command.ba, command.row)
                if command.code == CMD_RD and key == (0, 0, scrub_row):
                    line = config.encode(0, command.bg, 0, scrub_row, command.col >> 4)
                    if line not in scrubbed:
                        scrubbed.add(line)
                        due.append((env.cycle + rng.randrange(4, 40), line))
            scanned = len(env.device.trace)
            for entry in [entry for entry in due if entry[0] <= env.cycle]:
                due.remove(entry)
                env.write(line_addr(entry[1]), rng.randbytes(64), wid=0x30, part=2)
            await env.cycles(1)
        return scrubbed

    tasks = [cocotb.start_soon(overwrite_scrubbed()), cocotb.start_soon(partial_then_full())]
    await run_traffic(env, [Feeder(env, host_read, 2)], until - env.cycle)
    scrubbed = await tasks[0]
    await tasks[1]
    await env.reg_write(REG_SCRUB_CTRL, 0)
    await finish(env)
    log_run(env, "fill withdrawn", first)

    # A scrubbed line with one RD had its fill withdrawn or its write-back merged into the host write
    rds = defaultdict(int)
    for command in env.device.trace:
        if command.cycle >= first and command.code == CMD_RD and (command.rank, command.ba, command.row) == (
                0, 0, scrub_row):
            rds[(command.bg, command.col)] += 1
    lone = sum(1 for count in rds.values() if count == 1)
    fills = {(c.bg, c.col >> 4) for c in env.device.trace if c.cycle >= first and c.code == CMD_RD and c.row == 0x43}
    unfilled = sum(1 for line in pairs if config.decode(line)[1::3] not in fills)
    cocotb.log.info("%d lines scrubbed, %d of them with no fill RD, %d of %d partial writes with no fill RD",
                    len(scrubbed), lone, unfilled, len(pairs))
    assert len(scrubbed) >= 20, f"only {len(scrubbed)} scrub reads beside the host traffic"
    await read_back(env, [request.addr >> 6 for request in env.accepted if request.write])


@cocotb.test()
async def test_rowmiss_enable_cleared(dut):
    # Row conflicts of two partitions in two banks, with CTRL.ENABLE cleared at random points. Everything accepted
    # must complete with ENABLE clear. Where each clear falls against a PRE and its ACT is not visible at the ports.
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    env = await start(dut, config)
    rng = random.Random(SEED + 300)
    banks = [(0, 1, 1), (1, 4, 0)]

    def mixed(part, rows):
        def make(index):
            line = config.encode(*rng.choice(banks), rng.choice(rows), rng.randrange(128))
            if rng.random() < 0.3:
                return env.write(line_addr(line), rng.randbytes(64), wid=16 * part + index % 8, part=part)
            return env.read(line_addr(line), rid=16 * part + index % 8, part=part)

        return make

    first = env.cycle
    feeders = [Feeder(env, mixed(1, [0x10, 0x11]), 4), Feeder(env, mixed(2, [0x20, 0x21]), 4)]
    for _ in range(8):
        await run_traffic(env, feeders, rng.randrange(60, 200))
        result = await env.apb_access(REG_CTRL, True, config.ctrl & ~1)
        assert result[0] == 0, "CTRL write clearing ENABLE got PSLVERR"
        env.axi_may_accept = False
        cleared = env.cycle
        while env.tlm.outstanding():
            await env.cycles(1)
            assert env.cycle - cleared <= WATCHDOG_CYCLES, (
                f"{env.tlm.outstanding()} accepted requests not complete {WATCHDOG_CYCLES} cycles after ENABLE was "
                f"cleared in cycle {cleared}")
        cocotb.log.info("ENABLE cleared in cycle %d, every accepted request complete by cycle %d", cleared, env.cycle)
        env.axi_may_accept = True
        await env.apb_access(REG_CTRL, True, config.ctrl)
    await finish(env)
    log_run(env, "ENABLE cleared", first)
    await read_back(env, written(feeders))


async def two_row_conflicts(env, banks, cycles):
    """Partition 1 reads one row and partition 2 another row of each bank, so every switch is a forced PRE."""
    feeders = []
    for index, bank in enumerate(banks):
        feeders.append(Feeder(env, reads_of(env, 1, bank, [0x50 + index], 0x10 + 8 * index), 3))
        feeders.append(Feeder(env, reads_of(env, 2, bank, [0x58 + index], 0x20 + 8 * index), 5))
    await run_traffic(env, feeders, cycles)
    await finish(env)


async def limited_reserver(dut, reserver, acct, name, least_forced):
    """Partition 1 under a ceiling or ACT limit beside partition 2 in two banks, with HIT_CAP 4 so that partition 1's
    row misses get their PREs while partition 2 streams hits. Neither the cap nor the ACT limit ends a grant, so
    every reservation and protection rule is checked, and partition 1 must have opened its rows often enough to show
    the case."""
    config = Config(timing=Timing(t_refi=QUIET_REFI), hit_cap=4, idle_timeout=255)
    env = await start(dut, config, {1: reserver, 2: PartCfg(weight=1)}, acct)
    banks = [(0, 6, 2), (1, 0, 3)]
    first = env.cycle
    await two_row_conflicts(env, banks, 3 * acct.window_len)
    log_run(env, name, first)
    conflict_checks(env, banks, first, least_forced=least_forced)
    opened = sum(1 for index, bank in enumerate(banks) for command in bank_trace(env, bank, first)
                 if command.code == CMD_ACT and command.row == 0x50 + index)
    cocotb.log.info("partition 1 opened its rows %d times", opened)
    assert opened >= LIMITED_ROW_MISSES, f"partition 1 opened its rows only {opened} times"

    # A bank left to partition 1 until its cap or ACT limit ends would hold partition 2's reads for hundreds of
    # cycles. Unhindered, they wait for partition 1's hits, one PRE and one ACT.
    longest = max(r.r_cycle - r.accept_cycle for r in env.accepted if r.part == 2)
    assert longest <= LIMITED_NEIGHBOUR_CYCLES, f"a read of partition 2 waited {longest} cycles beside partition 1"
    return env


@cocotb.test()
async def test_rowmiss_capped_reserver(dut):
    # A 5% ceiling is reached early in each 1,000-cycle window, often between a PRE of partition 1 and its ACT.
    acct = AcctCfg(window_len=1000)
    env = await limited_reserver(dut, PartCfg(weight=4, ceil_pct=5), acct, "capped reserver", 10)
    capped = await env.reg_read(REG_PERF + 64 + 8 * PERF_CAPPED)
    cocotb.log.info("partition 1 capped for %d cycles", capped)
    assert capped > acct.window_len, f"partition 1 was capped for only {capped} cycles"


@cocotb.test()
async def test_rowmiss_act_limited_reserver(dut):
    # One ACT per 48-cycle ACT window over two banks, so partition 1 is ACT-limited most of the time. Its PRE goes
    # only while it has an ACT left and its row miss then completes, so few of its PREs meet queued reads of partition
    # 2's row, and its ACTs show the case instead.
    acct = AcctCfg(window_len=1000, act_window=48)
    await limited_reserver(dut, PartCfg(weight=4, act_limit=1), acct, "ACT-limited reserver", 0)


async def forced_write_storm(dut, beside_stream):
    """Partition 1 reads row misses in one bank, and partition 2 storms three lines of another row of the same bank
    with partial and full writes and reads, so forced write mode comes while the bank's open row waits for a read's
    RD. Short phy_ready drops leave picked WRs unsent, as in the forced write mode test. The ports do not show when
    forced write mode is on."""
    config = Config(timing=Timing(t_refi=QUIET_REFI))
    env = await start(dut, config)
    rng = random.Random(SEED + 500 + beside_stream)
    bank = (0, 4, 2)
    storm = [config.encode(*bank, 0x90, col) for col in (3, 4, 5)]

    def storm_request(index):
        line = rng.choice(storm)
        if rng.random() < 0.6:
            strb = rng.randrange(1, STRB_ALL) if rng.random() < 0.6 else STRB_ALL
            return env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=0x20 + index % 4, part=2)
        return env.read(line_addr(line), rid=0x28 + index % 4, part=2)

    def other_banks(index):
        line = config.encode(1, rng.randrange(8), rng.randrange(4), rng.randrange(4), rng.randrange(128))
        return env.write(line_addr(line), rng.randbytes(64), wid=0x30 + index % 4, part=3)

    first = env.cycle
    env.phy_ready_low.update(c for c in range(first, first + 3000) if rng.random() < 0.05)
    feeders = [Feeder(env, reads_of(env, 1, bank, [0x80, 0x81], 0x10), 3), Feeder(env, storm_request, 6)]
    if beside_stream:
        feeders.append(Feeder(env, other_banks, 4))
    await run_traffic(env, feeders, 3000)
    await finish(env)
    log_run(env, "forced write mode on a read row", first)
    await read_back(env, written(feeders))


@cocotb.test()
async def test_rowmiss_forced_write_on_read_row(dut):
    # Every queued write is to the bank whose open row waits for a read's RD
    await forced_write_storm(dut, beside_stream=False)


@cocotb.test()
async def test_rowmiss_forced_write_beside_write_stream(dut):
    # Partition 3 streams writes to the other rank, so some other write can always drain while the forcing write
    # waits behind the read's row
    await forced_write_storm(dut, beside_stream=True)


@cocotb.test()
async def test_rowmiss_refresh_on_reserved_bank(dut):
    # Same-bank refresh every 200 cycles with a postponement budget of one, beside row conflicts of two partitions
    # in one bank set. The device model checks the refresh deadline and the block before a refresh.
    timing = Timing(t_refi=1606, t_rfc=200, t_rfcsb=100, postpone_max=1)
    config = Config(timing=timing, ref_same_bank=True, hit_cap=4)
    env = await start(dut, config)
    banks = [(0, 2, 1), (0, 7, 1)]
    first = env.cycle
    await two_row_conflicts(env, banks, 3000)
    log_run(env, "refresh on a reserved bank", first)
    refreshes = env.device.set_refreshes(0, 1)
    cocotb.log.info("%d refreshes of the bank set", refreshes)
    assert refreshes >= 10, f"only {refreshes} refreshes of the bank set"
    conflict_checks(env, banks, first, least_forced=20)


@cocotb.test()
async def test_rowmiss_rfm_on_reserved_bank(dut):
    # RH_THRESHOLD 2 turns a bank RFM-pending at the second ACT of a row, often between a PRE and its ACT. With
    # tRCD 48 the RD of a row whose ACT made the bank pending falls after the sixth cycle, so it waits for the RFM.
    # Both banks are in one bank set, so each RFMsb mitigates both.
    config = Config(timing=Timing(t_refi=QUIET_REFI, t_rcd=48, rh_threshold=2), hit_cap=4)
    env = await start(dut, config)
    banks = [(1, 3, 2), (1, 5, 2)]
    first = env.cycle
    await two_row_conflicts(env, banks, 2500)
    log_run(env, "RFM on a reserved bank", first)
    mitigations = len([m for m in env.device.mitigations if m[2] == 1])
    cocotb.log.info("%d RFMs of rank 1", mitigations)
    assert mitigations >= 10, f"only {mitigations} RFMs under the row conflicts"
    conflict_checks(env, banks, first, least_forced=20)


@cocotb.test()
async def test_rowmiss_urgent_wants_reserved_bank(dut):
    # Partition 2 has a floor it never reaches, so it is urgent whenever it waits. Its row shares the bank with
    # partition 1's row, and HIT_CAP 4 lets partition 1's row misses in.
    config = Config(timing=Timing(t_refi=QUIET_REFI), hit_cap=4, idle_timeout=255)
    env = await start(dut, config, {1: PartCfg(weight=15), 2: PartCfg(weight=1, floor_pct=100)})
    banks = [(0, 5, 0), (1, 2, 2)]
    first = env.cycle
    feeders = []
    for index, bank in enumerate(banks):
        feeders.append(Feeder(env, reads_of(env, 1, bank, [0x0C0], 0x10 + 8 * index), 3))
        feeders.append(Feeder(env, reads_of(env, 2, bank, [0x0D0], 0x20 + 8 * index), 5))
    await run_traffic(env, feeders, 2500)
    await finish(env)
    log_run(env, "urgent partition on a reserved bank", first)
    conflict_checks(env, banks, first, least_forced=20)


@cocotb.test()
async def test_rowmiss_hit_cap_meets_kept_row(dut):
    # HIT_CAP 1 with phy_ready low in a quarter of the cycles. A column command picked but dropped counts in the
    # streak, so the cap is often reached before the first column command of a row just opened for a request.
    config = Config(timing=Timing(t_refi=QUIET_REFI), hit_cap=1, idle_timeout=255)
    env = await start(dut, config)
    rng = random.Random(SEED + 900)
    banks = [(0, 7, 3), (1, 1, 1)]
    first = env.cycle
    env.phy_ready_low.update(c for c in range(first, first + 3000) if rng.random() < 0.25)
    feeders = []
    for index, bank in enumerate(banks):
        feeders.append(Feeder(env, reads_of(env, 1, bank, [0x0E0], 0x10 + 8 * index), 4))
        feeders.append(Feeder(env, reads_of(env, 2, bank, [0x0F0], 0x20 + 8 * index), 4))
    await run_traffic(env, feeders, 2500)
    await finish(env)
    log_run(env, "HIT_CAP meets a kept row", first)

    # A PRE may close a protected row once the bank's streak has reached HIT_CAP, and a dropped pick counts, so only
    # the reservation is checked
    conflict_checks(env, banks, first, least_forced=20, protections=False)


# DIRECTED GRANT CASES
# A tRCD of 240 clocks (30 cycles) keeps a read's RD back long enough for the testbench to act between its ACT and
# its RD.

LONG_RCD = 240
DIRECTED_CASES = 3


async def command_seen(env, bank, first_cycle, match, limit, what):
    """The first command to the bank from first_cycle on that match() accepts, under a cycle watchdog."""
    for _ in range(limit):
        found = [c for c in bank_trace(env, bank, first_cycle) if match(c)]
        if found:
            return found[0]
        await env.cycles(1)
    raise AssertionError(f"{what} not seen within {limit} cycles (cycle {env.cycle})")


def closed_before_rd(env, bank, act):
    """The row opened by act was precharged before any column command, within the protection's 48 cycles."""
    after = [c for c in bank_trace(env, bank, act.cycle) if c.clock > act.clock]
    return bool(after) and after[0].code == CMD_PRE and after[0].cycle - act.cycle < GRANT_CYCLES


@cocotb.test()
async def test_rowmiss_locked_write_closes_read_row(dut):
    # A full write's WR is dropped by phy_ready low, and a read of another row of the bank then turns the scheduler
    # to reads, so the write stays locked with its WR unsent. The read's PRE and ACT go, and a partial write of the
    # same line with a read behind it forces write mode. The locked write's PRE may then close the read's row.
    config = Config(timing=Timing(t_refi=QUIET_REFI, t_rcd=LONG_RCD), idle_timeout=255)
    env = await start(dut, config)
    rng = random.Random(SEED + 1100)
    bank = (0, 6, 1)
    first = env.cycle
    closed = 0
    for index in range(DIRECTED_CASES):
        write_row = 0x30 + 2 * index
        read_row = write_row + 1
        line = config.encode(*bank, write_row, 7)
        mark = env.cycle
        locked = env.write(line_addr(line), rng.randbytes(64), wid=0x10)
        act = await command_seen(env, bank, mark, lambda c: c.code == CMD_ACT and c.row == write_row, 400,
                                 "ACT of the full write")

        # phy_ready stays low from before the WR can go until the read has turned the scheduler
        env.phy_ready_low.update(range(env.cycle, act.cycle + 60))
        while env.cycle < act.cycle + 45:
            await env.cycles(1)
        read = env.read(line_addr(config.encode(*bank, read_row, 9)), rid=0x11)
        read_act = await command_seen(env, bank, act.cycle, lambda c: c.code == CMD_ACT and c.row == read_row, 400,
                                      "ACT of the read")
        unsent = not [c for c in bank_trace(env, bank, act.cycle) if c.code == CMD_WR]

        partial = env.write(line_addr(line), rng.randbytes(64), strb=rng.randrange(1, STRB_ALL), wid=0x12)
        while not hasattr(partial, "accept_cycle"):
            await env.cycles(1)
        dependent = env.read(line_addr(line), rid=0x13)
        await env.wait([locked, read, partial, dependent], limit=WATCHDOG_CYCLES)
        kept = not closed_before_rd(env, bank, read_act)
        closed += unsent and not kept
        cocotb.log.info("case %d: full write's WR %s at the read's ACT, read row %s", index,
                        "unsent" if unsent else "sent", "kept" if kept else "closed before its RD")
    await finish(env)
    log_run(env, "locked write closes a read row", first)
    assert closed == DIRECTED_CASES, f"only {closed} of {DIRECTED_CASES} read rows closed under forced write mode"


@cocotb.test()
async def test_rowmiss_writes_all_on_protected_bank(dut):
    # WM_HIGH 2 and WM_LOW 1. A read of another bank gives the read phase its RD, so two writes end the phase. Both
    # go to another row of the bank that a read has just opened, so every queued write is a row miss on a protected
    # bank and a write's PRE may close the read's row without forced write mode.
    config = Config(timing=Timing(t_refi=QUIET_REFI, t_rcd=LONG_RCD), wm_high=2, wm_low=1, min_wr_batch=1,
                    idle_timeout=255)
    env = await start(dut, config)
    rng = random.Random(SEED + 1200)
    bank = (1, 5, 3)
    other = (1, 0, 0)
    first = env.cycle
    closed = 0
    written_lines = []
    for index in range(DIRECTED_CASES):
        read_row = 0x50 + 2 * index
        write_row = read_row + 1
        await env.wait([env.read(line_addr(config.encode(*other, 0x10, index)), rid=0x20)], limit=WATCHDOG_CYCLES)
        mark = env.cycle
        read = env.read(line_addr(config.encode(*bank, read_row, 4)), rid=0x21)
        read_act = await command_seen(env, bank, mark, lambda c: c.code == CMD_ACT and c.row == read_row, 400,
                                      "ACT of the read")
        lines = [config.encode(*bank, write_row, col) for col in (1, 2)]
        writes = [env.write(line_addr(line), rng.randbytes(64), wid=0x22 + col) for col, line in enumerate(lines)]
        written_lines += lines
        await env.wait([read] + writes, limit=WATCHDOG_CYCLES)

        # Both WRs go before the next case, so that its read phase starts with the other bank's RD
        for column in (0x10, 0x20):
            await command_seen(env, bank, mark, lambda c, col=column: c.code == CMD_WR and c.row == write_row
                               and c.col == col, WATCHDOG_CYCLES, "WR of a write")
        kept = not closed_before_rd(env, bank, read_act)
        closed += not kept
        cocotb.log.info("case %d: read row %s", index, "kept" if kept else "closed before its RD")
    await finish(env)
    log_run(env, "writes all on a protected bank", first)
    assert closed == DIRECTED_CASES, f"only {closed} of {DIRECTED_CASES} read rows closed by the write batch"
    await read_back(env, written_lines)


@cocotb.test()
async def test_rowmiss_reservation_lapses(dut):
    # phy_ready goes low for 80 cycles right after a read's PRE, so the reserved ACT cannot issue and no other
    # release applies. The reservation lapses 48 to 64 cycles after the PRE, which the ports do not show and the
    # scheduler checker checks. The read must still complete.
    config = Config(timing=Timing(t_refi=QUIET_REFI), idle_timeout=255)
    env = await start(dut, config)
    bank = (0, 1, 2)
    first = env.cycle
    for index in range(DIRECTED_CASES):
        old_row = 0x70 + 2 * index
        new_row = old_row + 1
        await env.wait([env.read(line_addr(config.encode(*bank, old_row, 3)), rid=0x30)], limit=WATCHDOG_CYCLES)
        mark = env.cycle
        read = env.read(line_addr(config.encode(*bank, new_row, 6)), rid=0x31)
        pre = await command_seen(env, bank, mark, lambda c: c.code == CMD_PRE, 400, "PRE of the read")
        env.phy_ready_low.update(range(env.cycle, pre.cycle + 80))
        await env.wait([read], limit=WATCHDOG_CYCLES)
        act = [c for c in bank_trace(env, bank, pre.cycle) if c.code == CMD_ACT][0]
        cocotb.log.info("case %d: PRE in cycle %d, ACT in cycle %d", index, pre.cycle, act.cycle)
        assert act.row == new_row and act.cycle - pre.cycle >= 80, f"ACT {act} came before phy_ready rose"
    await finish(env)
    log_run(env, "reservation lapses", first)
