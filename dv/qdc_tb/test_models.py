import random
from dataclasses import replace

import pytest

from . import ecc_ref, part_model
from .device_model import (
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
    Command,
    DeviceModel,
    DeviceViolation,
    Timing,
)
from .tlm import RESP_OKAY, ModelMismatch, Tlm

# ECC REFERENCE

# g(x) = (x + alpha)(x + alpha^2) = x^2 + 0x06 x + 0x08
GENERATOR = (0x06, 0x08)


def parity_by_division(message):
    """Check symbols [c1, c0] of m(x) x^2 mod g(x), by long division."""
    high, low = 0, 0
    for symbol in message:
        feedback = symbol ^ high
        high = low ^ ecc_ref.gf_mul(feedback, GENERATOR[0])
        low = ecc_ref.gf_mul(feedback, GENERATOR[1])
    return [high, low]


def test_known_codeword():
    word = ecc_ref.encode_codewords(bytes(range(1, 9)) + bytes(56))[0]
    assert word == [1, 2, 3, 4, 5, 6, 7, 8, 106, 140]
    assert parity_by_division(range(1, 9)) == [106, 140]
    assert ecc_ref.encode_codewords_galois(bytes(range(1, 9)) + bytes(56))[0] == word


def test_encoder_matches_galois():
    rng = random.Random(4)
    for _ in range(20):
        line = bytes(rng.randrange(256) for _ in range(64))
        assert ecc_ref.encode_codewords(line) == ecc_ref.encode_codewords_galois(line)


def test_encoder_matches_division():
    rng = random.Random(3)
    for _ in range(50):
        line = bytes(rng.randrange(256) for _ in range(64))
        for k, word in enumerate(ecc_ref.encode_codewords(line)):
            assert word[:8] == list(line[8 * k : 8 * k + 8])
            assert word[8:] == parity_by_division(word[:8])
            assert ecc_ref.syndromes(word) == (0, 0)


def test_layout_of_one_byte():
    for j in (0, 7, 8, 21, 63):
        line = bytearray(64)
        line[j] = 0xAB
        slices = ecc_ref.device_slices(ecc_ref.encode_line(bytes(line)))
        k, dev = divmod(j, 8)
        burst = ecc_ref.encode_line(bytes(line))
        beat_low = (burst >> (40 * (2 * k))) & 0xFFFFFFFFFF
        beat_high = (burst >> (40 * (2 * k + 1))) & 0xFFFFFFFFFF
        assert (beat_low >> (4 * dev)) & 0xF == 0xB
        assert (beat_high >> (4 * dev)) & 0xF == 0xA
        assert (slices[dev] >> (8 * k)) & 0xFF == 0xAB
        assert ecc_ref.line_of_burst(burst) == bytes(line)


def test_check_devices_on_cb():
    line = bytes(range(64))
    burst = ecc_ref.encode_line(line)
    words = ecc_ref.encode_codewords(line)
    beat = burst & 0xFFFFFFFFFF
    assert (beat >> 32) & 0xF == words[0][8] & 0xF
    assert (beat >> 36) & 0xF == words[0][9] & 0xF


@pytest.mark.parametrize("device", range(10))
def test_single_device_corrected(device):
    rng = random.Random(device)
    line = bytes(rng.randrange(256) for _ in range(64))
    slices = ecc_ref.device_slices(ecc_ref.encode_line(line))
    for pattern in (0, (1 << 64) - 1, rng.randrange(1, 1 << 64)):
        broken = list(slices)
        broken[device] = pattern if pattern != slices[device] else pattern ^ 1
        result = ecc_ref.decode_burst(ecc_ref.burst_from_slices(broken))
        assert result.ce and not result.ue
        assert result.device == device
        assert result.data == line


def test_two_devices_uncorrectable():
    rng = random.Random(11)
    for first in range(10):
        for second in range(first + 1, 10):
            line = bytes(rng.randrange(256) for _ in range(64))
            slices = ecc_ref.device_slices(ecc_ref.encode_line(line))
            slices[first] ^= rng.randrange(1, 1 << 64)
            slices[second] ^= rng.randrange(1, 1 << 64)
            result = ecc_ref.decode_burst(ecc_ref.burst_from_slices(slices))
            assert result.ue


