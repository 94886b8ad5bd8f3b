import os
import random

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from qdc_tb.env import CLK_PERIOD_PS, Config, PartitionStream, ReadResponder, lean_bring_up
from qdc_tb.obs_model import (
    ACTS,
    CAPPED,
    DRAM_TIME,
    MAX_RD_LAT,
    MAX_RD_LAT_LIMIT,
    NUM_COUNTER_WORDS,
    NUM_PART,
    PERF_CLEAR,
    READS,
    REG_PERF_CTRL,
    WRITES,
    COUNTER_MASK,
    BankCharges,
    apb_read,
    apb_transfer,
    handshake_counts,
    max_read_latency,
    perf_high,
    perf_low,
    preset_counter,
    read_counter,
    read_counters,
    start_env,
)
from qdc_tb.part_model import REG_ACCT_COST, REG_PART_COMMIT, AcctCfg, PartCfg
from qdc_tb.tlm import RESP_DECERR, RESP_OKAY, RESP_SLVERR, STRB_ALL

SEED = int(os.environ.get("QDC_SEED", "1"))

# A PRE at least IDLE_TIMEOUT cycles after its bank's last ACT or column command is taken as an idle-timeout PRE
# and any other as forced. BankCharges refuses a PRE that could be either, so the traffic keeps banks busy.
IDLE_TIMEOUT = 255
QUIET_CYCLES = IDLE_TIMEOUT + 64  # every idle row closed before the counters are read
COSTS = AcctCfg(act_cost=11, pre_cost=5)
CLEAR_MARGIN = 4  # two cycles either side of a clear, and two from a lane command to its count

# Each bank group belongs to one partition, so every command's partition is known from its bank. Only bank 0 of
# each group is used, so that no bank idles near its timeout while traffic runs.
GROUP_OWNER = {0: 1, 1: 3, 2: 4, 3: 7, 4: 10, 5: 15}
ROWS = (0x10, 0x11, 0x12)
ERROR_ONLY_PARTS = (2, 9)  # partitions that send only error requests


def line_addr(line):
    return line << 6


def group_owner(rank, bg, ba):
    return GROUP_OWNER.get(bg)


def owned_line(env, rng, part):
    bg = next(group for group, owner in GROUP_OWNER.items() if owner == part)
    return env.config.encode(rng.randrange(2), bg, 0, rng.choice(ROWS), rng.randrange(128))


def error_request(env, rng, part, rid):
    """An SLVERR or DECERR read or write, of four beats for AxLEN 3."""
    kind = rng.randrange(4)
    if kind == 0:
        addr = line_addr(rng.randrange(env.config.capacity)) + 8
    elif kind == 1:
        addr = 1 << 39 | line_addr(rng.randrange(env.config.capacity))
    else:
        addr = line_addr(rng.randrange(env.config.capacity))
    fields = {2: {"size": 5}, 3: {"length": 3}}.get(kind, {})
    if rng.random() < 0.5:
        return env.read(addr, rid=rid, part=part, **fields)
    return env.write(addr, rng.randbytes(64), wid=rid, part=part, **fields)


async def owned_traffic(env, rng, operations, keep=12):
    """Reads, full, partial and empty writes in the owned bank groups, with error requests mixed in."""
    requests = []
    owners = sorted(GROUP_OWNER.values())
    for _ in range(operations):
        if rng.random() < 0.08:
            part = rng.choice(ERROR_ONLY_PARTS + tuple(owners))
            requests.append(error_request(env, rng, part, rid=0x40 + part))
        else:
            part = rng.choice(owners)
            addr = line_addr(owned_line(env, rng, part))
            kind = rng.random()
            if kind < 0.5:
                requests.append(env.read(addr, rid=rng.randrange(16), part=part))
            else:
                strb = STRB_ALL if kind < 0.8 else (0 if kind < 0.83 else rng.randrange(1, STRB_ALL))
                requests.append(env.write(addr, rng.randbytes(64), strb=strb, wid=rng.randrange(16), part=part))
        while len(env.pending_ar) + len(env.pending_aw) > keep:
            await env.cycles(1)
    return requests


