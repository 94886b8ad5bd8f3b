"""Reference RS(10,8) line code built on galois, with the burst layout of the controller."""

from dataclasses import dataclass

import galois

# RS(255,253) over GF(2^8) with the 0x11D polynomial, shortened to ten symbols.
RS = galois.ReedSolomon(255, 253)
GF = RS.field

NUM_CW = 8
NUM_DEV = 10
NUM_DATA_DEV = 8
BEAT_W = 40
POISON_P0 = 0x01
POISON_P1 = 0x02
DEVICE_NONE = 0xF

assert int(GF.irreducible_poly) == 0x11D
assert [int(r) for r in RS.roots] == [2, 4]


def line_symbols(line: int) -> list[list[int]]:
    """Data symbols per codeword: byte 8k+d of the line is device d of codeword k."""
    return [[(line >> (8 * (NUM_DATA_DEV * cw + dev))) & 0xFF for dev in range(NUM_DATA_DEV)]
            for cw in range(NUM_CW)]


def encode_codewords(line: int, poison: bool = False) -> list[list[int]]:
    codewords = []
    for message in line_symbols(line):
        codeword = [int(s) for s in RS.encode(GF(message))]
        if poison:
            codeword[8] ^= POISON_P0
            codeword[9] ^= POISON_P1
        codewords.append(codeword)
    return codewords


def codewords_to_burst(codewords: list[list[int]]) -> int:
    burst = 0
    for cw, codeword in enumerate(codewords):
        for dev, symbol in enumerate(codeword):
            burst |= (symbol & 0xF) << (BEAT_W * (2 * cw) + 4 * dev)
            burst |= (symbol >> 4) << (BEAT_W * (2 * cw + 1) + 4 * dev)
    return burst


def burst_to_codewords(burst: int) -> list[list[int]]:
    codewords = []
    for cw in range(NUM_CW):
        low = burst >> (BEAT_W * (2 * cw))
        high = burst >> (BEAT_W * (2 * cw + 1))
        codewords.append([((low >> (4 * dev)) & 0xF) | (((high >> (4 * dev)) & 0xF) << 4)
                          for dev in range(NUM_DEV)])
    return codewords


def encode_line(line: int, poison: bool = False) -> int:
    return codewords_to_burst(encode_codewords(line, poison))


def codewords_to_line(codewords: list[list[int]]) -> int:
    line = 0
    for cw, codeword in enumerate(codewords):
        for dev in range(NUM_DATA_DEV):
            line |= codeword[dev] << (8 * (NUM_DATA_DEV * cw + dev))
    return line


def syndromes(codeword: list[int]) -> tuple[int, int]:
    poly = galois.Poly(GF(codeword))  # highest degree first: device 0 is x^9
    alpha = GF.primitive_element
    return int(poly(alpha)), int(poly(alpha ** 2))


@dataclass
class Decoded:
    ce: bool
    ue: bool
    device: int
    syndrome: int  # {S2, S1}
    data: int


def decode_burst(burst: int, phy_error: bool = False) -> Decoded:
    """Line decode: galois corrects each codeword, the line rules classify the result."""
    received = burst_to_codewords(burst)
    corrected = []
    devices = set()
    uncorrectable = False
    report = None
    for codeword in received:
        s1, s2 = syndromes(codeword)
        fixed, count = RS.decode(GF(codeword), output="codeword", errors=True)
        fixed = [int(s) for s in fixed]
        changed = [dev for dev in range(NUM_DEV) if fixed[dev] != codeword[dev]]
        device = DEVICE_NONE
        if (s1, s2) == (0, 0):
            pass
        elif count == 1 and len(changed) == 1:
            device = changed[0]
            devices.add(device)
        else:
            uncorrectable = True
            fixed = list(codeword)
        if report is None and (s1, s2) != (0, 0):
            report = (device, (s2 << 8) | s1)
        corrected.append(fixed)
    ue = phy_error or uncorrectable or len(devices) > 1
    ce = not ue and len(devices) > 0
    device, syndrome = report if report is not None else (DEVICE_NONE, 0)
    data = codewords_to_line(received if ue else corrected)
    return Decoded(ce=ce, ue=ue, device=device, syndrome=syndrome, data=data)


def corrupt_device(burst: int, device: int, pattern: str, rng, codewords=range(NUM_CW)) -> int:
    """Apply a device failure to the chosen codewords: stuck0, stuck1 or random."""
    result = burst
    for cw in codewords:
        for beat in (2 * cw, 2 * cw + 1):
            shift = BEAT_W * beat + 4 * device
            if pattern == "stuck0":
                result &= ~(0xF << shift)
            elif pattern == "stuck1":
                result |= 0xF << shift
            else:
                result ^= rng.randrange(16) << shift
    return result
