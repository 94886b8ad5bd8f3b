import os
import random

import cocotb

from qdc_tb.env import PartitionStream
from qdc_tb.part_model import NUM_PART, AcctCfg, PartCfg
from qdc_tb.tlm import STRB_ALL
from test_partition import ROWS_PER_PART, bring_up, line_addr, random_line, run_until, saturating_reads

SEED = int(os.environ.get("QDC_SEED", "1"))

TRAFFIC_CYCLES = 3000
DRAIN_LIMIT = 4000  # cycles from the end of traffic until every request has completed
SHORT_WINDOW = AcctCfg(window_len=1000)
DROP_WINDOW = AcctCfg(window_len=600)
READER_BOUND = 300  # cycles, half a window, so a write mode held from an early cap to the window end shows


# STREAMS


def random_strobe(rng, partial_share):
    if rng.random() >= partial_share:
        return STRB_ALL
    return rng.getrandbits(64) or 1


def shared_lines(env, rng, part, count):
    """Lines in the rows of one partition that another partition's requests also use."""
    return [random_line(env, rng, part) for _ in range(count)]


def mixed_stream(env, rng, part, lines=None, read_share=0.5, partial_share=0.5, rate=1.0, reads=True, writes=True):
    """Reads and writes of one partition, on the given lines or on its own rows."""

    def make(cycle):
        if rate < 1.0 and rng.random() >= rate:
            return None
        line = rng.choice(lines) if lines else random_line(env, rng, part)
        rid = 16 * part + rng.randrange(16)
        write = writes and (not reads or rng.random() >= read_share)
        if write:
            request = env.new_request(True, line_addr(line), rid=rid, part=part, data=rng.randbytes(64),
                                      strb=random_strobe(rng, partial_share))
        else:
            request = env.new_request(False, line_addr(line), rid=rid, part=part)
        request.made_cycle = cycle
        return request

    return PartitionStream(make)


def listed_reads(env, part, lines):
    """One read of each line in turn, then nothing."""
    queue = list(lines)

    def make(cycle):
        if not queue:
            return None
        return env.new_request(False, line_addr(queue.pop(0)), rid=16 * part, part=part)

    return PartitionStream(make)


# COMPLETION


async def drain_within(env, limit):
    """Stops the streams and waits until every presented request has completed, with an absolute watchdog."""
    for stream in env.stream_map.values():
        stream.pending = None
    env.stream_map.clear()
    start = env.cycle
    while env.presented_ar or env.presented_aw or env.tlm.outstanding():
        await env.cycles(1)
        assert env.cycle - start <= limit, (
            f"{env.tlm.outstanding()} requests still outstanding {limit} cycles after traffic stopped "
            f"(cycle {env.cycle})")


async def read_back(env, part, lines, limit=DRAIN_LIMIT):
    """Reads every written line once more, so the scoreboard sees each line's final contents."""
    lines = sorted(set(lines))
    env.stream_map[part] = listed_reads(env, part, lines)
    start = env.cycle
    while env.stream_map[part].pending is not None or len(env.stream_map[part].sent) < len(lines):
        await env.cycles(1)
        assert env.cycle - start <= limit, "read-back reads not presented"
    await drain_within(env, limit)


def written_lines(streams):
    return [request.addr >> 6 for stream in streams for request in stream.sent if request.write]


def log_completion(env, name):
    reads = [request.r_cycle - request.accept_cycle for request in env.accepted if not request.write]
    writes = [request.b_cycle - request.accept_cycle for request in env.accepted if request.write]
    cocotb.log.info("%s: %d reads and %d writes completed by cycle %d, longest read %d and write %d cycles", name,
                    len(reads), len(writes), env.cycle, max(reads, default=0), max(writes, default=0))


# SCENARIOS


@cocotb.test()
async def test_progress_writes_at_lowest_virtual_time(dut):
    # Partition 0 has the smallest virtual time and only writes, while the controller stays in read mode.
    rng = random.Random(SEED + 1100)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=15, reserve=8)
    for part in (1, 2, 3):
        parts[part].reserve = 12
    env = await bring_up(dut, parts)

    env.stream_map[0] = mixed_stream(env, rng, 0, reads=False, partial_share=0.3, rate=0.02)
    for part in (1, 2, 3):
        env.stream_map[part] = saturating_reads(env, rng, part)
    writer = env.stream_map[0]
    await run_until(env, env.cycle + TRAFFIC_CYCLES)

    await drain_within(env, DRAIN_LIMIT)
    await read_back(env, 0, written_lines([writer]))
    log_completion(env, "writes beside saturating reads")