def expected_counts(env, first_cycle=0):
    charges = BankCharges(group_owner, env.acct.act_cost, env.acct.pre_cost, IDLE_TIMEOUT)
    charges.replay(env.device.trace, env.accepted, env.config.decode)
    reads, writes = handshake_counts(env.accepted, first_cycle)
    dram_time = charges.dram_time(first_cycle)
    acts = charges.acts(first_cycle)
    expected = {part: {READS: reads[part], WRITES: writes[part], DRAM_TIME: dram_time[part], ACTS: acts[part],
                       CAPPED: 0} for part in range(NUM_PART)}
    return expected, charges


def compare(seen, expected, what):
    wrong = [f"PERF[{part}][{counter}] {seen[part][counter]}, expected {expected[part][counter]}"
             for part in seen for counter in seen[part] if seen[part][counter] != expected[part][counter]]
    assert not wrong, f"{what}: {len(wrong)} counters differ: " + "; ".join(wrong[:8])


async def window_bracket(env, window_len):
    """A commit with nothing staged: the window boundary that applies it lies in cycles lo to hi."""
    await env.reg_write(REG_PART_COMMIT, 1)
    first = lo = env.cycle
    while True:
        before = env.cycle
        if not await env.reg_read(REG_PART_COMMIT) & 1:
            return lo, env.cycle
        lo = before
        assert env.cycle - first < 3 * window_len, "PART_COMMIT still pending after three windows"


async def quiet(env):
    await env.drain()
    await env.cycles(QUIET_CYCLES)


# READS, WRITES, DRAM TIME AND ACTS


@cocotb.test()
async def test_counters_against_traffic(dut):
    config = Config(idle_timeout=IDLE_TIMEOUT)
    env = await start_env(dut, config, acct=COSTS, seed=SEED)
    rng = random.Random(SEED + 1000)
    env.set_backpressure(r_ready_percent=80, b_ready_percent=80)
    await owned_traffic(env, rng, 500)
    await quiet(env)
    expected, charges = expected_counts(env)
    cocotb.log.info("first run: %d forced and %d idle PREs, %d charges", charges.forced_pres, charges.idle_pres,
                    len(charges.charges))
    assert charges.forced_pres > 20, "the traffic forced too few PREs to check PRE_COST"
    assert any(expected[part][READS] for part in ERROR_ONLY_PARTS), "no error read was sent"
    seen = await read_counters(env)
    compare(seen, expected, "after the first run")

    # CLEAR while quiet zeroes every counter, and counting goes on from zero
    await env.reg_write(REG_PERF_CTRL, PERF_CLEAR)
    await env.cycles(8)
    seen = await read_counters(env)
    compare(seen, {part: dict.fromkeys(range(CAPPED + 1), 0) for part in range(NUM_PART)}, "after PERF_CTRL.CLEAR")
    first = env.cycle
    await owned_traffic(env, rng, 200)
    await quiet(env)
    expected, _ = expected_counts(env, first)
    seen = await read_counters(env)
    compare(seen, expected, "after the second run")

    # CLEAR under traffic: events more than two cycles from it are counted or dropped, those near it either way
    before = len(env.accepted)
    traffic = cocotb.start_soon(owned_traffic(env, rng, 300))
    while len(env.accepted) < before + 150:
        await env.cycles(1)
    issued = env.cycle
    await env.reg_write(REG_PERF_CTRL, PERF_CLEAR)
    answered = env.cycle
    await traffic
    await quiet(env)
    latest, _ = expected_counts(env, answered + CLEAR_MARGIN)
    earliest, _ = expected_counts(env, issued - CLEAR_MARGIN)
    seen = await read_counters(env)
    wrong = [(part, counter, latest[part][counter], seen[part][counter], earliest[part][counter])
             for part in range(NUM_PART) for counter in range(CAPPED + 1)
             if not latest[part][counter] <= seen[part][counter] <= earliest[part][counter]]
    assert latest[1][READS] < earliest[1][READS] or latest[3][READS] < earliest[3][READS], \
        "no traffic around the clear"
    assert not wrong, f"after a CLEAR under traffic, (partition, counter, least, seen, most): {wrong[:6]}"


