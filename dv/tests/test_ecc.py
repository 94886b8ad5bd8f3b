import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from qdc_tb import ecc_ref
from qdc_tb.device_model import Timing
from qdc_tb.ecc_checks import (
    CE_PARTS,
    COUNT_MAX,
    CLEAR_ALL,
    CLEAR_CE_COUNT,
    CLEAR_CE_LOG,
    CLEAR_UE_COUNT,
    CLEAR_UE_LOG,
    REG_ECC_CE_COUNT,
    REG_ECC_CE_INFO,
    REG_ECC_CE_THRESHOLD,
    REG_ECC_UE_COUNT,
    REG_SCRUB_CTRL,
    REG_SCRUB_INTERVAL,
    REG_SCRUB_PASSES,
    REG_SCRUB_POS,
    SOURCE_FILL,
    SOURCE_HOST,
    SOURCE_SCRUB,
    UE_PARTS,
    EccChecks,
    line_of_log_address,
)
from qdc_tb.env import (
    INT_CE_THRESHOLD,
    INT_PHY_FATAL,
    INT_POISONED_FILL,
    INT_UE,
    REG_INT_ENABLE,
    REG_INT_STATUS,
    REG_STATUS,
    STATUS_PHY_FATAL,
    Config,
    ReadResponder,
    TopEnv,
    lean_bring_up,
    value_of,
)
from qdc_tb.tlm import RESP_OKAY, RESP_SLVERR, STRB_ALL, Tlm, merge

SEED = int(os.environ.get("QDC_SEED", "1"))
READ_LIMIT = 2000
SCRUB_INTERVAL = 32
SCRUB_AHEAD = 64  # lines the walk may pass while the write-back waits for its WR
SCRUB_WRITE_TRIALS = 8
SWEEP_LEADS = 40
SWEEP_FINE_TRIALS = 36

# Hash masks with mixed parities over the rows used below, so the logged bank group, bank and rank differ from the
# raw fields on some lines and undoing the hash is checked.
HASH_BG = (0x0013, 0x0205, 0x1101)
HASH_BA = (0x0031, 0x0422)
HASH_RANK = 0x8009


def ecc_config():
    return Config(hash_bg=HASH_BG, hash_ba=HASH_BA, hash_rank=HASH_RANK)


async def start(dut, config=None):
    env = TopEnv(dut, config or ecc_config(), SEED)
    await env.start()
    await env.bring_up()
    return env, EccChecks(env)


def line_addr(line):
    return line << 6


def own_line(config, index, row_base):
    """A line of its own bank and row for loop step index."""
    return config.encode(index & 1, (3 * index) % 8, index % 4, row_base + 0x0123 * index, (7 * index + 3) % 128)


def plant(env, line, data, damage=None):
    """Stores a line in the device model, with damage (device -> slice) written into the storage itself."""
    key = env.config.decode(line)
    slices = ecc_ref.device_slices(ecc_ref.encode_line(data))
    for device, value in (damage or {}).items():
        slices[device] = value
    env.device.storage[key] = slices
    env.tlm.preload(line, data)
    return key


def clean_slice(data, device):
    return ecc_ref.device_slices(ecc_ref.encode_line(data))[device]


def stuck_value(rng, clean, keep):
    """A device slice that differs from clean, with the symbols of the lowest keep codewords left intact."""
    low = (1 << (8 * keep)) - 1
    while True:
        value = (clean & low) | (rng.randrange(1 << 64) & ~low & ecc_ref.DEVICE_MASK)
        if value != clean:
            return value


def heal(env, key):
    env.device.corruptions = [fault for fault in env.device.corruptions if fault.address != key]


def break_two_devices(env, rng, key, data, pair, keep=0):
    """Sticks two devices of a line so that the reference decoder finds it uncorrectable."""
    while True:
        heal(env, key)
        for device in pair:
            env.device.corrupt(device, "stuck", value=stuck_value(rng, clean_slice(data, device), keep), address=key)
        if ecc_ref.decode_burst(env.device.stored_burst_as_read(key)).ue:
            return


def assert_poisoned(env, key, what):
    stored = env.device.stored_burst(key)
    for index, word in enumerate(ecc_ref.codewords_from_slices(ecc_ref.device_slices(stored))):
        s1, s2 = ecc_ref.syndromes(word)
        assert s1 == 0 and s2 != 0, f"{what}: codeword {index} is not poisoned (S1 {s1:#x}, S2 {s2:#x})"


def assert_clean(env, key, data, what):
    assert env.device.stored_burst(key) == ecc_ref.encode_line(data), f"{what}: stored burst is not the clean line"


async def read_line(env, line, rid=0, resp=None):
    read = env.read(line_addr(line), rid=rid, resp=resp)
    await env.wait([read], limit=READ_LIMIT)
    return read


async def partial_write(env, checks, line, key, rng, strb=None, wid=0):
    """A partial write and its WR. Returns the write and the WR cycle."""
    strb = rng.randrange(1, STRB_ALL) if strb is None else strb
    since = env.cycle
    write = env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=wid)
    await env.wait([write], limit=READ_LIMIT)
    wr_cycle = await checks.wait_for_write(key, since)
    return write, wr_cycle


# CORRECTED READS


