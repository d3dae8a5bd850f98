# Scrambler, convolutional code and checks

import zlib

import numpy as np

# Kept code bits per puncturing period, as (A, B) flags per input bit
PUNCTURE = {
    (1, 2): ((1, 1),),
    (2, 3): ((1, 1), (1, 0)),
    (3, 4): ((1, 1), (1, 0), (0, 1)),
    (5, 6): ((1, 1), (1, 0), (0, 1), (1, 0), (0, 1)),
}

G0 = 0o133
G1 = 0o171


def bytes_to_bits(data):
    """Bits of each byte, least significant first."""
    array = np.frombuffer(bytes(data), dtype=np.uint8)
    return np.unpackbits(array, bitorder="little").astype(np.uint8)


def bits_to_bytes(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return np.packbits(bits[: len(bits) // 8 * 8], bitorder="little").tobytes()


def scrambler_sequence(seed, count):
    state = seed & 0x7F
    out = np.zeros(count, dtype=np.uint8)
    for n in range(count):
        feedback = ((state >> 6) ^ (state >> 3)) & 1
        state = ((state << 1) | feedback) & 0x7F
        out[n] = feedback
    return out


def descramble(bits):
    """Descramble with the seed recovered from the first seven bits."""
    bits = np.asarray(bits, dtype=np.uint8)
    sequence = np.zeros(len(bits), dtype=np.uint8)
    sequence[:7] = bits[:7]
    for n in range(7, len(bits)):
        sequence[n] = sequence[n - 7] ^ sequence[n - 4]
    return bits ^ sequence


def _parity(value):
    return bin(value).count("1") & 1


# Encoder outputs for state (6 past bits, newest in bit 5) and input bit
_NEXT = np.zeros((64, 2), dtype=np.int64)
_OUT = np.zeros((64, 2, 2), dtype=np.uint8)
for _state in range(64):
    for _bit in range(2):
        _register = (_bit << 6) | _state
        _OUT[_state, _bit, 0] = _parity(_register & G0)
        _OUT[_state, _bit, 1] = _parity(_register & G1)
        _NEXT[_state, _bit] = _register >> 1


def conv_encode(bits):
    state = 0
    out = np.zeros(2 * len(bits), dtype=np.uint8)
    for n, bit in enumerate(bits):
        out[2 * n] = _OUT[state, bit, 0]
        out[2 * n + 1] = _OUT[state, bit, 1]
        state = _NEXT[state, bit]
    return out


def puncture_mask(rate, n_bits):
    pattern = PUNCTURE[tuple(rate)]
    mask = np.zeros(2 * n_bits, dtype=bool)
    for n in range(n_bits):
        keep_a, keep_b = pattern[n % len(pattern)]
        mask[2 * n] = keep_a
        mask[2 * n + 1] = keep_b
    return mask


def puncture(coded, rate):
    return coded[puncture_mask(rate, len(coded) // 2)]


def depuncture(llrs, rate, n_bits):
    mask = puncture_mask(rate, n_bits)
    full = np.zeros(2 * n_bits, dtype=float)
    full[mask] = llrs[: int(mask.sum())]
    return full


# Predecessors of each state: state s is reached from (s << 1) & 63 | b with input s >> 5
_PREV = np.zeros((64, 2), dtype=np.int64)
for _state in range(64):
    for _branch in range(2):
        _PREV[_state, _branch] = ((_state << 1) & 0x3F) | _branch
_PREV_INPUT = np.arange(64) >> 5


def viterbi(llrs, terminated=True):
    """Max-log ML decoding of depunctured LLRs (positive means bit 0)."""
    llrs = np.asarray(llrs, dtype=float).reshape(-1, 2)
    n_steps = len(llrs)
    metric = np.full(64, -1e30)
    metric[0] = 0.0
    decisions = np.zeros((n_steps, 64), dtype=np.uint8)
    prev = _PREV
    inputs = _PREV_INPUT
    sign_a = 1.0 - 2.0 * _OUT[prev, inputs[:, None], 0]
    sign_b = 1.0 - 2.0 * _OUT[prev, inputs[:, None], 1]
    for n in range(n_steps):
        branch = sign_a * llrs[n, 0] + sign_b * llrs[n, 1]
        candidates = metric[prev] + branch
        choice = np.argmax(candidates, axis=1)
        decisions[n] = choice
        metric = candidates[np.arange(64), choice]
        metric -= metric.max()
    state = 0 if terminated else int(np.argmax(metric))
    bits = np.zeros(n_steps, dtype=np.uint8)
    for n in range(n_steps - 1, -1, -1):
        bits[n] = state >> 5
        state = prev[state, decisions[n, state]]
    return bits


def viterbi_decisions(llrs, rate=(1, 2), n_bits=None, terminated=True):
    """Decoded bits for a punctured stream of 6-bit signed LLRs (positive means bit 0)."""
    llrs = np.asarray(llrs, dtype=np.int64)
    if np.any(llrs < -32) or np.any(llrs > 31):
        raise ValueError("LLRs must be 6-bit signed integers")
    rate = tuple(rate)
    if n_bits is None:
        period = len(PUNCTURE[rate])
        kept = sum(a + b for a, b in PUNCTURE[rate])
        n_bits = len(llrs) // kept * period
    return viterbi(depuncture(llrs.astype(float), rate, n_bits), terminated=terminated)


def crc8_bits(bits, polynomial=0x07, init=0xFF, xor_out=0xFF):
    register = init
    for bit in bits:
        feedback = int(bit) ^ (register >> 7)
        register = (register << 1) & 0xFF
        if feedback:
            register ^= polynomial
    return register ^ xor_out


def delimiter_crc(first_two_bytes):
    return crc8_bits(bytes_to_bits(first_two_bytes))


def fcs(data):
    return zlib.crc32(bytes(data)).to_bytes(4, "little")


def fcs_ok(mpdu):
    mpdu = bytes(mpdu)
    return len(mpdu) >= 4 and fcs(mpdu[:-4]) == mpdu[-4:]
