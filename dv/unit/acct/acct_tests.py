import os
import random

import cocotb

from acct_bench import OUTPUT_LATENCY, AcctBench, Issue
from qdc_tb.device_model import CMD_ACT, CMD_PRE, CMD_RD, CMD_WR
from qdc_tb.part_model import NUM_PART, SLOTS, AcctCfg, PartCfg, ideal_shares

SEED = int(os.environ.get("QDC_SEED", "1"))
VT_W = int(os.environ.get("QDC_VT_W", "32"))
SHARE_TOLERANCE = 0.05  # of each share


async def bench(dut, acct=None, parts=None):
    env = AcctBench(dut, acct, parts)
    await env.start()
    return env


def check_shares(env, first, last, expected, name):
    measured, usage = env.shares(first, last, expected)
    for part, share in expected.items():
        cocotb.log.info("%s: partition %d share %.4f, expected %.4f", name, part, measured[part], share)
    for part, share in expected.items():
        assert abs(measured[part] - share) <= SHARE_TOLERANCE * share, f"{name}: partition {part} got " \
            f"{measured[part]:.4f} of the DRAM time, expected {share:.4f} within {SHARE_TOLERANCE:.0%}"


def saturate(env, parts):
    for part in parts:
        env.backlog[part] = 4


# WINDOWS


@cocotb.test()
async def test_window_end_pulse(dut):
    env = await bench(dut, AcctCfg(window_len=300, act_window=100))
    for _ in range(1300):
        await env.step()
    env.check_pulses()
    assert len(env.pulses) == 4, f"{len(env.pulses)} window-end pulses in 1300 cycles of 300"


# OPEN LOOP


@cocotb.test()
async def test_random_issue(dut):
    """Random charges on every lane with a changing backlog: order, urgent, capped and act_limited."""
    rng = random.Random(SEED)
    parts = [PartCfg(weight=rng.randrange(16), act_limit=rng.randrange(2, 12)) for _ in range(NUM_PART)]
    for part in (1, 5, 9, 13):
        parts[part].floor_pct = 15
    for part in (2, 6, 10):
        parts[part].ceil_pct = rng.randrange(3, 12)
    env = await bench(dut, AcctCfg(window_len=1000, act_window=100, act_cost=6, pre_cost=10), parts)
    for cycle in range(4000):
        if cycle % 50 == 0:
            env.backlog = [rng.choice((0, 0, 1, 4)) for _ in range(NUM_PART)]
        issues = {}
        if rng.random() < 0.9:
            command = rng.choice((CMD_RD, CMD_WR))
            issues[0] = Issue(command, rng.randrange(NUM_PART), scrub=command == CMD_RD and rng.random() < 0.05)
        for lane in (1, 2):
            if rng.random() < 0.4:
                issues[lane] = Issue(rng.choice((CMD_ACT, CMD_PRE)), rng.randrange(NUM_PART),
                                     charged=rng.random() < 0.7)
        await env.step(issues)
    env.check_pulses()
    checked = env.check_urgent()
    assert checked > 10000, f"only {checked} urgent samples were steady enough to check"
    pairs = env.check_order_pairs()
    cocotb.log.info("%d urgent samples and %d ordered pairs checked against the model", checked, pairs)
    assert pairs > 5000, f"only {pairs} pairs of partitions were far enough apart to check their order"
    for part in range(NUM_PART):
        latencies = env.check_capped(part)
        env.check_act_limited(part)
        if latencies:
            cocotb.log.info("partition %d capped %d to %d cycles after its ceiling", part, min(latencies),
                            max(latencies))
    assert any(sample.capped for sample in env.samples), "no partition reached its ceiling"
    assert any(sample.act_limited for sample in env.samples), "no partition reached its ACT limit"


# CLOSED LOOP


@cocotb.test()
async def test_weighted_shares(dut):
    env = await bench(dut, AcctCfg(window_len=20000))
    weights = {0: 4, 1: 3, 2: 2, 3: 1}
    for part, weight in weights.items():
        env.parts[part].weight = weight
    env.drive_config()
    saturate(env, weights)
    await env.closed_loop(300)
    first = env.cycle + 1
    await env.closed_loop(4000, misses={0})
    check_shares(env, first, env.cycle, ideal_shares(weights), "weights 4:3:2:1, misses on 0")
    first = env.cycle + 1
    await env.closed_loop(4000, misses={3})
    check_shares(env, first, env.cycle, ideal_shares(weights), "weights 4:3:2:1, misses on 3")


@cocotb.test()
async def test_every_weight(dut):
    env = await bench(dut, AcctCfg(window_len=20000))
    weights = {part: part for part in range(NUM_PART)}  # weight 0 counts as 1
    for part, weight in weights.items():
        env.parts[part].weight = weight
    env.drive_config()
    saturate(env, weights)
    await env.closed_loop(500)
    first = env.cycle + 1
    await env.closed_loop(12000)
    check_shares(env, first, env.cycle, ideal_shares(weights), "weights 0 to 15")


