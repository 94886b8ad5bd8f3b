import os
import random

import cocotb

from qdc_tb.device_model import CMD_REFSB, CMD_RFMSB, Timing
from qdc_tb.env import Config
from qdc_tb.obs_model import REG_SCRUB_CTRL, REG_SCRUB_INTERVAL, REG_SCRUB_POS, SCRUB_ENABLE, apb_read, flip_stored, \
    start_env
from qdc_tb.part_model import AcctCfg, PartCfg
from qdc_tb.tlm import STRB_ALL

SEED = int(os.environ.get("QDC_SEED", "1"))
COMMAND_LOG = os.environ.get("QDC_COMMAND_LOG")  # summary line, then every command issued
RESPONSE_LOG = os.environ.get("QDC_RESPONSE_LOG")  # summary line, then every B and R handshake

# Same-bank refresh at about 200 cycles per tREFI and a low RH_THRESHOLD, so refreshes, postponement and RFMs all
# fall inside the run. Windows of 2,000 cycles put several boundaries in it.
TIMING = Timing(t_refi=1606, t_rfc=200, t_rfcsb=100, pullin_max=1, rh_threshold=12)
ACCT = AcctCfg(window_len=2000)
PARTS = [PartCfg(weight=3, floor_pct=20, reserve=4),
         PartCfg(weight=1, reserve=4),
         PartCfg(weight=2, reserve=4, act_limit=6),
         PartCfg(weight=4, reserve=4),
         PartCfg(weight=6, ceil_pct=30, reserve=4),
         PartCfg(weight=15, reserve=4)] + [PartCfg() for _ in range(10)]
TRAFFIC_PARTS = range(6)
TRAFFIC_CYCLES = 14000
WATCHDOG_CYCLES = 6000


def line_addr(line):
    return line << 6


def write_log(path, summary, lines):
    with open(path, "w") as handle:
        handle.write(summary + "\n")
        handle.writelines(f"{line}\n" for line in lines)


async def mixed_traffic(env, rng):
    """Returns the run's summary."""
    config = env.config
    env.set_backpressure(r_ready_percent=70, b_ready_percent=60)

    # Scrub walks part of a row of rank 1 bank 2 and shares every other line with the host
    scrub_base = config.encode(1, 3, 2, 0x155, 0)
    scrub_only = range(scrub_base, scrub_base + 64, 2)
    scrub_shared = list(range(scrub_base + 1, scrub_base + 64, 2))
    for line in rng.sample(scrub_only[:12], 6) + rng.sample(scrub_shared, 6):
        flip_stored(env.device, config.decode(line), rng.randrange(10), rng.randrange(1, 1 << 64))

    # Hot lines, two hammered rows per rank and a spread over the whole capacity
    hot = [config.encode(rng.randrange(2), rng.randrange(8), rng.randrange(4), rng.randrange(4), rng.randrange(4))
           for _ in range(12)]
    hammer_rows = {(0, 2, 1): (0x0A3, 0x1B4), (1, 7, 3): (0x2C5, 0x3D6)}
    hammer = [config.encode(*bank, row, col) for bank, rows in hammer_rows.items() for row in rows
              for col in range(0, 128, 11)]
    spread = [line for line in (rng.randrange(config.capacity) for _ in range(1500)) if line not in scrub_only]
    requests = []

    def make():
        choice = rng.random()
        pool = hot if choice < 0.15 else hammer if choice < 0.35 else scrub_shared if choice < 0.4 else spread
        line = rng.choice(pool)
        part = rng.choice(TRAFFIC_PARTS)
        if rng.random() < 0.4:
            kind = rng.random()
            strb = rng.randrange(1, STRB_ALL) if kind < 0.3 else 0 if kind < 0.33 else STRB_ALL
            requests.append(env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=rng.randrange(16),
                                      part=part))
        else:
            requests.append(env.read(line_addr(line), rid=rng.randrange(16), part=part))

    await env.reg_write(REG_SCRUB_INTERVAL, 0)
    await env.reg_write(REG_SCRUB_POS, scrub_base)
    await env.reg_write(REG_SCRUB_CTRL, SCRUB_ENABLE)
    end = env.cycle + TRAFFIC_CYCLES
    while env.cycle < end:
        while len(env.pending_ar) + len(env.pending_aw) < 16:
            make()
        await env.cycles(1)
    await env.drain(limit=WATCHDOG_CYCLES)
    position = await apb_read(env, REG_SCRUB_POS)
    await env.reg_write(REG_SCRUB_CTRL, 0)
    await env.cycles(300)

    # Read-back of every line written and every line scrub shares with the host
    env.set_backpressure()
    lines = sorted({request.addr >> 6 for request in requests if request.write} | set(scrub_shared))
    reads = [env.read(line_addr(line), rid=0x80, part=rng.choice(TRAFFIC_PARTS)) for line in lines]
    await env.wait(reads, limit=WATCHDOG_CYCLES)
    await env.drain(limit=WATCHDOG_CYCLES)
    env.tlm.check_drained()
    unfinished = [request for request in requests + reads if not request.done.is_set()]
    assert not unfinished, f"{len(unfinished)} requests never completed"
    for line, read in zip(lines, reads):
        assert read.data == env.tlm.newest(line), f"final contents of line {line:#x}"

    refreshes = [entry for entry in env.device.refresh_log if entry[1] == CMD_REFSB]
    mitigations = [entry for entry in env.device.mitigations if entry[1] == CMD_RFMSB]
    partial = sum(1 for request in requests if request.write and request.strb != STRB_ALL)
    summary = (f"{env.tlm.completed_reads} reads, {env.tlm.completed_writes} writes ({partial} partial), "
               f"{len(env.command_log)} commands, {len(env.device.column_cycles)} bursts, {len(refreshes)} REFsb, "
               f"{len(mitigations)} RFMsb, scrub walk at {position:#x}, last cycle {env.cycle}")
    cocotb.log.info("initial-state mix: %s", summary)
    assert refreshes, "no same-bank refresh in the run"
    assert mitigations, "no RFM under the hammered rows"
    assert position > scrub_base + 64, f"the scrub walk only reached {position:#x}"
    return summary


# The logs are written when the run fails too, as they show where two initial states part.
@cocotb.test()
async def test_init_state_mix(dut):
    config = Config(timing=TIMING, ref_same_bank=True, hit_cap=8)
    env = await start_env(dut, config, parts=PARTS, acct=ACCT, seed=SEED, logged=True)
    summary = None
    try:
        summary = await mixed_traffic(env, random.Random(SEED + 5000))
    finally:
        summary = summary or f"run failed in cycle {env.cycle}"
        if COMMAND_LOG:
            write_log(COMMAND_LOG, summary, env.command_log)
        if RESPONSE_LOG:
            write_log(RESPONSE_LOG, summary, env.response_log)