@cocotb.test()
async def test_ecc_single_device_log(dut):
    env, checks = await start(dut)
    rng = random.Random(SEED + 100)
    config = env.config
    for device in range(10):
        for mode in ("stuck", "random"):
            index = 2 * device + (mode == "random")
            what = f"device {device} {mode}"
            line = own_line(config, index, 0x0100)
            data = rng.randbytes(64)
            key = plant(env, line, data)

            # A stuck device keeps the lowest codewords of some lines intact, so SYNDROME comes from a later one
            value = stuck_value(rng, clean_slice(data, device), device % 4) if mode == "stuck" else 0
            env.device.corrupt(device, mode, value=value, address=key)

            # Host read
            read = await read_line(env, line, rid=index % 16)
            assert read.responses == [RESP_OKAY], f"{what}: host read {read.responses}"
            assert read.data == data, f"{what}: host read not corrected"
            result = checks.take(SOURCE_HOST, key=key, count=1)[0].result
            assert result.ce and result.device == device, f"{what}: reference decode {result}"
            seen = await checks.check(CE_PARTS + ("ue_count",), f"{what} host read")
            assert line_of_log_address(seen["ce_addr"], config) == line, f"{what}: hash not undone to the line"

            # Read-modify-write fill with a read behind it, then the merged line in the DRAM and read back
            since = env.cycle
            write = env.write(line_addr(line), rng.randbytes(64), strb=rng.randrange(1, STRB_ALL), wid=index % 16)
            await env.wait([write], limit=READ_LIMIT)
            behind = env.read(line_addr(line), rid=index % 16)
            wr_cycle = await checks.wait_for_write(key, since)
            await env.wait([behind], limit=READ_LIMIT)
            merged = merge(data, write.data, write.strb)
            assert behind.responses == [RESP_OKAY] and behind.data == merged, f"{what}: read behind the fill"
            result = checks.take(SOURCE_FILL, key=key, count=1, until=wr_cycle)[0].result
            assert result.ce and result.device == device, f"{what}: reference decode of the fill {result}"
            checks.take(SOURCE_HOST, key=key)
            await checks.check(CE_PARTS + ("ue_count",), f"{what} fill")
            assert_clean(env, key, merged, f"{what} after the fill's WR")
            env.device.clear_corruptions()
            read = await read_line(env, line, rid=index % 16)
            assert read.data == merged
            checks.take(SOURCE_HOST, key=key, count=1)
    await checks.check(what="end of test")
    await checks.check_irq("end of test")
    await env.drain()
    cocotb.log.info("%d reads classified over %d cycles", len(checks.model.events), env.cycle)


@cocotb.test()
async def test_ecc_scrub_device_failure(dut):
    env, checks = await start(dut)
    rng = random.Random(SEED + 110)
    config = env.config
    await env.reg_write(REG_SCRUB_INTERVAL, SCRUB_INTERVAL)
    for device in range(10):
        for mode in ("stuck", "random"):
            index = 2 * device + (mode == "random")
            what = f"scrub, device {device} {mode}"
            line = own_line(config, index, 0x0300)
            data = rng.randbytes(64)
            clean = clean_slice(data, device)
            broken = stuck_value(rng, clean, 0) if mode == "stuck" else clean ^ rng.randrange(1, 1 << 64)
            key = plant(env, line, data, {device: broken})

            # One scrub read of the line, then its write-back: a fill of entry 63 and a WR
            checks.take(SOURCE_SCRUB)
            since = env.cycle
            await env.reg_write(REG_SCRUB_POS, line)
            await env.reg_write(REG_SCRUB_CTRL, 1)
            await checks.wait_for_write(key, since, limit=4000)
            await env.reg_write(REG_SCRUB_CTRL, 0)

            # A scrub read already requested completes, on a clean line after this one
            await env.cycles(300)
            reads = checks.take(SOURCE_SCRUB)
            own = [read for read in reads if read.key == key]
            assert len(own) == 2, f"{what}: {len(own)} reads of the line, expected the scrub read and one fill"
            for read in own:
                assert read.result.ce and read.result.device == device, f"{what}: reference decode {read.result}"
            for read in reads:
                assert read.key == key or not (read.result.ce or read.result.ue), f"{what}: stray read {read}"
            seen = await checks.check(CE_PARTS + ("ue_count",), what)
            assert line_of_log_address(seen["ce_addr"], config) == line, f"{what}: hash not undone to the line"
            assert_clean(env, key, data, f"{what} after the write-back")
            position = await env.reg_read(REG_SCRUB_POS)
            assert line < position <= line + SCRUB_AHEAD, f"{what}: SCRUB_POS {position:#x} after line {line:#x}"

            # The corrected line reads back clean
            read = await read_line(env, line, rid=1)
            assert read.data == data
            reads = checks.take(SOURCE_HOST, key=key, count=1)
            assert not reads[0].result.ce, f"{what}: the line still needs correction after the scrub"

    # An uncorrectable line is logged with SOURCE 2 and left as it is
    line = own_line(config, 20, 0x0300)
    data = rng.randbytes(64)
    while True:
        damage = {device: stuck_value(rng, clean_slice(data, device), 0) for device in (2, 9)}
        key = plant(env, line, data, damage)
        stored = env.device.stored_burst(key)
        if ecc_ref.decode_burst(stored).ue:
            break
    checks.take(SOURCE_SCRUB)
    since = env.cycle
    await env.reg_write(REG_SCRUB_POS, line)
    await env.reg_write(REG_SCRUB_CTRL, 1)
    await checks.wait_until(lambda: checks.recorder.reads_of(key, since), 4000, f"scrub read of {key}")
    await env.reg_write(REG_SCRUB_CTRL, 0)
    await env.cycles(300)
    reads = checks.take(SOURCE_SCRUB, fill=False)
    assert len([read for read in reads if read.key == key]) == 1, "an uncorrectable scrub read was read again"
    assert not checks.recorder.writes_of(key, since), "an uncorrectable scrubbed line was written"
    assert env.device.stored_burst(key) == stored
    await checks.check(UE_PARTS + CE_PARTS, "uncorrectable scrub read")
    assert checks.model.int_status == INT_UE

    # A write-back whose fill turns out uncorrectable writes the line poisoned. The damage grows from one device
    # to two between the scrub read and the fill of entry 63.
    await checks.clear_log(CLEAR_UE_LOG)
    line = own_line(config, 21, 0x0300)
    data = rng.randbytes(64)
    key = plant(env, line, data)
    env.device.corrupt(4, "random", address=key)
    checks.take(SOURCE_SCRUB)
    since = env.cycle
    await env.reg_write(REG_SCRUB_POS, line)
    await env.reg_write(REG_SCRUB_CTRL, 1)
    await checks.wait_until(lambda: checks.recorder.reads_of(key, since), 4000, f"scrub read of {key}")
    break_two_devices(env, rng, key, data, (4, 7))
    await checks.wait_for_write(key, since, limit=4000)
    await env.reg_write(REG_SCRUB_CTRL, 0)
    await env.cycles(300)
    heal(env, key)
    reads = checks.take(SOURCE_SCRUB)
    own = [read for read in reads if read.key == key]
    assert len(own) == 2 and own[0].result.ce and own[1].result.ue, f"scrub and fill reads {own}"
    checks.model.int_status |= INT_POISONED_FILL
    assert_poisoned(env, key, "after an uncorrectable write-back fill")
    await checks.check(UE_PARTS + CE_PARTS, "uncorrectable write-back fill")
    await read_line(env, line, rid=1, resp={RESP_SLVERR})
    checks.take(SOURCE_HOST, key=key, count=1)

    assert await env.reg_read(REG_SCRUB_PASSES) == 0
    await checks.check(what="end of test")
    await env.drain()


