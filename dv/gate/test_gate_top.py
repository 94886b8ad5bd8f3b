import os
import random

import cocotb

from qdc_tb.env import Config, TopEnv
from test_top import random_traffic, read_back

SEED = int(os.environ.get("QDC_SEED", "1"))
COMMAND_LOG = os.environ.get("QDC_COMMAND_LOG")  # file for the counts and every command issued

# The write watermarks of the full-size tests exceed the 15 host entries of the reduced write queue, and the
# register file refuses them.
REDUCED = Config(wm_high=12, wm_low=4, min_wr_batch=4)


def known_payload(dut):
    """The AXI sources put X on every payload input until their first transfer. In the netlist the X of WSTRB
    reaches the B slots' done bits through reconvergent gates of the write path's no-op compare, although WVALID is
    low and the RTL holds them, so the payloads start at zero here."""
    for name in ("awid", "awaddr", "awlen", "awsize", "awburst", "awuser", "wdata", "wstrb", "wlast", "arid",
                 "araddr", "arlen", "arsize", "arburst", "aruser"):
        handle = getattr(dut, f"s_axi_{name}", None)
        if handle is not None:
            handle.value = 0


@cocotb.test()
async def test_random_mix_reduced(dut):
    env = TopEnv(dut, REDUCED, SEED)
    env.command_log = []
    await env.start()
    known_payload(dut)
    await env.bring_up()
    rng = random.Random(SEED + 10)
    env.set_backpressure(r_ready_percent=70, b_ready_percent=60)
    hot = [env.config.encode(rng.randrange(2), rng.randrange(8), rng.randrange(4), rng.randrange(4), rng.randrange(4))
           for _ in range(12)]
    spread = [rng.randrange(env.config.capacity) for _ in range(200)]
    await random_traffic(env, rng, 900, hot + spread)
    await env.drain()
    env.set_backpressure()
    await read_back(env, sorted(set(hot + spread)))

    summary = (f"random mix: {env.tlm.completed_reads} reads, {env.tlm.completed_writes} writes, "
               f"{len(env.device.column_cycles)} bursts, last cycle {env.cycle}")
    cocotb.log.info(summary)
    if COMMAND_LOG:
        with open(COMMAND_LOG, "w") as handle:
            handle.write(summary + "\n")
            handle.writelines(f"{command}\n" for command in env.command_log)