@cocotb.test()
async def test_progress_read_waits_on_far_ahead_writer(dut):
    # Partition 1 runs far ahead in virtual time, and partition 0's reads need its fills and unsent writes.
    rng = random.Random(SEED + 1200)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=15, reserve=8)
    for part in (1, 2, 3):
        parts[part].reserve = 12
    env = await bring_up(dut, parts)

    lines = shared_lines(env, rng, 1, 24)
    writer = mixed_stream(env, rng, 1, lines=lines, read_share=0.0, partial_share=0.7)
    reader = mixed_stream(env, rng, 0, lines=lines, writes=False, rate=0.05)
    saturating = saturating_reads(env, rng, 1)

    # Partition 1 first reads alone, so that its virtual time is well ahead when the shared lines start.
    env.stream_map[1] = saturating
    for part in (2, 3):
        env.stream_map[part] = saturating_reads(env, rng, part)
    await run_until(env, env.cycle + TRAFFIC_CYCLES // 3)

    def interleaved(cycle):
        source = writer if rng.random() < 0.3 else saturating
        return source.make(cycle)

    env.stream_map[1] = PartitionStream(interleaved)
    env.stream_map[0] = reader
    await run_until(env, env.cycle + 2 * TRAFFIC_CYCLES // 3)

    await drain_within(env, DRAIN_LIMIT)
    await read_back(env, 0, lines)
    log_completion(env, "reads waiting on a far-ahead writer")


@cocotb.test()
async def test_progress_weights_15_and_1_mixed(dut):
    rng = random.Random(SEED + 1300)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=15, reserve=12)
    parts[1] = PartCfg(weight=1, reserve=12)
    env = await bring_up(dut, parts)

    shared = shared_lines(env, rng, 0, 16) + shared_lines(env, rng, 1, 16)
    own = {part: [random_line(env, rng, part) for _ in range(48)] for part in (0, 1)}
    for part in (0, 1):
        env.stream_map[part] = mixed_stream(env, rng, part, lines=own[part] + shared, read_share=0.6,
                                            partial_share=0.5)
    streams = list(env.stream_map.values())
    await run_until(env, env.cycle + TRAFFIC_CYCLES)

    await drain_within(env, DRAIN_LIMIT)
    await read_back(env, 0, written_lines(streams))
    log_completion(env, "weights 15 and 1")


@cocotb.test()
async def test_progress_read_waits_on_capped_writer(dut):
    # Partition 1 reaches its ceiling early in each window while partition 0 reads the lines it writes.
    rng = random.Random(SEED + 1400)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=4, reserve=8)
    parts[1] = PartCfg(weight=1, ceil_pct=10, reserve=8)
    parts[2] = PartCfg(reserve=12)
    env = await bring_up(dut, parts, SHORT_WINDOW)

    lines = shared_lines(env, rng, 1, 24)
    env.stream_map[1] = mixed_stream(env, rng, 1, lines=lines + [random_line(env, rng, 1) for _ in range(64)],
                                     read_share=0.5, partial_share=0.7)
    env.stream_map[0] = mixed_stream(env, rng, 0, lines=lines, writes=False, rate=0.05)
    env.stream_map[2] = saturating_reads(env, rng, 2)
    writer = env.stream_map[1]
    await run_until(env, env.cycle + TRAFFIC_CYCLES)

    # A read behind a capped writer may wait until the window ends, so the watchdog allows two windows.
    await drain_within(env, DRAIN_LIMIT + 2 * SHORT_WINDOW.window_len)
    await read_back(env, 0, written_lines([writer]))
    log_completion(env, "reads waiting on a capped writer")


@cocotb.test()
async def test_progress_dropped_write_pick_then_capped(dut):
    # WR picks of partition 1 are dropped by phy_ready low around the cycles in which it reaches its ceiling. A
    # locked write entry left behind must not hold write mode, so partition 2's reads keep flowing to the window end.
    rng = random.Random(SEED + 1500)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[1] = PartCfg(weight=1, ceil_pct=5, reserve=6)
    parts[2] = PartCfg(weight=1, reserve=8)
    env = await bring_up(dut, parts, DROP_WINDOW)

    lines = shared_lines(env, rng, 1, 6)
    env.stream_map[1] = mixed_stream(env, rng, 1, lines=lines, read_share=0.3, partial_share=0.5)
    env.stream_map[2] = mixed_stream(env, rng, 2, writes=False, rate=0.1)
    start = env.cycle + 50
    env.phy_ready_low.update(cycle for cycle in range(start, start + TRAFFIC_CYCLES) if rng.random() < 0.2)
    await run_until(env, start + TRAFFIC_CYCLES)

    await drain_within(env, DRAIN_LIMIT + 2 * DROP_WINDOW.window_len)
    await read_back(env, 1, lines)
    log_completion(env, "dropped WR picks of a capped partition")
    reader = [request.r_cycle - request.accept_cycle for request in env.accepted
              if request.part == 2 and not request.write]
    cocotb.log.info("partition 2: %d reads, longest %d cycles", len(reader), max(reader))
    assert max(reader) <= READER_BOUND, f"a read of partition 2 waited {max(reader)} cycles beside a capped writer"