@cocotb.test()
async def test_ecc_scrub_meets_host_writes(dut):
    env, checks = await start(dut)
    rng = random.Random(SEED + 180)
    config = env.config
    await env.reg_write(REG_SCRUB_INTERVAL, SCRUB_INTERVAL)
    for trial in range(SCRUB_WRITE_TRIALS):
        what = f"scrub beside host writes, trial {trial}"
        line = own_line(config, trial, 0x1100)
        data = rng.randbytes(64)
        device = (3 * trial) % 10
        key = plant(env, line, data, {device: clean_slice(data, device) ^ rng.randrange(1, 1 << 64)})

        # Partial host writes land around the scrub read and its write-back, at an offset that moves per trial
        since = env.cycle
        await env.reg_write(REG_SCRUB_POS, line)
        await env.reg_write(REG_SCRUB_CTRL, 1)
        await env.cycles(3 * trial)
        writes = []
        for _ in range(4):
            strb = rng.randrange(1, STRB_ALL)
            writes.append(env.write(line_addr(line), rng.randbytes(64), strb=strb, wid=trial))
            await env.cycles(rng.randrange(2, 12))
        await env.wait(writes, limit=READ_LIMIT)
        await checks.wait_until(lambda: checks.recorder.reads_of(key, since), 4000, f"{what}: a read of the line")
        await env.reg_write(REG_SCRUB_CTRL, 0)

        # The DRAM ends with every host byte over the corrected line, and nothing stale lands later
        newest = ecc_ref.encode_line(env.tlm.newest(line))
        await checks.wait_until(lambda: env.device.stored_burst(key) == newest, 4000, f"{what}: the newest line")
        await env.cycles(400)
        assert env.device.stored_burst(key) == newest, f"{what}: the line was overwritten after its newest write"
        read = await read_line(env, line, rid=trial)
        assert read.data == env.tlm.newest(line)

        # Every read of the line before its first WR needed correction
        checks.take(SOURCE_SCRUB)
        cocotb.log.info("%s: %d reads and %d WRs of the line", what, len(checks.recorder.reads_of(key, since)),
                        len(checks.recorder.writes_of(key, since)))
        await checks.check(("ce_count", "ue_count", "int_status"), what)
    await env.drain()


# UNCORRECTABLE READS