@cocotb.test()
async def test_costs_change_at_window_boundary(dut):
    """An ACCT_COST write mid-window changes DRAM_TIME charges from the next window on."""
    acct = AcctCfg(window_len=1000, act_cost=11, pre_cost=5)
    env = await start_env(dut, Config(idle_timeout=IDLE_TIMEOUT), acct=acct, seed=SEED)
    rng = random.Random(SEED + 1050)
    lo, hi = await window_bracket(env, acct.window_len)
    traffic = cocotb.start_soon(owned_traffic(env, rng, 900))
    while env.cycle < lo + acct.window_len // 2:
        await env.cycles(1)
    written = env.cycle
    new_act, new_pre = 3, 17
    await env.reg_write(REG_ACCT_COST, new_act | new_pre << 8)
    landed = env.cycle
    await traffic
    await quiet(env)
    assert landed < lo + acct.window_len, "the ACCT_COST write did not land inside its window"
    seen = await read_counters(env, counters=(DRAM_TIME,))
    assert max(command.cycle for command in env.device.trace if command.lane == 0) > lo + acct.window_len + 200, \
        "the traffic ended before the new costs applied"

    # Every boundary the bracket allows is tried
    results = []
    for boundary in range(lo, hi + 1):
        change = boundary + acct.window_len
        charges = BankCharges(group_owner, acct.act_cost, acct.pre_cost, IDLE_TIMEOUT, [(change, new_act, new_pre)])
        charges.replay(env.device.trace, env.accepted, env.config.decode)
        wrong = [(part, seen[part][DRAM_TIME], charges.dram_time()[part]) for part in range(NUM_PART)
                 if seen[part][DRAM_TIME] != charges.dram_time()[part]]
        results.append((len(wrong), boundary, wrong))
    misses, boundary, wrong = min(results)
    cocotb.log.info("ACCT_COST written in cycle %d, landed by %d, boundary %d (bracket %d to %d), %d of %d "
                    "boundaries match", written, landed, boundary, lo, hi,
                    sum(1 for result in results if not result[0]), len(results))

    # The test tells the boundary from the write only if row commands fell between them
    early = BankCharges(group_owner, acct.act_cost, acct.pre_cost, IDLE_TIMEOUT, [(written, new_act, new_pre)])
    early.replay(env.device.trace, env.accepted, env.config.decode)
    assert any(early.dram_time()[part] != seen[part][DRAM_TIME] for part in range(NUM_PART)), \
        "costs applied at the write would give the same counts, so the test shows nothing"
    assert not misses, f"no boundary in {lo}..{hi} gives every DRAM_TIME; closest {boundary}: " \
        f"(partition, seen, expected) {wrong[:6]}"


# CAPPED


