import os
import random

import cocotb

from qdc_tb.device_model import CMD_RD, CMD_WR, NUM_BG, Timing
from qdc_tb.env import Config
from test_sched import QUIET_REFI, REFRESH_SETTLE_CYCLES, Occupancy, ReadStream, line_addr, start, wait_until

SEED = int(os.environ.get("QDC_SEED", "1"))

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
    write_lines = [config.encode(0, bg, ba, 0x5, col) for col in range(64, 128) for ba in (0, 1) for bg in range(NUM_BG)]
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