@cocotb.test()
async def test_ecc_uncorrectable_log(dut):
    env, checks = await start(dut)
    rng = random.Random(SEED + 120)
    config = env.config
    cases = [
        ((0, 1), 0, "stuck"),
        ((3, 8), 2, "stuck"),
        ((8, 9), 5, "stuck"),
        ((2, 7), 0, "random"),
        ((6, 0), 1, "split"),
    ]
    lines = []
    for index, (pair, keep, mode) in enumerate(cases):
        what = f"devices {pair} {mode}"
        line = own_line(config, index, 0x0500)
        lines.append(line)
        data = rng.randbytes(64)
        key = plant(env, line, data)
        if mode == "stuck":
            break_two_devices(env, rng, key, data, pair, keep)
        elif mode == "split":
            # Each codeword is correctable alone, but two of them correct different devices. The log is cleared
            # first so that this line's SYNDROME is logged.
            await checks.clear_log(CLEAR_UE_LOG)
            for device, codeword in zip(pair, (keep, keep + 3)):
                value = clean_slice(data, device) ^ rng.randrange(1, 256) << (8 * codeword)
                env.device.corrupt(device, "stuck", value=value, address=key)
        else:
            for device in pair:
                env.device.corrupt(device, "random", address=key)

        # SLVERR with the data bytes as read
        read = await read_line(env, line, rid=3, resp={RESP_SLVERR, RESP_OKAY})
        taken = checks.take(SOURCE_HOST, key=key, count=1)[0]
        assert taken.result.ue, f"{what}: reference decode {taken.result}"
        assert read.responses == [RESP_SLVERR], f"{what}: R {read.responses}"
        assert read.data == ecc_ref.line_of_burst(taken.burst), f"{what}: SLVERR data is not the line as read"
        seen = await checks.check(UE_PARTS + ("ce_count",), what)
        assert line_of_log_address(seen["ue_addr"], config) == lines[0 if mode != "split" else index]
        env.device.clear_corruptions()
    await checks.check_irq("after host reads")

    # An uncorrectable fill while the log holds the first host read
    line = own_line(config, 8, 0x0500)
    data = rng.randbytes(64)
    key = plant(env, line, data)
    break_two_devices(env, rng, key, data, (4, 6), 1)
    await partial_write(env, checks, line, key, rng, wid=2)
    checks.take(SOURCE_FILL, key=key, count=1)
    await checks.check(UE_PARTS, "fill behind a logged read")

    # After a UE_LOG clear the next uncorrectable fill is logged afresh
    await checks.clear_log(CLEAR_UE_LOG)
    await checks.check(UE_PARTS, "UE_LOG clear")
    await partial_write(env, checks, line, key, rng, wid=2)
    checks.take(SOURCE_FILL, key=key, count=1)
    seen = await checks.check(UE_PARTS, "fill after UE_LOG clear")
    assert line_of_log_address(seen["ue_addr"], config) == line
    env.device.clear_corruptions()

    # The poisoned line reads as uncorrectable, with S1 zero in the logged syndrome
    await checks.clear_log(CLEAR_UE_LOG | CLEAR_UE_COUNT)
    read = await read_line(env, line, rid=4, resp={RESP_SLVERR})
    result = checks.take(SOURCE_HOST, key=key, count=1)[0].result
    assert result.ue and result.syndrome & 0xFF == 0
    await checks.check(UE_PARTS, "read of the poisoned line")
    await checks.check_irq("end of test")
    await env.drain()


@cocotb.test()
async def test_ecc_poison_rules(dut):
    env, checks = await start(dut)
    rng = random.Random(SEED + 130)
    config = env.config
    line = own_line(config, 3, 0x0700)
    data = rng.randbytes(64)
    key = plant(env, line, data)
    break_two_devices(env, rng, key, data, (1, 5))

    # A read that waits on a partial entry whose fill is uncorrectable gets SLVERR
    since = env.cycle
    write = env.write(line_addr(line), rng.randbytes(64), strb=0x0000_FFFF_0000_00FF, wid=1)
    await env.wait([write], limit=READ_LIMIT)
    read = env.read(line_addr(line), rid=2, resp={RESP_SLVERR})
    await env.wait([read], limit=READ_LIMIT)
    wr_cycle = await checks.wait_for_write(key, since)
    assert read.accept_cycle < wr_cycle, "the read was accepted after the entry's WR, so it did not wait on the fill"
    fills = checks.take(SOURCE_FILL, key=key, count=1)
    assert fills[0].cycle < wr_cycle
    await checks.check(UE_PARTS, "poisoning fill")
    assert_poisoned(env, key, "after the poisoning fill")
    env.device.clear_corruptions()

    # Reads of the poisoned line
    await checks.clear_status(INT_UE | INT_POISONED_FILL)
    read = await read_line(env, line, rid=2, resp={RESP_SLVERR})
    checks.take(SOURCE_HOST, key=key, count=1)
    await checks.check(UE_PARTS, "read of the poisoned line")

    # Two partial writes in separate entries that cover the line between them leave it poisoned
    await checks.clear_status(INT_UE)
    mask = rng.randrange(1, STRB_ALL)
    for part in (mask, STRB_ALL ^ mask):
        await partial_write(env, checks, line, key, rng, strb=part, wid=1)
        checks.take(SOURCE_FILL, key=key, count=1)
        assert_poisoned(env, key, "after a partial write in its own entry")
    await checks.check(UE_PARTS, "partial writes in separate entries")
    read = await read_line(env, line, rid=2, resp={RESP_SLVERR})
    checks.take(SOURCE_HOST, key=key, count=1)

    # One full-line write clears the poison without a fill
    since = env.cycle
    full = env.write(line_addr(line), rng.randbytes(64), wid=1)
    await env.wait([full], limit=READ_LIMIT)
    await checks.wait_for_write(key, since)
    checks.take(SOURCE_FILL, key=key, count=0)
    assert_clean(env, key, full.data, "after a full-line write")
    read = await read_line(env, line, rid=2)
    assert read.responses == [RESP_OKAY] and read.data == full.data
    checks.take(SOURCE_HOST, key=key, count=1)
    await checks.check(UE_PARTS, "full-line write")

    # Poisoned again by a fill
    break_two_devices(env, rng, key, full.data, (0, 4))
    await partial_write(env, checks, line, key, rng, wid=1)
    checks.take(SOURCE_FILL, key=key, count=1)
    assert_poisoned(env, key, "after the second poisoning fill")
    heal(env, key)

    # Two partial writes merged into one entry that cover the line write it clean
    await checks.clear_status(INT_UE | INT_POISONED_FILL)
    since = env.cycle
    mask = rng.randrange(1, STRB_ALL)
    first = env.write(line_addr(line), rng.randbytes(64), strb=mask, wid=1)
    second = env.write(line_addr(line), rng.randbytes(64), strb=STRB_ALL ^ mask, wid=1)
    await env.wait([first, second], limit=READ_LIMIT)
    await checks.wait_for_write(key, since)
    assert len(checks.recorder.writes_of(key, since)) == 1, "the two partial writes did not merge into one entry"
    covered = merge(first.data, second.data, second.strb)
    assert_clean(env, key, covered, "after two merged partial writes")

    # The discarded fill is still classified, so it counts and logs as uncorrectable
    checks.take(SOURCE_FILL, key=key, fill=False)
    await checks.check(("ue_count", "ue_info", "ue_addr"), "merged partial writes")
    read = await read_line(env, line, rid=2)
    assert read.responses == [RESP_OKAY] and read.data == covered
    checks.take(SOURCE_HOST, key=key, count=1)
    await env.drain()


