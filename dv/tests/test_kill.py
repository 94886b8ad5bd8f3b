import os
import random

import cocotb

from qdc_tb import ecc_ref
from qdc_tb.device_model import CMD_RD, CMD_WR, NUM_BG, Timing
from qdc_tb.env import Config
from test_sched import QUIET_REFI, REFRESH_SETTLE_CYCLES, Occupancy, ReadStream, line_addr, start, wait_until

SEED = int(os.environ.get("QDC_SEED", "1"))

# Watchdogs of the tests below. A lone request completes in well under 100 cycles, and a refresh adds tRFC.
REQUEST_LIMIT = 400
RD_HOST_ENTRIES = 60  # return buffer entries, one per host read index

# LINE ROUND TRIPS


@cocotb.test()
async def test_line_round_trips(dut):
    env = await start(dut, Config())
    config = env.config
    rng = random.Random(SEED + 910)

    # One rank at a time, so neither rank's ACT can ride on the other's
    for rank in (0, 1, 0):
        line = config.encode(rank, rng.randrange(NUM_BG), rng.randrange(4), rng.randrange(1 << 12), rng.randrange(128))
        key = config.decode(line)
        data = rng.randbytes(64)
        mark = env.cycle
        await env.wait([env.write(line_addr(line), data, wid=rng.randrange(16))], limit=REQUEST_LIMIT)
        await wait_until(env, lambda: any(c.code == CMD_WR and c.cycle >= mark for c in env.device.trace),
                         REQUEST_LIMIT, f"WR of the write to rank {rank}")
        await env.cycles(40)
        assert env.device.stored_burst(key) == ecc_ref.encode_line(data), f"stored burst of rank {rank} line"

        read = env.read(line_addr(line), rid=rng.randrange(16))
        await env.wait([read], limit=REQUEST_LIMIT)
        assert read.data == data, f"read back of rank {rank} line"

        # Partial write, completed by read-modify-write
        patch = rng.randbytes(64)
        await env.wait([env.write(line_addr(line), patch, strb=0x0F0F_0000_FFFF_00F0, wid=3)], limit=REQUEST_LIMIT)
        read = env.read(line_addr(line), rid=4)
        await env.wait([read], limit=REQUEST_LIMIT)
        assert read.data == env.tlm.newest(line), f"read after the partial write of rank {rank} line"
    await env.drain(limit=REQUEST_LIMIT)


# RETURN BUFFER FULL


@cocotb.test()
async def test_return_buffer_full_release(dut):
    env = await start(dut, Config())
    rng = random.Random(SEED + 920)
    lines = rng.sample(range(env.config.capacity), RD_HOST_ENTRIES)
    for line in lines[::3]:
        env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(16))
    await env.drain(limit=REQUEST_LIMIT)

    # Every host read entry filled behind a held R channel, then released at once
    env.set_backpressure(r_ready_percent=0)
    reads = [env.read(line_addr(line), rid=rng.randrange(16)) for line in lines]
    await wait_until(env, lambda: all(read.record for read in reads), 2000, "all reads accepted")
    await env.cycles(200)
    env.set_backpressure()

    # One R beat a cycle, with slack for the return pipeline
    await env.wait(reads, limit=RD_HOST_ENTRIES + 100)
    for line, read in zip(lines, reads):
        assert read.data == env.tlm.newest(line), f"line {line:#x} read with the return buffer full"
    await env.drain(limit=REQUEST_LIMIT)


# WRITE BATCH UNDER A READ STREAM

# A batch entered at WM_HIGH may first wait for a read phase of up to WM_HIGH - WM_LOW RDs. The stream keeps reads
# ready in every bank group, so that phase lasts a few dozen cycles at most.
BATCH_START_LIMIT = 300


@cocotb.test()
async def test_write_batch_under_read_stream(dut):
    wm_high, wm_low, min_batch = 20, 8, 4
    config = Config(
        timing=Timing(t_refi=QUIET_REFI), wm_high=wm_high, wm_low=wm_low, min_wr_batch=min_batch, idle_timeout=255
    )
    env = await start(dut, config)
    await env.cycles(REFRESH_SETTLE_CYCLES)
    rng = random.Random(SEED + 900)

    # Reads of partition 0 sweep columns 0 to 63 and writes of partition 1 columns 64 to 127 of the same rows
    read_lines = [config.encode(0, bg, ba, 0x5, col) for col in range(64) for ba in (0, 1) for bg in range(NUM_BG)]
    write_lines = [config.encode(0, bg, ba, 0x5, col)
                   for col in range(64, 128) for ba in (0, 1) for bg in range(NUM_BG)]
    stream = ReadStream(env, read_lines, part=0, depth=8)
    stream_task = cocotb.start_soon(stream.run())
    await wait_until(env, lambda: sum(1 for c in env.device.trace if c.code == CMD_RD) >= 32, 2000,
                     "read stream under way")

    # Writes beyond WM_HIGH, all row hits, while reads keep waiting
    first_cycle = env.cycle
    writes = [env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(16), part=1)
              for line in rng.sample(write_lines, wm_high + 6)]
    await wait_until(env, lambda: all(hasattr(write, "accept_cycle") for write in writes), 2000, "writes accepted")
    at_high = sorted(write.accept_cycle for write in writes)[wm_high - 1]

    def wrs():
        return [c for c in env.device.trace if c.cycle >= first_cycle and c.code == CMD_WR]

    await wait_until(env, lambda: wrs(), at_high + BATCH_START_LIMIT - env.cycle,
                     f"first WR after {wm_high} writes were accepted in cycle {at_high}, with reads streaming")
    first_wr = wrs()[0]
    rds_before = [c for c in env.device.trace if first_cycle <= c.cycle < first_wr.cycle and c.code == CMD_RD]
    cocotb.log.info("write batch began in cycle %d, %d cycles after WM_HIGH, %d RDs in between", first_wr.cycle,
                    first_wr.cycle - at_high, len(rds_before))
    waiting = Occupancy(env, writes, stream.requests, 0).reads_waiting_at_least(first_wr.cycle)
    assert waiting > 0, f"no read was waiting at the first WR in cycle {first_wr.cycle}, so WM_HIGH was not tested"

    stream.running = False
    await stream_task
    await env.wait(writes, limit=3000)
    await env.drain(limit=3000)