def test_poison_uncorrectable():
    line = bytes(range(64))
    burst = ecc_ref.encode_line(line, poison=True)
    for word in ecc_ref.codewords_from_slices(ecc_ref.device_slices(burst)):
        s1, s2 = ecc_ref.syndromes(word)
        assert s1 == 0 and s2 != 0
    result = ecc_ref.decode_burst(burst)
    assert result.ue and not result.ce


def test_decode_matches_galois():
    rng = random.Random(5)
    for _ in range(4):
        line = bytes(rng.randrange(256) for _ in range(64))
        slices = ecc_ref.device_slices(ecc_ref.encode_line(line))
        device = rng.randrange(10)
        slices[device] ^= rng.randrange(1, 1 << 64)
        words = ecc_ref.codewords_from_slices(ecc_ref.device_slices(ecc_ref.burst_from_slices(slices)))
        field, code = ecc_ref.galois_code()
        for word in words:
            padded = field([0] * 245 + word)
            corrected = code.decode(padded, output="codeword")
            assert list(int(x) for x in corrected[245:253]) == list(line[8 * words.index(word) :][:8])
        assert ecc_ref.decode_burst(ecc_ref.burst_from_slices(slices)).data == line


# DEVICE MODEL

FAST = Timing(t_refi=4000, t_rfc=80, t_rfcsb=40)


def command(cycle, slot, code, lane=None, rank=0, bg=0, ba=0, row=0, col=0, ap=0):
    if lane is None:
        lane = {CMD_RD: 0, CMD_WR: 0, CMD_ACT: 1, CMD_PRE: 1}.get(code, 3)
    return Command(cycle, slot, lane, code, rank, bg, ba, row, col << 4, ap)


def started_model(timing=FAST, **kwargs):
    model = DeviceModel(timing, **kwargs)
    model.step(0, [command(0, 0, CMD_PREAB, rank=0), command(0, 2, CMD_PREAB, rank=1)])
    return model


def idle(model, first, last):
    for cycle in range(first, last):
        model.step(cycle, [])


def test_legal_write_then_read():
    model = started_model()
    idle(model, 1, 10)
    model.step(10, [command(10, 0, CMD_ACT, row=5)])
    idle(model, 11, 16)
    model.step(16, [command(16, 3, CMD_WR, row=5, col=9)])
    line = bytes(range(64))
    burst = ecc_ref.encode_line(line)
    due = 16 + (3 + FAST.cwl) // 8
    idle(model, 17, due)
    model.step(due, [], wrdata=((3 + FAST.cwl) % 8, burst))
    read_cycle = due + 8
    model.step(read_cycle, [command(read_cycle, 1, CMD_RD, row=5, col=9)])
    arrival = read_cycle + (1 + FAST.cl) // 8 + FAST.phy_rd_lat
    for cycle in range(read_cycle + 1, arrival + 2):
        returned = model.read_burst(cycle)
        if cycle == arrival:
            assert returned == burst
        else:
            assert returned is None
        model.step(cycle, [])
    assert model.stored_burst((0, 0, 0, 5, 9)) == burst