# INTERRUPTS


async def uncorrectable_read(env, checks, line, key):
    read = await read_line(env, line, rid=5, resp={RESP_SLVERR})
    checks.take(SOURCE_HOST, key=key, count=1)
    return read


async def corrected_reads(env, checks, line, key, count):
    reads = [env.read(line_addr(line), rid=6) for _ in range(count)]
    await env.wait(reads, limit=READ_LIMIT)
    taken = checks.take(SOURCE_HOST, key=key, count=count)
    assert all(read.result.ce for read in taken)


@cocotb.test()
async def test_ecc_interrupt_enables(dut):
    env, checks = await start(dut)
    rng = random.Random(SEED + 140)
    config = env.config
    await checks.set_enable(0)

    ue_line = own_line(config, 1, 0x0900)
    ue_data = rng.randbytes(64)
    ue_key = plant(env, ue_line, ue_data)
    ce_line = own_line(config, 2, 0x0900)
    ce_data = rng.randbytes(64)
    ce_key = plant(env, ce_line, ce_data)
    env.device.corrupt(7, "random", address=ce_key)
    fill_line = own_line(config, 3, 0x0900)
    fill_data = rng.randbytes(64)
    fill_key = plant(env, fill_line, fill_data)
    await checks.set_threshold(2)

    async def ue_event():
        break_two_devices(env, rng, ue_key, ue_data, (0, 9))
        await uncorrectable_read(env, checks, ue_line, ue_key)
        heal(env, ue_key)

    async def threshold_event():
        await corrected_reads(env, checks, ce_line, ce_key, 2)

    async def fill_event():
        break_two_devices(env, rng, fill_key, fill_data, (2, 3))
        await partial_write(env, checks, fill_line, fill_key, rng, wid=3)
        checks.take(SOURCE_FILL, key=fill_key, count=1)
        heal(env, fill_key)

    cases = [
        ("UE", INT_UE, INT_UE, ue_event),
        ("CE_THRESHOLD", INT_CE_THRESHOLD, INT_CE_THRESHOLD, threshold_event),
        ("POISONED_FILL", INT_POISONED_FILL, INT_UE | INT_POISONED_FILL, fill_event),
    ]
    for name, bit, raised, event in cases:
        # The event with every other bit enabled leaves irq low
        await checks.set_enable(0xF & ~raised)
        mark = env.cycle
        await event()
        await checks.check(("int_status",), f"{name} event")
        assert checks.model.int_status == raised
        assert not checks.irq.high_since(mark), f"{name}: irq high with the bit disabled"

        # Enabling the bit raises irq, disabling it lowers irq again
        await checks.set_enable(bit)
        await checks.check_irq(f"{name} enabled")
        await checks.set_enable(0xF & ~raised)
        await checks.check_irq(f"{name} disabled")
        await checks.set_enable(bit)
        await checks.check_irq(f"{name} enabled again")

        # Writing 0, or 1 to the other bits, leaves the bit set
        await env.reg_write(REG_INT_STATUS, 0)
        await checks.check(("int_status",), f"{name} after writing 0")
        await checks.clear_status(0xF & ~bit)
        await checks.check(("int_status",), f"{name} after clearing the other bits")
        await checks.check_irq(f"{name} after clearing the other bits")
        await checks.clear_status(bit)
        await checks.check(("int_status",), f"{name} cleared")
        await checks.check_irq(f"{name} cleared")
        assert value_of(dut.irq) == 0

    # PHY_FATAL, with a fill lost to it logged as uncorrectable without poisoning its line
    await checks.clear_log(CLEAR_ALL)
    await checks.set_enable(INT_CE_THRESHOLD | INT_POISONED_FILL)
    mark = env.cycle
    env.device.drop_read(0)
    write = env.write(line_addr(fill_line), rng.randbytes(64), strb=0xFF00, wid=3)
    await env.wait([write], limit=READ_LIMIT)
    behind = env.read(line_addr(fill_line), rid=7, resp={RESP_SLVERR})
    await env.wait([behind], limit=READ_LIMIT)
    env.device.stop_refresh()
    reads = checks.take(SOURCE_FILL, key=fill_key, count=1)
    assert reads[0].burst is None
    await env.cycles(20)
    checks.model.int_status |= INT_PHY_FATAL
    await checks.check(UE_PARTS, "fill lost to a fatal PHY error")
    assert await env.reg_read(REG_STATUS) & STATUS_PHY_FATAL
    assert not checks.irq.high_since(mark), "irq high with PHY_FATAL and UE disabled"
    await checks.set_enable(INT_PHY_FATAL)
    await checks.check_irq("PHY_FATAL enabled")


