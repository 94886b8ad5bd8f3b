import os
import random

import cocotb

from tc_bench import run_traffic
from tc_model import Timing, random_timing


@cocotb.test()
async def test_random_reset_timing(dut):
    """Random picks and maintenance with the reset timing values."""
    bench = await run_traffic(dut, Timing(), seed=1, cycles=3000)
    dut._log.info(f"issued {bench.stats}, {bench.checked_slots} slots checked")
    for line in bench.mismatches[:60]:
        print("MISMATCH", line)
    if os.environ.get("TIMING_TRACE"):
        with open(os.environ["TIMING_TRACE"], "w") as handle:
            handle.write("\n".join(str(cmd) for cmd in bench.issued) + "\n")


@cocotb.test()
async def test_random_timing_values(dut):
    """Random picks and maintenance with random legal timing values."""
    for seed in (11, 12, 13):
        timing = random_timing(random.Random(seed))
        bench = await run_traffic(dut, timing, seed=seed, cycles=1500)
        dut._log.info(f"seed {seed} {timing}: issued {bench.stats}, {bench.checked_slots} slots checked")