def test_trcd_violation():
    model = started_model()
    idle(model, 1, 10)
    model.step(10, [command(10, 0, CMD_ACT, row=5)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(14, [command(14, 0, CMD_RD, row=5)])  # 32 clocks after ACT, tRCD 42
    assert caught.value.rule == "tRCD"


# With the reference timing tFAW equals four tRRD_S and never binds, so these use a longer window.
WIDE_FAW = Timing(t_refi=4000, t_rfc=80, t_rfcsb=40, t_faw=40)


def test_tfaw_violation():
    model = started_model(WIDE_FAW)
    for cycle, bg in zip(range(10, 14), range(4)):
        model.step(cycle, [command(cycle, 0, CMD_ACT, bg=bg)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(14, [command(14, 7, CMD_ACT, bg=4)])  # 39 clocks after the first
    assert caught.value.rule == "tFAW"


def test_tfaw_exact():
    model = started_model(WIDE_FAW)
    for cycle, bg in zip(range(10, 14), range(4)):
        model.step(cycle, [command(cycle, 0, CMD_ACT, bg=bg)])
    model.step(14, [command(14, 4, CMD_ACT, rank=1, bg=0)])
    model.step(15, [command(15, 0, CMD_ACT, bg=4)])  # 40 clocks after the first, allowed
    assert model.rank_switches_in_faw == 2


def test_rank_switch_in_faw_counted():
    model = started_model()
    idle(model, 1, 10)
    model.step(10, [command(10, 0, CMD_ACT, rank=0, bg=0), command(10, 2, CMD_ACT, lane=2, rank=1, bg=0)])
    model.step(11, [command(11, 0, CMD_ACT, rank=0, bg=1), command(11, 2, CMD_ACT, lane=2, rank=1, bg=1)])
    assert model.rank_switches_in_faw >= 1


def test_refresh_deadline_violation():
    model = started_model()
    limit = (FAST.postpone_max + 1) * FAST.t_refi // 8
    with pytest.raises(DeviceViolation) as caught:
        idle(model, 1, limit + 2)
    assert caught.value.rule == "refresh_deadline"


def test_refresh_deadline_within_cycle():
    boundary = (FAST.postpone_max + 1) * FAST.t_refi // 8

    # The refresh at the deadline's own clock is in time, and one clock later it is late
    model = started_model()
    idle(model, 1, boundary - 10)
    refresh_at(model, boundary - 10, CMD_REFAB, ranks=(1,))
    idle(model, boundary - 9, boundary)
    refresh_at(model, boundary, CMD_REFAB, ranks=(0,))

    model = started_model()
    idle(model, 1, boundary - 10)
    refresh_at(model, boundary - 10, CMD_REFAB, ranks=(1,))
    idle(model, boundary - 9, boundary)
    with pytest.raises(DeviceViolation) as caught:
        model.step(boundary, [command(boundary, 1, CMD_REFAB, rank=0)])
    assert caught.value.rule == "refresh_deadline"
    assert "rank 0 bank set 0" in str(caught.value)


def test_refresh_keeps_deadline():
    model = started_model()
    cycle = 1
    for _ in range(8):
        target = cycle + FAST.t_refi // 8
        idle(model, cycle, target)
        model.step(target, [command(target, 0, CMD_REFAB, rank=0), command(target, 4, CMD_REFAB, rank=1)])
        cycle = target + 1
    assert model.refreshes(0) == 8


def test_refresh_needs_closed_bank():
    model = started_model()
    idle(model, 1, 10)
    model.step(10, [command(10, 0, CMD_ACT)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(40, [command(40, 0, CMD_REFAB)])
    assert caught.value.rule == "refresh_bank_open"


def test_command_during_trfc():
    model = started_model()
    idle(model, 1, 10)
    model.step(10, [command(10, 0, CMD_REFAB)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(15, [command(15, 0, CMD_ACT)])
    assert caught.value.rule == "tRFC"


def test_column_to_wrong_row_and_closed_bank():
    model = started_model()
    idle(model, 1, 10)
    with pytest.raises(DeviceViolation) as caught:
        model.step(10, [command(10, 0, CMD_RD)])
    assert caught.value.rule == "column_closed_bank"
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT, row=3)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(20, [command(20, 0, CMD_RD, row=4)])
    assert caught.value.rule == "column_wrong_row"


def test_auto_precharge_then_act():
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT, row=3)])
    model.step(20, [command(20, 0, CMD_RD, row=3, ap=1)])
    # RDA at clock 160 precharges at max(180, 80 + 84) = 180, so ACT needs 222.
    with pytest.raises(DeviceViolation) as caught:
        model.step(27, [command(27, 0, CMD_ACT, row=4)])
    assert caught.value.rule == "tRP"


def test_command_bus_clash():
    model = started_model()
    with pytest.raises(DeviceViolation) as caught:
        model.step(10, [command(10, 3, CMD_ACT, bg=0), command(10, 4, CMD_ACT, lane=2, rank=1)])
    assert caught.value.rule == "command_bus"


def test_rank_to_rank_gap():
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT, rank=0), command(10, 2, CMD_ACT, lane=2, rank=1)])
    model.step(20, [command(20, 0, CMD_RD, rank=0)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(21, [command(21, 1, CMD_RD, rank=1)])  # starts 9 clocks later, tRTRS needs 10
    assert caught.value.rule == "tRTRS"


def test_write_data_checks():
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT)])
    model.step(20, [command(20, 0, CMD_WR)])
    with pytest.raises(DeviceViolation) as caught:
        idle(model, 21, 30)
    assert caught.value.rule == "write_data_missing"
    model = started_model()
    with pytest.raises(DeviceViolation) as caught:
        model.step(5, [], wrdata=(0, 0))
    assert caught.value.rule == "write_data_unexpected"


