from functools import lru_cache

import numpy as np

NUM_DEV = 10
NUM_DATA_DEV = 8
NUM_CW = 8
BEATS = 16
BEAT_BITS = 40
LINE_BYTES = 64
BURST_BITS = BEATS * BEAT_BITS
DEVICE_MASK = (1 << 64) - 1

POISON_P0 = 0x01
POISON_P1 = 0x02

# galois builds RS(10,8) over GF(2^4) when asked for ReedSolomon(10, 8), because ten symbols fit there. The
# code of the interface is the RS(255,253) code over GF(2^8) shortened to eight data symbols, which galois
# encodes when given eight-symbol messages. It is loaded once and only by the model tests, because its
# compilation takes seconds.


@lru_cache(maxsize=None)
def galois_code():
    import galois

    field = galois.GF(2**8)
    return field, galois.ReedSolomon(255, 253, field=field)

# GF(2^8) TABLES
EXP = [0] * 512
LOG = [0] * 256
_value = 1
for _power in range(255):
    EXP[_power] = _value
    LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= 0x11D
for _power in range(255, 512):
    EXP[_power] = EXP[_power - 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


# BURST LAYOUT


def device_slices(burst):
    """Split a 640-bit burst into ten 64-bit device slices, nibble b of a slice being beat b."""
    slices = [0] * NUM_DEV
    for beat in range(BEATS):
        word = (burst >> (BEAT_BITS * beat)) & ((1 << BEAT_BITS) - 1)
        for dev in range(NUM_DEV):
            slices[dev] |= ((word >> (4 * dev)) & 0xF) << (4 * beat)
    return slices


def burst_from_slices(slices):
    burst = 0
    for beat in range(BEATS):
        word = 0
        for dev in range(NUM_DEV):
            word |= ((slices[dev] >> (4 * beat)) & 0xF) << (4 * dev)
        burst |= word << (BEAT_BITS * beat)
    return burst


def codewords_from_slices(slices):
    """Codeword k is [device 0 .. device 9], each symbol the nibbles of beats 2k (low) and 2k+1 (high)."""
    return [[(slices[dev] >> (8 * k)) & 0xFF for dev in range(NUM_DEV)] for k in range(NUM_CW)]


def slices_from_codewords(codewords):
    slices = [0] * NUM_DEV
    for k, word in enumerate(codewords):
        for dev in range(NUM_DEV):
            slices[dev] |= word[dev] << (8 * k)
    return slices


def line_from_codewords(codewords):
    return bytes(codewords[j // NUM_DATA_DEV][j % NUM_DATA_DEV] for j in range(LINE_BYTES))


# ENCODE


# g(x) = (x + alpha)(x + alpha^2) = x^2 + 0x06 x + 0x08
GENERATOR = (0x06, 0x08)


def check_symbols(message):
    """[c1, c0] of m(x) x^2 mod g(x), by long division."""
    high, low = 0, 0
    for symbol in message:
        feedback = symbol ^ high
        high = low ^ gf_mul(feedback, GENERATOR[0])
        low = gf_mul(feedback, GENERATOR[1])
    return [high, low]


def encode_codewords_galois(line):
    field, code = galois_code()
    messages = field(np.frombuffer(bytes(line), dtype=np.uint8).reshape(NUM_CW, NUM_DATA_DEV))
    return np.array(code.encode(messages), dtype=np.int64).tolist()


def encode_codewords(line, poison=False):
    """Codewords by division; test_models checks them against galois."""
    codewords = []
    for k in range(NUM_CW):
        message = list(line[NUM_DATA_DEV * k : NUM_DATA_DEV * (k + 1)])
        codewords.append(message + check_symbols(message))
    if poison:
        for word in codewords:
            word[8] ^= POISON_P0
            word[9] ^= POISON_P1
    return codewords


def encode_line(line, poison=False):
    """Expected 640-bit burst of a 64-byte line."""
    return burst_from_slices(slices_from_codewords(encode_codewords(line, poison)))


# DECODE


def syndromes(word):
    """S1 = c(alpha), S2 = c(alpha^2), with device d at coefficient 9 - d."""
    s1 = 0
    s2 = 0
    for dev in range(NUM_DEV):
        symbol = word[dev]
        if symbol:
            power = NUM_DEV - 1 - dev
            s1 ^= EXP[(LOG[symbol] + power) % 255]
            s2 ^= EXP[(LOG[symbol] + 2 * power) % 255]
    return s1, s2


class DecodeResult:
    def __init__(self, data, ce, ue, device, syndrome):
        self.data = data
        self.ce = ce
        self.ue = ue
        self.device = device
        self.syndrome = syndrome

    def __repr__(self):
        return f"DecodeResult(ce={self.ce}, ue={self.ue}, device={self.device}, syndrome={self.syndrome:#06x})"


def decode_burst(burst):
    """Decode a burst by the rule of the interface: per codeword position match, line CE/UE classification."""
    codewords = codewords_from_slices(device_slices(burst))
    corrected_devices = set()
    unmatched = False
    report_device = 0
    report_syndrome = 0
    reported = False
    for word in codewords:
        s1, s2 = syndromes(word)
        if s1 == 0 and s2 == 0:
            continue
        match = None
        if s1 != 0:
            for position in range(NUM_DEV):
                if s2 == gf_mul(s1, EXP[position]):
                    match = position
                    break
        if not reported:
            reported = True
            report_syndrome = (s2 << 8) | s1
            report_device = NUM_DEV - 1 - match if match is not None else 0
        if match is None:
            unmatched = True
            continue
        dev = NUM_DEV - 1 - match
        word[dev] ^= gf_mul(s1, EXP[(255 - match) % 255])
        corrected_devices.add(dev)
    ue = unmatched or len(corrected_devices) > 1
    ce = bool(corrected_devices) and not ue
    return DecodeResult(line_from_codewords(codewords), ce, ue, report_device, report_syndrome)


def line_of_burst(burst):
    """Data bytes of a burst without correction."""
    return line_from_codewords(codewords_from_slices(device_slices(burst)))