@cocotb.test()
async def test_floor_shares(dut):
    acct = AcctCfg(window_len=2000)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0].weight = 8
    parts[3].floor_pct = 40
    parts[2].floor_pct = 5  # below its weighted share, so never binding
    env = await bench(dut, acct, parts)
    saturate(env, range(4))
    await env.closed_loop(3 * acct.window_len + 10, misses={3})
    starts = env.window_starts()
    for first, end in zip(starts, starts[1:]):
        usage = env.usage(3, first, end - 1)
        floor = parts[3].floor_pct * SLOTS * acct.window_len / 100
        cocotb.log.info("window at %d: floor partition %d clocks, floor %d", first, usage, floor)
        assert usage >= floor - acct.shortfall, f"window at {first}: floor partition got {usage}, floor {floor}"
    # The floor is a number of clocks, and the rest of the DRAM time goes by weight
    check_shares(env, starts[1], starts[2] - 1, ideal_shares({0: 8, 1: 1, 2: 1}), "beside a 40% floor")
    assert env.check_urgent() > 0


@cocotb.test()
async def test_ceiling(dut):
    acct = AcctCfg(window_len=2000, act_cost=12, pre_cost=4)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0].weight = 8
    parts[0].ceil_pct = 30
    env = await bench(dut, acct, parts)
    saturate(env, range(3))
    await env.closed_loop(4 * acct.window_len + 10, misses={0}, scrub_every=7)
    ceiling = parts[0].ceil_pct * SLOTS * acct.window_len / 100
    starts = env.window_starts()
    for first, end in zip(starts, starts[1:]):
        usage = env.usage(0, first, end - 1)
        cocotb.log.info("window at %d: capped partition %d clocks, ceiling %d", first, usage, ceiling)
        assert ceiling <= usage <= ceiling + acct.overshoot, f"window at {first}: usage {usage}, ceiling " \
            f"{ceiling} with overshoot {acct.overshoot}"
        others = [env.usage(part, first, end - 1) for part in (1, 2)]
        assert abs(others[0] - others[1]) <= 0.05 * max(others), f"window at {first}: {others} with equal weights"
    latencies = env.check_capped(0)
    assert len(latencies) >= 3, "the ceiling was not reached in every window"
    cocotb.log.info("capped %d to %d cycles after the ceiling", min(latencies), max(latencies))
    for sample in env.samples:
        if sample.cycle in [pulse + OUTPUT_LATENCY for pulse in env.pulses]:
            assert not sample.capped & 1, f"cycle {sample.cycle}: still capped after the window boundary"


@cocotb.test()
async def test_act_limit(dut):
    acct = AcctCfg(window_len=2000, act_window=100)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0].act_limit = 5
    parts[1].act_limit = 40
    env = await bench(dut, acct, parts)
    saturate(env, range(2))
    await env.closed_loop(1500, misses={0, 1})
    env.check_act_limited(0)
    env.check_act_limited(1)
    assert any(sample.act_limited & 1 for sample in env.samples), "partition 0 never ACT-limited"
    for first in range(env.init_cycle + 1, env.cycle - 100, 100):
        count = env.act_count(0, first, first + 99)
        assert count <= parts[0].act_limit + OUTPUT_LATENCY, f"ACT window at {first}: {count} ACTs"

    # ACT windows run from the pulse that goes with INIT_DONE, a cycle before init_cycle. The flag in an ACT
    # window's first cycle, sampled a cycle after its last, follows the cleared count.
    limited = {sample.cycle: sample.act_limited & 1 for sample in env.samples}
    ends = range(env.init_cycle - 1 + acct.act_window, env.cycle - 1, acct.act_window)
    seen = 0
    for end in ends:
        assert not limited[end + 1], f"cycle {end + 1}: ACT-limited in the first cycle of an ACT window"
        seen += limited[end]
    assert seen >= 5, f"partition 0 was ACT-limited at only {seen} ACT-window ends"


# VIRTUAL TIME


async def idle_then_return(env, alone_cycles, weights=(1, 1)):
    """Partition 1 leaves, partition 0 runs alone, then partition 1 returns. Returns its share of the next 32."""
    env.backlog[1] = 0
    await env.closed_loop(alone_cycles)
    env.backlog[1] = 4
    await env.step()
    first = env.cycle + OUTPUT_LATENCY
    await env.closed_loop(OUTPUT_LATENCY + 32)
    _, usage = env.shares(first, env.cycle, (0, 1))
    return usage[1] / (usage[0] + usage[1])


@cocotb.test()
async def test_idle_partition_rejoins(dut):
    env = await bench(dut, AcctCfg(window_len=20000))
    saturate(env, range(2))
    await env.closed_loop(200)
    for alone in (50, 400, 3000):
        share = await idle_then_return(env, alone)
        cocotb.log.info("after %d cycles idle: share %.3f of the next 32 commands", alone, share)
        assert 0.3 <= share <= 0.7, f"after {alone} cycles idle partition 1 took {share:.3f} of 32 commands"


@cocotb.test()
async def test_virtual_time_wrap(dut):
    """A weight-1 RD moves the virtual time 2^15, so at the smallest VT_W a few hundred reads wrap it."""
    assert VT_W < 32, "the wrap test runs on the small virtual-time build only"
    env = await bench(dut, AcctCfg(window_len=20000))
    saturate(env, range(2))
    await env.closed_loop(100)
    span = 1 << VT_W
    step = SLOTS * 4096
    for alone in (span // step // 2 + 3, span // step + 5, 2 * span // step + 11, 5 * span // step + 7):
        share = await idle_then_return(env, alone)
        cocotb.log.info("after %d commands alone (%.2f of the range): share %.3f", alone, alone * step / span, share)
        assert 0.3 <= share <= 0.7, f"after {alone} commands alone, the returning partition took {share:.3f}"