def test_phy_ready_rule():
    model = started_model()
    with pytest.raises(DeviceViolation) as caught:
        model.step(10, [command(10, 0, CMD_ACT)], phy_ready_before=False)
    assert caught.value.rule == "phy_ready"


def test_corruption_and_delay():
    model = started_model()
    line = bytes(range(64))
    burst = ecc_ref.encode_line(line)
    model.store_burst((0, 0, 0, 0, 0), burst)
    model.corrupt(3, "stuck", 0)
    model.delay_read(0, 2)
    model.step(10, [command(10, 0, CMD_ACT)])
    model.step(20, [command(20, 0, CMD_RD)])
    due = 20 + FAST.cl // 8 + FAST.phy_rd_lat
    for cycle in range(21, due + 2):
        assert model.read_burst(cycle) is None
    returned = model.read_burst(due + 2)
    result = ecc_ref.decode_burst(returned)
    assert result.ce and result.device == 3 and result.data == line


# SAME-BANK REFRESH, RFM AND PRECHARGE SPACING


def test_presb_then_refsb():
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT, bg=3, ba=2, row=7)])
    model.step(11, [command(11, 0, CMD_ACT, bg=5, ba=1, row=9)])
    model.step(22, [command(22, 0, CMD_PRESB, ba=2)])
    model.step(28, [command(28, 0, CMD_REFSB, ba=2)])  # 48 clocks after PREsb, tRP 42

    # Set 1 still has its row open and is not blocked; set 2 is busy for tRFCsb
    model.step(29, [command(29, 0, CMD_RD, bg=5, ba=1, row=9)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(30, [command(30, 0, CMD_ACT, bg=0, ba=2)])
    assert caught.value.rule == "tRFCsb"
    assert model.set_refreshes(0, 2) == 1 and model.set_refreshes(0, 1) == 0


def test_refsb_after_tRFCsb():
    model = started_model()
    model.step(10, [command(10, 0, CMD_REFSB, ba=3)])
    model.step(15, [command(15, 0, CMD_ACT, bg=7, ba=3)])  # 40 clocks later, tRFCsb 40


def test_refsb_needs_closed_set():
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT, bg=6, ba=1)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(30, [command(30, 0, CMD_REFSB, ba=1)])
    assert caught.value.rule == "refresh_bank_open"


def test_refsb_needs_trp():
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT, bg=6, ba=1)])
    model.step(22, [command(22, 0, CMD_PRESB, ba=1)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(27, [command(27, 0, CMD_REFSB, ba=1)])  # 40 clocks after PREsb
    assert caught.value.rule == "tRP"


def test_presb_respects_tras():
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT, bg=2, ba=0)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(15, [command(15, 0, CMD_PRESB, ba=0)])
    assert caught.value.rule == "tRAS"


def test_rfmab_like_refab():
    model = started_model()
    model.step(10, [command(10, 0, CMD_ACT, rank=1)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(30, [command(30, 0, CMD_RFMAB, rank=1)])
    assert caught.value.rule == "refresh_bank_open"
    model = started_model()
    model.step(10, [command(10, 0, CMD_RFMAB, rank=1)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(15, [command(15, 0, CMD_ACT, rank=1, bg=4)])  # 40 clocks, tRFC 80
    assert caught.value.rule == "tRFC"
    assert model.refreshes(1) == 0, "RFMab counted as a refresh"


def test_rfmsb_blocks_its_set():
    model = started_model()
    model.step(10, [command(10, 0, CMD_RFMSB, ba=0)])
    model.step(11, [command(11, 0, CMD_ACT, bg=0, ba=1)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(12, [command(12, 0, CMD_ACT, lane=2, bg=5, ba=0)])
    assert caught.value.rule == "tRFCsb"


@pytest.mark.parametrize("first,second", [(CMD_PRE, CMD_PRESB), (CMD_PRESB, CMD_PREAB), (CMD_PREAB, CMD_PRE)])
def test_tppd_between_precharges(first, second):
    model = started_model()
    model.step(10, [command(10, 0, first, ba=1), command(10, 2, second, ba=2)])
    model = started_model()
    with pytest.raises(DeviceViolation) as caught:
        model.step(10, [command(10, 3, first, ba=1), command(10, 4, second, ba=2)])
    assert caught.value.rule == "tPPD"


def test_tppd_other_rank_free():
    model = started_model()
    model.step(10, [command(10, 3, CMD_PRESB, ba=1), command(10, 4, CMD_PRE, rank=1)])


# REFRESH BOUNDS


def refresh_at(model, cycle, code, ranks=(0, 1), sets=(0,)):
    commands = []
    slot = 0
    for rank in ranks:
        for ba in sets:
            commands.append(command(cycle, slot, code, rank=rank, ba=ba))
            slot += 1
    model.step(cycle, commands)


def test_pull_in_bound():
    model = started_model()
    refresh_at(model, 10, CMD_REFAB)  # the one owed at the start
    with pytest.raises(DeviceViolation) as caught:
        refresh_at(model, 30, CMD_REFAB)
    assert caught.value.rule == "refresh_pull_in"


def test_pull_in_allowed():
    model = started_model(replace(FAST, pullin_max=2))
    for cycle in (10, 30, 50):
        refresh_at(model, cycle, CMD_REFAB)
    assert model.pulled_in() == 2 * 2 * 4  # two early refreshes of each set of both ranks
    with pytest.raises(DeviceViolation) as caught:
        refresh_at(model, 70, CMD_REFAB)
    assert caught.value.rule == "refresh_pull_in"


def test_same_bank_deadline_per_set():
    model = started_model()
    model.set_modes(True, False)
    period = FAST.t_refi // 8
    with pytest.raises(DeviceViolation) as caught:
        for index in range(8):
            cycle = 10 + index * period
            refresh_at(model, cycle, CMD_REFSB, sets=(0, 1, 2))
            idle(model, cycle + 1, cycle + period)
    assert caught.value.rule == "refresh_deadline"
    assert "bank set 3" in str(caught.value)


def test_same_bank_rotation_keeps_deadline():
    model = started_model()
    model.set_modes(True, False)
    period = FAST.t_refi // 8
    idle(model, 1, 10)
    for index in range(8):
        cycle = 10 + index * period
        for ba in range(4):
            refresh_at(model, cycle + 10 * ba, CMD_REFSB, sets=(ba,))
            idle(model, cycle + 10 * ba + 1, cycle + 10 * ba + 10)
        idle(model, cycle + 40, cycle + period)
    assert all(model.set_refreshes(rank, ba) == 8 for rank in range(2) for ba in range(4))


def test_refab_counts_for_every_set():
    model = started_model()
    model.set_modes(True, False)
    refresh_at(model, 10, CMD_REFAB)
    assert [model.set_refreshes(0, ba) for ba in range(4)] == [1, 1, 1, 1]


def test_refsb_in_all_bank_mode():
    model = started_model()
    model.set_modes(False, False)
    with pytest.raises(DeviceViolation) as caught:
        refresh_at(model, 10, CMD_REFSB)
    assert caught.value.rule == "refresh_mode"


@pytest.mark.parametrize("all_bank,code", [(False, CMD_RFMAB), (True, CMD_RFMSB)])
def test_rfm_mode(all_bank, code):
    model = started_model()
    model.set_modes(False, all_bank)
    with pytest.raises(DeviceViolation) as caught:
        refresh_at(model, 10, code)
    assert caught.value.rule == "rfm_mode"


def test_refresh_block_at_budget():
    period = FAST.t_refi // 8

    # With four refreshes postponed, the fifth is due at its budget from the fourth boundary on
    model = started_model()
    last_free = 4 * period + model.block_margin // 8 - 1
    idle(model, 1, last_free)
    model.step(last_free, [command(last_free, 7, CMD_ACT, rank=1, bg=2, ba=3)])

    model = started_model()
    idle(model, 1, last_free + 1)
    with pytest.raises(DeviceViolation) as caught:
        model.step(last_free + 1, [command(last_free + 1, 0, CMD_ACT, rank=1, bg=2, ba=3)])
    assert caught.value.rule == "refresh_block"


def test_refresh_block_other_set_free():
    model = started_model()
    model.set_modes(True, False)
    period = FAST.t_refi // 8
    late = 4 * period + model.block_margin // 8
    idle(model, 1, 20)
    refresh_at(model, 20, CMD_REFSB, ranks=(1,), sets=(0, 1, 2))
    idle(model, 21, late)
    model.step(late, [command(late, 0, CMD_ACT, rank=1, bg=2, ba=0)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(late + 1, [command(late + 1, 0, CMD_ACT, rank=1, bg=3, ba=3)])
    assert caught.value.rule == "refresh_block"


def test_refresh_block_lifts_after_refresh():
    model = started_model()
    period = FAST.t_refi // 8
    late = 4 * period + model.block_margin // 8
    idle(model, 1, late)
    refresh_at(model, late, CMD_REFAB)
    idle(model, late + 1, late + FAST.t_rfc // 8 + 1)
    cycle = late + FAST.t_rfc // 8 + 1
    model.step(cycle, [command(cycle, 0, CMD_ACT, rank=1, bg=2, ba=3)])


# ROW HAMMER

HAMMER = replace(FAST, rh_threshold=4)
HAMMER_PERIOD = 17  # cycles per ACT of one bank: PRE after tRAS, ACT after tRC and tRP


def rule_only(timing=HAMMER):
    """Model that checks the row-hammer rule alone, without the RFM-pending block."""
    model = started_model(timing)
    model.check_rfm_pending = False
    return model


def hammer(model, start, count, bg=0, ba=0, rank=0, rows=(5,)):
    """ACT and PRE of one bank, cycling over rows. Returns the next free cycle."""
    cycle = start
    for index in range(count):
        model.step(cycle, [command(cycle, 0, CMD_ACT, rank=rank, bg=bg, ba=ba, row=rows[index % len(rows)])])
        model.step(cycle + 11, [command(cycle + 11, 0, CMD_PRE, rank=rank, bg=bg, ba=ba)])
        cycle += HAMMER_PERIOD
    return cycle


def test_row_hammer_threshold_reached():
    model = started_model(HAMMER)
    hammer(model, 10, 4, bg=2, ba=1)
    assert model.max_row_acts == 4


def test_row_hammer_violation():
    model = rule_only()
    with pytest.raises(DeviceViolation) as caught:
        hammer(model, 10, 5, bg=2, ba=1)
    assert caught.value.rule == "row_hammer"


def test_row_hammer_counts_per_row():
    model = rule_only()
    hammer(model, 10, 8, rows=(5, 6))
    with pytest.raises(DeviceViolation) as caught:
        hammer(model, 200, 1, rows=(6,))
    assert caught.value.rule == "row_hammer"


def test_rfmsb_mitigates_its_set():
    model = started_model(HAMMER)
    cycle = hammer(model, 10, 4, bg=2, ba=1)
    model.step(cycle, [command(cycle, 0, CMD_RFMSB, ba=1)])
    cycle = hammer(model, cycle + 6, 4, bg=2, ba=1)
    assert [entry[1] for entry in model.mitigations] == [CMD_RFMSB]


@pytest.mark.parametrize("code,ba,rank", [(CMD_RFMSB, 2, 0), (CMD_REFAB, 0, 0), (CMD_REFSB, 1, 0), (CMD_RFMAB, 0, 1)])
def test_row_hammer_not_mitigated(code, ba, rank):
    model = rule_only()
    cycle = hammer(model, 10, 4, bg=2, ba=1)
    model.step(cycle, [command(cycle, 0, code, ba=ba, rank=rank)])
    with pytest.raises(DeviceViolation) as caught:
        hammer(model, cycle + 12, 1, bg=2, ba=1)
    assert caught.value.rule == "row_hammer"


def test_rfmab_mitigates_its_rank():
    model = started_model(HAMMER)
    cycle = hammer(model, 10, 4, bg=2, ba=1)
    model.step(cycle, [command(cycle, 0, CMD_RFMAB)])
    hammer(model, cycle + 12, 4, bg=2, ba=1)


def test_rfm_pending_blocks_the_bank():
    model = started_model(HAMMER)
    cycle = hammer(model, 10, 4, bg=2, ba=1)  # the fourth ACT makes the bank RFM-pending
    assert model.rfm_pending_events == 1
    with pytest.raises(DeviceViolation) as caught:
        hammer(model, cycle, 1, bg=2, ba=1, rows=(9,))
    assert caught.value.rule == "rfm_pending_access"


def test_rfm_pending_column_window():
    # A column command up to the fifth cycle after the ACT that set the bit may still go, one in the sixth not
    model = started_model(replace(HAMMER, t_rcd=16))
    cycle = hammer(model, 10, 3, bg=3, rows=(4,))
    model.step(cycle, [command(cycle, 0, CMD_ACT, bg=3, row=4)])
    assert model.rfm_pending_events == 1
    model.step(cycle + 5, [command(cycle + 5, 0, CMD_RD, bg=3, row=4)])
    with pytest.raises(DeviceViolation) as caught:
        model.step(cycle + 6, [command(cycle + 6, 0, CMD_RD, bg=3, row=4, col=1)])
    assert caught.value.rule == "rfm_pending_access"


def test_rfm_clears_pending():
    model = started_model(HAMMER)
    cycle = hammer(model, 10, 4, bg=2, ba=1)
    model.step(cycle, [command(cycle, 0, CMD_RFMSB, ba=1)])
    hammer(model, cycle + 6, 3, bg=2, ba=1)
    assert model.rfm_pending_events == 1


def test_tracker_table_counts_by_replacement():
    # Seventeen rows in turn: the 49th ACT brings a replaced entry to 4 while no row has had more than 3
    model = started_model(HAMMER)
    rows = tuple(range(1, 18))
    cycle = hammer(model, 10, 49, bg=5, ba=3, rows=rows)
    assert model.rfm_pending_events == 1 and model.max_row_acts == 3
    with pytest.raises(DeviceViolation) as caught:
        hammer(model, cycle, 1, bg=5, ba=3, rows=rows)
    assert caught.value.rule == "rfm_pending_access"


# TRANSACTION-LEVEL MODEL


def test_tlm_outcomes():
    tlm = Tlm()
    line = 0x40
    first = bytes([1]) * 64
    second = bytes([2]) * 32 + bytes([9]) * 32
    tlm.write_accepted(10, 1, line, first, (1 << 64) - 1, RESP_OKAY)
    tlm.write_response(12, 1, RESP_OKAY)
    tlm.write_accepted(13, 2, line, bytes([2]) * 64, (1 << 32) - 1, RESP_OKAY)
    read = tlm.read_issued(13, 7, line)
    tlm.read_beat(20, 7, second[:32] + first[32:], RESP_OKAY, 1)
    assert read.floor == 1
    late = tlm.read_issued(21, 7, line)
    with pytest.raises(ModelMismatch):
        tlm.read_beat(30, 7, first, RESP_OKAY, 1)  # same ID went back in time
    assert late.floor == 1
    tlm.write_response(31, 2, RESP_OKAY)
    with pytest.raises(ModelMismatch):
        tlm.read_issued(32, 8, line)
        tlm.read_beat(40, 8, first, RESP_OKAY, 1)  # B before AR: must be in


def test_tlm_b_order():
    tlm = Tlm()
    tlm.write_accepted(1, 1, 0, bytes(64), 1, RESP_OKAY)
    tlm.write_accepted(2, 2, 1, bytes(64), 1, RESP_OKAY)
    with pytest.raises(ModelMismatch):
        tlm.write_response(5, 2, RESP_OKAY)


# PARTITION MODEL


def test_inverse_weights():
    assert [part_model.inv_weight(w) for w in range(16)] == [
        4096, 4096, 2048, 1365, 1024, 819, 683, 585, 512, 455, 410, 372, 341, 315, 293, 273
    ]


def test_ideal_shares():
    shares = part_model.ideal_shares({0: 4, 1: 3, 2: 2, 3: 1})
    assert [round(shares[p], 6) for p in range(4)] == [0.4, 0.3, 0.2, 0.1]
    # A floor above the weighted share is taken whole, the rest goes by weight
    shares = part_model.ideal_shares({0: 1, 1: 1, 2: 2}, floors={0: 0.4})
    assert [round(shares[p], 6) for p in range(3)] == [0.4, 0.2, 0.4]
    shares = part_model.ideal_shares({0: 4, 1: 1}, ceilings={0: 0.5})
    assert [round(shares[p], 6) for p in range(2)] == [0.5, 0.5]


def test_cap_and_floor_rules():
    acct = part_model.AcctCfg(window_len=1000)
    cfg = part_model.PartCfg(floor_pct=10, ceil_pct=25)
    assert part_model.ceiling_clocks(cfg, acct) == 2000
    assert not part_model.is_capped(1999, cfg, acct)
    assert part_model.is_capped(2000, cfg, acct)
    assert part_model.ceiling_clocks(part_model.PartCfg(ceil_pct=100), acct) is None
    assert part_model.is_urgent(79, 100, True, cfg) and not part_model.is_urgent(80, 100, True, cfg)
    assert not part_model.is_urgent(0, 100, False, cfg)
    assert acct.overshoot == 8 * (8 + 16) and acct.shortfall == 6 * (8 + 16)
    assert part_model.PartCfg.from_word(cfg.word()) == cfg


def test_reserve_pool():
    occupancy = [0] * 16
    reserves = [0] * 16
    occupancy[1:4] = [20, 20, 20]
    reserves[0] = 8
    assert part_model.shared_pool(60, occupancy, reserves) == -8
    assert part_model.ready_allowed(60, occupancy, reserves, 0)
    assert not part_model.ready_allowed(60, occupancy, reserves, 1)
    assert not part_model.ready_allowed(60, occupancy, reserves, 0, free_entry=False)


def owner_by_row(rank, bg, ba, row, col):
    return row >> 8


def test_charges_follow_requests():
    tracer = part_model.ChargeTracer(owner_by_row)
    rows = (0x100, 0x200)  # partitions 1 and 2 in bank (0, 0, 0)
    tracer.request_accepted(1, False, 1, (0, 0, 0, rows[0], 3))
    tracer.command(command(2, 0, CMD_ACT, row=rows[0]))
    tracer.command(command(8, 0, CMD_RD, row=rows[0], col=3 << 4))
    tracer.request_accepted(9, False, 2, (0, 0, 0, rows[1], 4))

    # A row miss forces the PRE, which goes with the next ACT to the request behind it
    tracer.command(command(12, 0, CMD_PRE))
    tracer.command(command(18, 0, CMD_ACT, row=rows[1]))
    tracer.command(command(24, 0, CMD_RD, row=rows[1], col=4 << 4))
    assert dict(tracer.usage(0, 30)) == {1: 16, 2: 24}

    # An idle precharge and the maintenance lane are charged to nobody
    tracer.command(command(40, 0, CMD_PRE))
    tracer.command(command(60, 0, CMD_PREAB, lane=3))
    assert dict(tracer.usage(0, 70)) == {1: 16, 2: 24}
    assert dict(tracer.usage(10, 20)) == {2: 16}
    assert tracer.act_counts(0, 70) == {1: 1, 2: 1}


def test_order_model_shares():
    parts = [part_model.PartCfg() for _ in range(16)]
    parts[0].weight, parts[1].weight = 3, 1
    model = part_model.OrderModel(parts=parts)
    backlogged = [True, True] + [False] * 14
    served = [0, 0]
    for _ in range(4000):
        first = model.order(backlogged)[0]
        served[first] += 1
        model.charge(first, 8)
        model.step(backlogged)
    assert served[0] == 3 * served[1]

    # An idle partition is held level with the backlogged ones, so it rejoins without credit
    assert model.vt[2] == min(model.vt[0], model.vt[1])
    backlogged[2] = True
    served = [0, 0, 0]
    for _ in range(700):
        first = model.order(backlogged)[0]
        served[first] += 1
        model.charge(first, 8)
        model.step(backlogged)
    assert abs(served[2] - 140) <= 2, served  # weights 3, 1 and 1


def test_order_model_wraps():
    model = part_model.OrderModel(vt_width=24, clamp_span=1 << 20)
    backlogged = [True] + [False] * 15
    for _ in range(1200):
        model.charge(0, 8)  # weight 1 moves 32768 a charge, so the time wraps every 512
        model.step(backlogged)
    backlogged[1] = True
    model.step(backlogged)
    assert model.vt[1] == model.vt[0]


def test_late_act_leaves_precharge_uncharged():
    tracer = part_model.ChargeTracer(owner_by_row)
    tracer.request_accepted(1, False, 1, (0, 0, 0, 0x100, 3))
    tracer.command(command(2, 0, CMD_ACT, row=0x100))
    tracer.command(command(8, 0, CMD_RD, row=0x100, col=3 << 4))
    tracer.request_accepted(9, False, 2, (0, 0, 0, 0x200, 4))

    # The other row's request waits, but its ACT comes long after the PRE: an idle precharge
    tracer.command(command(60, 0, CMD_PRE))
    tracer.command(command(200, 0, CMD_ACT, row=0x200))
    tracer.command(command(206, 0, CMD_RD, row=0x200, col=4 << 4))
    assert dict(tracer.usage(0, 300)) == {1: 16, 2: 16}