@cocotb.test()
async def test_capped_cycles(dut):
    """A partition reading row hits reaches a 10% ceiling early in each window and stays capped to its end."""
    acct = AcctCfg(window_len=1000, act_cost=11, pre_cost=5)
    parts = [PartCfg() for _ in range(NUM_PART)]
    parts[0] = PartCfg(weight=15, ceil_pct=10, reserve=16)
    parts[1] = PartCfg(weight=1, reserve=16)
    env = await start_env(dut, Config(idle_timeout=IDLE_TIMEOUT), parts, acct, seed=SEED, streams=True)
    rng = random.Random(SEED + 1100)
    owners = {0: 0, 1: 0, 2: 0, 3: 0, 4: 1, 5: 1, 6: 1, 7: 1}

    def bank_owner(rank, bg, ba):
        return owners[bg]

    def stream(part, rows, ranks, banks):
        def make(cycle):
            line = env.config.encode(rng.randrange(ranks), 4 * part + rng.randrange(4), rng.randrange(banks),
                                     rng.choice(rows), rng.randrange(128))
            return env.new_request(False, line_addr(line), rid=16 * part + rng.randrange(16), part=part)

        return make

    lo, hi = await window_bracket(env, acct.window_len)
    # The capped partition reads one row per bank. The other keeps four banks busy with row misses, so none of
    # them idles long enough for its idle timeout.
    env.stream_map[0] = PartitionStream(stream(0, [0x20], ranks=2, banks=4))
    env.stream_map[1] = PartitionStream(stream(1, [0x30, 0x31, 0x32, 0x33], ranks=1, banks=1))
    windows = 3
    await env.cycles(windows * acct.window_len)
    env.stream_map.clear()
    await env.drain(limit=5000)

    # The window of the last command runs to its end, whatever the phase, before the count is read
    last = max(command.cycle for command in env.device.trace)
    window_end = hi + ((last - hi) // acct.window_len + 1) * acct.window_len
    await env.cycles(max(0, window_end - env.cycle) + 8)
    end = env.cycle
    seen = await read_counters(env, parts=(0, 1, 2), counters=(DRAM_TIME, ACTS, CAPPED))

    charges = BankCharges(bank_owner, acct.act_cost, acct.pre_cost, IDLE_TIMEOUT)
    charges.replay(env.device.trace, env.accepted, env.config.decode)
    for part in (0, 1):
        assert seen[part][DRAM_TIME] == charges.dram_time()[part], \
            f"DRAM_TIME of partition {part}: {seen[part][DRAM_TIME]}, expected {charges.dram_time()[part]}"
        assert seen[part][ACTS] == charges.acts()[part], \
            f"ACTS of partition {part}: {seen[part][ACTS]}, expected {charges.acts()[part]}"
    assert seen[1][CAPPED] == 0 and seen[2][CAPPED] == 0, f"uncapped partitions count capped cycles: {seen}"

    # The window phase is known to the bracket only, so every boundary in it is tried
    ceiling = parts[0].ceil_pct * 8 * acct.window_len / 100
    tolerance = 4  # cycles per window between the capping command on the lanes and the capped state
    candidates = []
    for boundary in range(lo, hi + 1):
        starts = list(range(boundary, end, acct.window_len))
        counts = charges.capped_cycles(0, ceiling, starts, acct.window_len)
        capped_windows = sum(1 for count in counts if count)
        candidates.append((abs(seen[0][CAPPED] - sum(counts)), boundary, counts, capped_windows))
    error, boundary, counts, capped_windows = min(candidates)
    cocotb.log.info("CAPPED %d, expected %s from the boundary at cycle %d (bracket %d to %d)", seen[0][CAPPED],
                    counts, boundary, lo, hi)
    assert capped_windows >= windows, f"the partition was capped in only {capped_windows} windows: {counts}"
    assert error <= tolerance * capped_windows, \
        f"CAPPED {seen[0][CAPPED]} is {error} cycles off the {sum(counts)} capped cycles of windows {counts}"
    assert seen[0][CAPPED] <= end - lo, "CAPPED exceeds the cycles elapsed since the first window"


# MAXIMUM READ LATENCY


@cocotb.test()
async def test_max_read_latency(dut):
    env = await start_env(dut, seed=SEED)
    rng = random.Random(SEED + 1200)
    for part in range(NUM_PART):
        assert await apb_read(env, perf_low(part, MAX_RD_LAT)) == 0, f"MAX_RD_LAT of {part} not zero after reset"
    env.set_backpressure(r_ready_percent=60)
    requests = []
    for _ in range(300):
        part = rng.randrange(6)
        line = rng.randrange(env.config.capacity)
        if rng.random() < 0.3:
            requests.append(env.write(line_addr(line), rng.randbytes(64), wid=rng.randrange(8), part=part))
        else:
            requests.append(env.read(line_addr(line), rid=rng.randrange(8), part=part))
        while len(env.pending_ar) + len(env.pending_aw) > 8:
            await env.cycles(1)

    # Error reads of partitions 6 and 9 wait behind a row miss of the same ID, so their latencies are their own.
    # The one of four beats counts to its last R handshake.
    miss = env.read(line_addr(env.config.encode(0, 3, 3, 0x777, 5)), rid=0x33, part=5)
    error = env.read(line_addr(rng.randrange(env.config.capacity)) + 8, rid=0x33, part=6)
    long_error = env.read(line_addr(rng.randrange(env.config.capacity)), rid=0x33, part=9, length=3)
    await env.wait(requests + [miss, error, long_error])
    assert error.responses == [RESP_SLVERR] and long_error.responses == [RESP_SLVERR] * 4
    await env.cycles(8)
    expected = max_read_latency(env.accepted)
    assert expected[6] >= 1 and expected[9] > expected[6], "the error reads took no time"
    for part in range(NUM_PART):
        low = await apb_read(env, perf_low(part, MAX_RD_LAT))
        high = await apb_read(env, perf_high(part, MAX_RD_LAT))
        assert high == 0, f"MAX_RD_LAT of partition {part}: high half {high:#x}"
        assert low == expected[part], f"MAX_RD_LAT of partition {part}: {low}, expected {expected[part]}"
    cocotb.log.info("largest read latencies: %s", dict(expected))

    # CLEAR zeroes the maximum with the counters
    await env.reg_write(REG_PERF_CTRL, PERF_CLEAR)
    await env.cycles(8)
    for part in range(NUM_PART):
        assert await apb_read(env, perf_low(part, MAX_RD_LAT)) == 0, f"MAX_RD_LAT of {part} not cleared"


@cocotb.test()
async def test_max_read_latency_saturates(dut):
    """A read and an error read held past 65,535 cycles by RREADY saturate the maximum."""
    config = Config()
    env = await lean_bring_up(dut, config)
    rng = random.Random(SEED + 1250)
    dut.s_axi_rready.value = 0

    # The line was never written, so the device returns zeros, whose check symbols are zero too
    responder = ReadResponder(dut, config.timing, 0)

    def now():
        return get_sim_time("ps") // CLK_PERIOD_PS

    async def edge():
        await RisingEdge(dut.clk)
        responder.step(now())

    reads = {0x44: {"part": 7, "addr": line_addr(rng.randrange(config.capacity)), "resp": RESP_OKAY},
             0x45: {"part": 8, "addr": 1 << 39, "resp": RESP_DECERR}}
    for rid, read in reads.items():
        dut.s_axi_arid.value = rid
        dut.s_axi_araddr.value = read["addr"]
        dut.s_axi_arlen.value = 0
        dut.s_axi_arsize.value = 6
        dut.s_axi_arburst.value = 1
        dut.s_axi_aruser.value = read["part"]
        dut.s_axi_arvalid.value = 1
        for _ in range(200):
            await edge()
            if int(dut.s_axi_arready.value):
                read["accept"] = now() - 1
                break
        else:
            raise AssertionError(f"AR of ID {rid:#x} not accepted")
        dut.s_axi_arvalid.value = 0
    for _ in range(400):
        await edge()
        if responder.bursts and not responder.due:
            break
    else:
        raise AssertionError("no RD for the held read")
    await edge()

    # Nothing happens at the ports while RREADY is low, so the hold runs without the testbench waking each cycle
    # and without the APB clock
    env.pclk_clock.stop()
    await Timer((MAX_RD_LAT_LIMIT + 200) * CLK_PERIOD_PS, unit="ps")
    env.pclk_clock.start(start_high=False)
    await edge()
    assert int(dut.s_axi_rvalid.value), "no R beat waiting with RREADY low"
    dut.s_axi_rready.value = 1
    beats = {}
    for _ in range(100):
        await edge()
        if int(dut.s_axi_rvalid.value):
            beats[int(dut.s_axi_rid.value)] = (now() - 1, int(dut.s_axi_rresp.value), int(dut.s_axi_rdata.value))
        if len(beats) == len(reads):
            break
    assert beats.keys() == reads.keys(), f"R beats of IDs {sorted(beats)}"
    for rid, read in reads.items():
        cycle, resp, data = beats[rid]
        assert resp == read["resp"], f"ID {rid:#x} answered {resp}"
        assert cycle - read["accept"] > MAX_RD_LAT_LIMIT, f"ID {rid:#x} returned after {cycle - read['accept']} cycles"
    assert beats[0x44][2] == 0, "the held read did not return the stored zeros"

    for _ in range(8):
        await edge()
    for read in reads.values():
        value = await apb_read(env, perf_low(read["part"], MAX_RD_LAT))
        assert value == MAX_RD_LAT_LIMIT, f"MAX_RD_LAT of partition {read['part']} is {value}"


# PRESET


@cocotb.test()
async def test_counter_preset_crosses_halves(dut):
    """Counters preset just under 2^32 and 2^48 count across bit 32 and wrap, with both halves as the model gives."""
    env = await start_env(dut, Config(idle_timeout=IDLE_TIMEOUT), acct=COSTS, seed=SEED)
    rng = random.Random(SEED + 1400)
    env.set_backpressure(r_ready_percent=80, b_ready_percent=80)

    # Each margin is well under what 400 operations give a partition, so every preset counter crosses its boundary
    margins = {READS: 6, WRITES: 6, DRAM_TIME: 120, ACTS: 3, CAPPED: 1}
    tops = {1: 1 << 32, 3: 1 << 32, 7: 1 << 32, 4: 1 << 48, 10: 1 << 48}
    presets = {part: {counter: top - margin for counter, margin in margins.items()} for part, top in tops.items()}
    presets[12] = dict.fromkeys(margins, COUNTER_MASK)  # no traffic, so every bit stays set
    presets[2] = {READS: (1 << 32) - 1, WRITES: 0x1_0000_0000}  # error requests only
    for part, values in presets.items():
        for counter, value in values.items():
            await preset_counter(env, part, counter, value)
    first = env.cycle
    seen = await read_counters(env, parts=sorted(presets))
    compare(seen, {part: {counter: presets[part].get(counter, 0) for counter in seen[part]} for part in seen},
            "after the presets")

    await owned_traffic(env, rng, 400)
    await quiet(env)
    counted, _ = expected_counts(env, first)
    expected = {part: {counter: (presets.get(part, {}).get(counter, 0) + counted[part][counter]) & COUNTER_MASK
                       for counter in range(CAPPED + 1)} for part in range(NUM_PART)}
    for part, top in tops.items():
        for counter in (READS, WRITES, DRAM_TIME, ACTS):
            assert counted[part][counter] >= margins[counter], \
                f"stimulus: PERF[{part}][{counter}] counted {counted[part][counter]}, short of its boundary"
    seen = await read_counters(env)
    compare(seen, expected, "after traffic across the boundaries")
    cocotb.log.info("after the crossing: %s", {part: {counter: hex(value) for counter, value in seen[part].items()}
                                                for part in sorted(tops)})

    # A preset under traffic: events well before the load are overwritten and events well after it are counted
    before = len(env.accepted)
    traffic = cocotb.start_soon(owned_traffic(env, rng, 300))
    while len(env.accepted) < before + 150:
        await env.cycles(1)
    value = (1 << 32) - 3
    brackets = {}
    for part in (1, 3):
        brackets[part] = await preset_counter(env, part, READS, value)
    await traffic
    await quiet(env)
    seen = await read_counters(env)
    for part, (issued, answered) in brackets.items():
        latest, _ = expected_counts(env, answered + CLEAR_MARGIN)
        earliest, _ = expected_counts(env, issued - CLEAR_MARGIN)
        least, most = value + latest[part][READS], value + earliest[part][READS]
        assert least > value, f"stimulus: no read of partition {part} after its preset"
        assert least <= seen[part][READS] <= most, \
            f"READS of partition {part} preset under traffic: {seen[part][READS]:#x}, expected {least:#x} to {most:#x}"
        expected[part][READS] = seen[part][READS]
    counted, _ = expected_counts(env, first)
    for part in range(NUM_PART):
        for counter in range(CAPPED + 1):
            if not (part in brackets and counter == READS):
                preset = presets.get(part, {}).get(counter, 0)
                expected[part][counter] = (preset + counted[part][counter]) & COUNTER_MASK
    compare(seen, expected, "after a preset under traffic")


# READ RULE AND REGISTER MAP


@cocotb.test()
async def test_counter_registers(dut):
    env = await start_env(dut, seed=SEED)
    rng = random.Random(SEED + 1300)
    seen = await read_counters(env)
    compare(seen, {part: dict.fromkeys(range(CAPPED + 1), 0) for part in range(NUM_PART)}, "after reset")
    counts = {2: 5, 9: 3}
    requests = []
    for part, number in counts.items():
        for _ in range(number):
            requests.append(env.read(line_addr(rng.randrange(env.config.capacity)), rid=part, part=part))
        requests.append(env.write(line_addr(rng.randrange(env.config.capacity)), rng.randbytes(64), wid=part,
                                  part=part))
    await env.wait(requests)
    await env.drain()
    await env.cycles(8)

    # Low half, then high half: no counter of a run this short reaches bit 32, so every high half is zero
    for part, number in counts.items():
        value, high = await read_counter(env, part, READS)
        assert value == number and high == 0, f"READS of partition {part}: {value:#x} high {high:#x}"
        value, high = await read_counter(env, part, WRITES)
        assert value == 1 and high == 0, f"WRITES of partition {part}: {value:#x} high {high:#x}"

    # A high half returns the snapshot of the last low-half read of any counter
    await apb_read(env, perf_low(2, DRAM_TIME))
    await apb_read(env, perf_low(9, READS))
    assert await apb_read(env, perf_high(2, DRAM_TIME)) == 0
    assert await apb_read(env, perf_high(0, CAPPED)) == 0

    # Holes and read-only words
    for part in (0, 7, 15):
        for counter in range(CAPPED + 2, NUM_COUNTER_WORDS):
            for addr in (perf_low(part, counter), perf_high(part, counter)):
                error, _ = await apb_transfer(env, addr, False)
                assert error, f"read of counter word {addr:#x} (c = {counter}) without PSLVERR"
        for addr in (perf_low(part, MAX_RD_LAT), perf_high(part, MAX_RD_LAT)):
            error, _ = await apb_transfer(env, addr, True, 0x1234)
            assert error, f"write to MAX_RD_LAT word {addr:#x} without PSLVERR"
        for counter in range(CAPPED + 2, NUM_COUNTER_WORDS):
            error, _ = await apb_transfer(env, perf_low(part, counter), True, 0x1234)
            assert error, f"write to counter word {perf_low(part, counter):#x} (c = {counter}) without PSLVERR"
    for addr in (0x130, 0x1FC, 0x204, 0x3FC, 0x800, 0xFFC):
        error, _ = await apb_transfer(env, addr, False)
        assert error, f"read of reserved offset {addr:#x} without PSLVERR"
    assert await apb_read(env, REG_PERF_CTRL) == 0, "PERF_CTRL does not read as zero"
    value, _ = await read_counter(env, 2, READS)
    assert value == counts[2], "a refused write changed a counter"

    # Only bit 0 of PERF_CTRL clears
    await env.reg_write(REG_PERF_CTRL, 0xFFFF_FFFE)
    await env.cycles(8)
    value, _ = await read_counter(env, 2, READS)
    assert value == counts[2], "a PERF_CTRL write without CLEAR changed a counter"
    await env.reg_write(REG_PERF_CTRL, PERF_CLEAR)
    await env.cycles(8)
    seen = await read_counters(env, parts=(2, 9))
    assert all(value == 0 for values in seen.values() for value in values.values()), f"after CLEAR: {seen}"

    # Counting restarts from zero
    await env.wait([env.read(line_addr(rng.randrange(env.config.capacity)), rid=2, part=2)])
    await env.cycles(8)
    value, _ = await read_counter(env, 2, READS)
    assert value == 1, f"READS of partition 2 after CLEAR and one read: {value}"
    await env.drain()