@cocotb.test()
async def test_ecc_clear_meets_event(dut):
    """Sweeps an uncorrectable read across the landing cycle of an INT_STATUS.UE clear."""
    env, checks = await start(dut)
    rng = random.Random(SEED + 150)
    config = env.config
    line = own_line(config, 5, 0x0B00)
    data = rng.randbytes(64)
    key = plant(env, line, data)
    break_two_devices(env, rng, key, data, (4, 8))
    await checks.set_enable(INT_UE)

    # irq rises a fixed number of cycles after an uncorrectable burst while the bit is clear
    await checks.clear_status(INT_UE)
    mark = env.cycle
    await uncorrectable_read(env, checks, line, key)
    await env.cycles(10)
    burst = checks.recorder.reads_of(key)[-1].due
    rises = [cycle for cycle, value in checks.irq.changes_since(mark) if value]
    assert len(rises) == 1, f"irq changes {checks.irq.changes_since(mark)}"
    latency = rises[0] - burst
    assert 0 < latency < 32, f"irq rose {latency} cycles after the uncorrectable burst"
    cocotb.log.info("irq rises %d cycles after an uncorrectable burst", latency)

    async def trial(lead, settle):
        """The read goes out lead cycles ahead of the clear. Returns where the event fell against the clear."""
        if not checks.model.int_status & INT_UE:
            await uncorrectable_read(env, checks, line, key)
            await env.cycles(latency + 2)
        assert value_of(dut.irq) == 1
        await env.cycles(40 + settle)
        mark = env.cycle
        read = cocotb.start_soon(uncorrectable_read(env, checks, line, key))
        await env.cycles(lead)
        clear = cocotb.start_soon(env.reg_write(REG_INT_STATUS, INT_UE))
        await read
        await clear
        await env.cycles(latency + 4)
        burst = checks.recorder.reads_of(key)[-1].due
        event_irq = burst + latency
        changes = checks.irq.changes_since(mark)
        falls = [cycle for cycle, value in changes if not value]
        rises = [cycle for cycle, value in changes if value]
        status = await env.reg_read(REG_INT_STATUS) & INT_UE
        checks.model.int_status = status
        what = f"lead {lead}: burst in cycle {burst}, irq changes {changes}, INT_STATUS.UE {status}"
        cocotb.log.info("%s", what)
        if not falls:
            assert status, what
            return "same"
        fall = falls[0]
        assert event_irq != fall or rises, f"{what}: the event in the cycle of the clear was lost"
        if event_irq < fall:
            assert not rises and not status, f"{what}: event before the clear"
            return "before"
        assert rises == [event_irq] and status, f"{what}: event after the clear"
        return "after"

    # A coarse sweep finds the lead at which the event moves ahead of the clear. The clear lands on the pclk grid,
    # so the fine trials vary the start phase to place the event in the cycle of the clear.
    coarse = {lead: await trial(lead, 0) for lead in range(0, SWEEP_LEADS, 2)}
    flips = [lead for lead in coarse if coarse[lead] == "after" and coarse.get(lead + 2) == "before"]
    assert flips or "same" in coarse.values(), f"no lead puts the event ahead of the clear: {coarse}"
    outcomes = list(coarse.values())
    for attempt in range(SWEEP_FINE_TRIALS if flips else 0):
        if "same" in outcomes:
            break
        outcomes.append(await trial(flips[0] + attempt % 3, attempt // 3))
    counts = {name: outcomes.count(name) for name in ("before", "same", "after")}
    cocotb.log.info("event before, in and after the cycle of the clear: %s", counts)
    assert all(counts.values()), f"the sweep did not reach every case: {counts}"


@cocotb.test()
async def test_ecc_threshold_and_log_clear(dut):
    env, checks = await start(dut)
    rng = random.Random(SEED + 160)
    config = env.config
    ce_line = own_line(config, 6, 0x0D00)
    ce_data = rng.randbytes(64)
    ce_key = plant(env, ce_line, ce_data)
    env.device.corrupt(3, "random", address=ce_key)
    ue_line = own_line(config, 7, 0x0D00)
    ue_data = rng.randbytes(64)
    ue_key = plant(env, ue_line, ue_data)

    # A threshold of 0 never fires
    await corrected_reads(env, checks, ce_line, ce_key, 3)
    await checks.check(("ce_count", "int_status"), "threshold 0")

    # A threshold at or below the count does not fire until the count is cleared and reaches it again
    for threshold in (3, 2):
        await checks.set_threshold(threshold)
        await corrected_reads(env, checks, ce_line, ce_key, 2)
        await checks.check(("ce_count", "int_status"), f"threshold {threshold} at or below the count")
    await checks.clear_log(CLEAR_CE_COUNT)
    await corrected_reads(env, checks, ce_line, ce_key, 1)
    await checks.check(("ce_count", "int_status"), "one read after the clear")
    await corrected_reads(env, checks, ce_line, ce_key, 1)
    await checks.check(("ce_count", "int_status"), "threshold reached")
    assert checks.model.int_status == INT_CE_THRESHOLD

    # Once per crossing
    await checks.clear_status(INT_CE_THRESHOLD)
    await corrected_reads(env, checks, ce_line, ce_key, 3)
    await checks.check(("ce_count", "int_status"), "past the threshold")
    await checks.set_threshold(7)
    await corrected_reads(env, checks, ce_line, ce_key, 2)
    await checks.check(("ce_count", "int_status"), "raised threshold reached")
    assert checks.model.int_status == INT_CE_THRESHOLD
    await checks.clear_status(INT_CE_THRESHOLD)
    await checks.set_threshold(0)

    # Each part of ECC_LOG_CLEAR alone
    break_two_devices(env, rng, ue_key, ue_data, (5, 6))
    await uncorrectable_read(env, checks, ue_line, ue_key)
    await uncorrectable_read(env, checks, ue_line, ue_key)
    await checks.check(what="log filled")
    for part in (CLEAR_CE_COUNT, CLEAR_UE_COUNT, CLEAR_CE_LOG, CLEAR_UE_LOG):
        await checks.clear_log(part)
        await checks.check(what=f"ECC_LOG_CLEAR {part:#x}")
        await corrected_reads(env, checks, ce_line, ce_key, 1)
        await uncorrectable_read(env, checks, ue_line, ue_key)
        await checks.check(what=f"ECC_LOG_CLEAR {part:#x} then one read of each kind")
    assert await env.reg_read(REG_ECC_CE_THRESHOLD) == 0
    env.device.clear_corruptions()
    await env.drain()


# RESETS


@cocotb.test()
async def test_ecc_core_reset_clears_log(dut):
    env, checks = await start(dut)
    rng = random.Random(SEED + 170)
    config = env.config
    ce_line = own_line(config, 8, 0x0F00)
    ce_data = rng.randbytes(64)
    ce_key = plant(env, ce_line, ce_data)
    env.device.corrupt(0, "stuck", value=stuck_value(rng, clean_slice(ce_data, 0), 0), address=ce_key)
    ue_line = own_line(config, 9, 0x0F00)
    ue_data = rng.randbytes(64)
    ue_key = plant(env, ue_line, ue_data)
    break_two_devices(env, rng, ue_key, ue_data, (7, 9))

    # Every part of the log and every INT_STATUS bit set
    await checks.set_threshold(1)
    await corrected_reads(env, checks, ce_line, ce_key, 1)
    await partial_write(env, checks, ue_line, ue_key, rng, wid=1)
    checks.take(SOURCE_FILL, key=ue_key, count=1)
    await uncorrectable_read(env, checks, ue_line, ue_key)

    # A read lost to a fatal PHY error
    env.device.drop_read(0)
    lost_line = own_line(config, 10, 0x0F00)
    await read_line(env, lost_line, rid=2, resp={RESP_SLVERR})
    env.device.stop_refresh()
    checks.take(SOURCE_HOST, key=config.decode(lost_line), count=1)
    checks.model.int_status |= INT_PHY_FATAL
    await env.cycles(20)
    await checks.check(what="before the APB reset")
    assert await env.reg_read(REG_STATUS) & STATUS_PHY_FATAL

    # An APB reset alone keeps the log
    await env.apb_reset()
    await checks.check(what="after an APB reset")
    await checks.check_irq("after an APB reset")

    # A core reset clears it, with the threshold and the enables
    await env.core_reset()
    env.tlm = Tlm()
    checks.model.reset()
    checks.recorder.new_reads()
    await checks.check(what="after a core reset")
    assert await env.reg_read(REG_ECC_CE_THRESHOLD) == 0
    assert await env.reg_read(REG_INT_ENABLE) == 0
    assert await env.reg_read(REG_STATUS) & STATUS_PHY_FATAL == 0
    assert value_of(dut.irq) == 0

    # The first uncorrectable read after the reset fills the log afresh
    await env.bring_up()
    checks.model.int_enable = 0xF
    env.tlm.preload(ce_line, ce_data)
    await uncorrectable_read(env, checks, ue_line, ue_key)
    await corrected_reads(env, checks, ce_line, ce_key, 1)
    await checks.check(what="first reads after the core reset")
    await checks.check_irq("first reads after the core reset")
    await env.drain()


# SATURATION


@cocotb.test()
async def test_ecc_ce_count_saturates(dut):
    """Corrected host reads at the data-bus rate carry ECC_CE_COUNT to 65,535, where it stays."""
    # The longest tREFI the register holds leaves fewer refresh gaps in the read stream, so the count saturates in
    # fewer cycles
    config = Config(timing=Timing(t_refi=0xFFFF))
    env = await lean_bring_up(dut, config, [(REG_ECC_CE_THRESHOLD, COUNT_MAX), (REG_INT_ENABLE, 0xF)])
    rng = random.Random(SEED + 2000)

    # Every RD gets the same burst, a line with one device damaged
    data = rng.randbytes(64)
    slices = ecc_ref.device_slices(ecc_ref.encode_line(data))
    damaged = 6
    slices[damaged] ^= 0x0F0F_0000_00F0_0003
    burst = ecc_ref.burst_from_slices(slices)
    decoded = ecc_ref.decode_burst(burst)
    assert decoded.ce and decoded.device == damaged and decoded.data == data
    responder = ReadResponder(dut, config.timing, burst)

    # Row hits over the eight bank groups of one bank, so reads go out once a cycle
    addresses = [config.encode(0, number % 8, 0, 0x40, number // 8) << 6 for number in range(8 * 128)]

    def address(number):
        return addresses[number % len(addresses)]

    dut.s_axi_arid.value = 0
    dut.s_axi_arlen.value = 0
    dut.s_axi_arsize.value = 6
    dut.s_axi_arburst.value = 1
    dut.s_axi_aruser.value = 0
    state = {"cycle": 0, "returned": 0, "accepted": 0, "irq_at": None}

    # Port reads per cycle kept to those the checks need
    edge = RisingEdge(dut.clk)
    rvalid = dut.s_axi_rvalid
    arready = dut.s_axi_arready
    araddr = dut.s_axi_araddr
    irq = dut.irq

    async def run(reads, limit):
        """Sends reads back to back and answers every RD until that many R beats have come back."""
        first = state["returned"]
        sent = 0
        araddr.value = address(state["accepted"])
        dut.s_axi_arvalid.value = 1
        presenting = True
        cycle = state["cycle"]
        while state["returned"] - first < reads:
            await edge
            cycle += 1
            responder.step(cycle)

            if value_of(rvalid):
                state["returned"] += 1
                if state["returned"] % 4096 == 1:
                    assert int(dut.s_axi_rresp.value) == RESP_OKAY, f"R beat {state['returned']} not OKAY"
                    assert int(dut.s_axi_rdata.value).to_bytes(64, "little") == data, "R beat not corrected"
            if state["irq_at"] is None and value_of(irq):
                state["irq_at"] = responder.bursts
            if presenting and value_of(arready):
                state["accepted"] += 1
                sent += 1
                if sent < reads:
                    araddr.value = address(state["accepted"])
                else:
                    dut.s_axi_arvalid.value = 0
                    presenting = False
            assert cycle < limit, f"{state['returned'] - first} of {reads} reads returned by cycle {cycle}"
        state["cycle"] = cycle
        for _ in range(8):
            await RisingEdge(dut.clk)
        state["cycle"] += 8

    # A few hundred past saturation, so that a count that wrapped would show
    env.pclk_clock.stop()
    await run(COUNT_MAX + 200, 4 * COUNT_MAX)
    env.pclk_clock.start(start_high=False)
    cocotb.log.info("%d corrected reads in %d cycles, irq high after %s bursts", state["returned"], state["cycle"],
                    state["irq_at"])
    assert responder.bursts == state["returned"]
    assert (await env.apb_access(REG_ECC_CE_COUNT, False))[1] == COUNT_MAX, "ECC_CE_COUNT not saturated"
    assert (await env.apb_access(REG_ECC_UE_COUNT, False))[1] == 0
    info = (await env.apb_access(REG_ECC_CE_INFO, False))[1]
    assert info & 1 and (info >> 1) & 3 == SOURCE_HOST and (info >> 4) & 0xF == damaged, f"ECC_CE_INFO {info:#x}"
    status = (await env.apb_access(REG_INT_STATUS, False))[1]
    assert status == INT_CE_THRESHOLD, f"INT_STATUS {status:#x} after the count reached the threshold"

    # The decoder and the log take a few cycles, so irq may rise a little after the burst that reached the threshold
    assert COUNT_MAX <= state["irq_at"] <= COUNT_MAX + 16, f"irq rose after {state['irq_at']} corrected bursts"

    # A saturated count never fires again
    await env.apb_access(REG_INT_STATUS, True, INT_CE_THRESHOLD)
    await run(100, state["cycle"] + 2000)
    assert (await env.apb_access(REG_ECC_CE_COUNT, False))[1] == COUNT_MAX
    assert (await env.apb_access(REG_INT_STATUS, False))[1] == 0, "CE_THRESHOLD fired again at a saturated count"
