# S1G tone plans and sequences

from dataclasses import dataclass

import numpy as np

WIDTHS = (2, 4, 8)
WIDTH_CODE = {2: 0, 4: 1, 8: 2}
CODE_WIDTH = {0: 2, 1: 4, 2: 8}

# CHAN register value and per-width table index of every width, 1 MHz included
CHAN_CODE = {2: 0, 4: 1, 8: 2, 1: 4}
CHAN_WIDTH = {0: 2, 1: 4, 2: 8, 4: 1}
TABLE_INDEX = {2: 0, 4: 1, 8: 2, 1: 3}

# (bits per tone, rate numerator, rate denominator) for MCS 0 to 9
MCS_TABLE = (
    (1, 1, 2),
    (2, 1, 2),
    (2, 3, 4),
    (4, 1, 2),
    (4, 3, 4),
    (6, 2, 3),
    (6, 3, 4),
    (6, 5, 6),
    (8, 3, 4),
    (8, 5, 6),
    (1, 1, 2),
)

# MCS 10 sends each 12-bit block of coded bits twice, the copy XORed with this mask
REPETITION_MASK = np.array([1, 0, 0, 0, 0, 1, 0, 1, 0, 1, 1, 1], dtype=np.uint8)

SERVICE_BITS = 8
TAIL_BITS = 6

# Pilot polarity p_n, 127 entries
POLARITY = np.array([
    1, 1, 1, 1, -1, -1, -1, 1, -1, -1, -1, -1, 1, 1, -1, 1,
    -1, -1, 1, 1, -1, 1, 1, -1, 1, 1, 1, 1, 1, 1, -1, 1,
    1, 1, -1, 1, 1, -1, -1, 1, 1, 1, -1, 1, -1, -1, -1, 1,
    -1, 1, -1, -1, 1, -1, -1, 1, 1, 1, 1, 1, -1, -1, 1, 1,
    -1, -1, 1, -1, 1, -1, 1, 1, -1, -1, -1, 1, 1, -1, -1, -1,
    -1, 1, -1, -1, 1, -1, 1, 1, 1, 1, -1, 1, -1, 1, -1, 1,
    -1, -1, -1, -1, -1, 1, -1, 1, 1, -1, 1, -1, 1, 1, 1, -1,
    -1, 1, -1, -1, -1, 1, 1, 1, -1, -1, -1, -1, -1, -1, -1,
], dtype=float)

# 20 MHz legacy halves of the long training sequence, 26 tones each
LTF_LEFT = np.array([1, 1, -1, -1, 1, 1, -1, 1, -1, 1, 1, 1, 1, 1, 1, -1,
                     -1, 1, 1, -1, 1, -1, 1, 1, 1, 1], dtype=float)
LTF_RIGHT = np.array([1, -1, -1, 1, 1, -1, 1, -1, 1, -1, -1, -1, -1, -1, 1, 1,
                      -1, -1, 1, -1, 1, -1, 1, 1, 1, 1], dtype=float)

# Short training tones of one 20 MHz block, k = -26..26
_S = np.sqrt(0.5) * (1 + 1j)
STF_20 = np.zeros(53, dtype=complex)
for _k, _v in ((-24, 1), (-20, -1), (-16, 1), (-12, -1), (-8, -1), (-4, 1),
               (4, -1), (8, -1), (12, 1), (16, 1), (20, 1), (24, 1)):
    STF_20[_k + 26] = _v * _S


def _ltf_2mhz():
    seq = np.concatenate(([1, 1], LTF_LEFT, [0], LTF_RIGHT, [-1, -1]))
    return {k: seq[k + 28] for k in range(-28, 29) if k != 0}


# The 40 and 80 MHz sequences below agree with LTF_VHT_58 and LTF_VHT_122 of the open
# IEEE 802.11ac implementation gr-ieee80211 (tools/phy80211header.py). The standard's
# equations were not read.
def _ltf_4mhz():
    seq = np.concatenate((LTF_LEFT, [1], LTF_RIGHT, [-1, -1, -1, 1, 0, 0, 0, -1, 1, 1, -1],
                          LTF_LEFT, [1], LTF_RIGHT))
    assert len(seq) == 117
    return {k: seq[k + 58] for k in range(-58, 59) if abs(k) > 1}


def _ltf_8mhz():
    middle = [-1, -1, -1, 1, 1, -1, 1, -1, 1, 1, -1]
    half_left = np.concatenate((LTF_LEFT, [1], LTF_RIGHT, middle, LTF_LEFT, [1], LTF_RIGHT))
    seq = np.concatenate((half_left, [1, -1, 1, -1, 0, 0, 0, 1, -1, -1, 1], half_left))
    assert len(seq) == 245
    return {k: seq[k + 122] for k in range(-122, 123) if abs(k) > 1}


# 1 MHz long training sequence, tones -13 to 13 without DC
LTF_1MHZ = (1, -1, 1, -1, -1, 1, -1, 1, 1, -1, 1, 1, 1,
            -1, -1, -1, 1, -1, -1, -1, 1, -1, 1, 1, 1, -1)

# 1 MHz short training tones; the project's reading, periodic at 8 samples
STF_1MHZ = {-12: 1, -8: -1, -4: 1, 4: -1, 8: -1, 12: 1}


def _ltf_1mhz():
    tones = [k for k in range(-13, 14) if k != 0]
    return dict(zip(tones, (float(v) for v in LTF_1MHZ)))


def _stf_1mhz():
    return {k: v * _S for k, v in STF_1MHZ.items()}


def _stf(width):
    offsets = {2: (0,), 4: (-32, 32), 8: (-96, -32, 32, 96)}[width]
    tones = {}
    for offset in offsets:
        for index, value in enumerate(STF_20):
            if value != 0:
                tones[offset + index - 26] = value
    return tones


@dataclass(frozen=True)
class TonePlan:
    width: int
    n_fft: int
    edge: int
    pilots: tuple
    psi: tuple
    n_columns: int
    used: tuple
    ltf: dict
    stf: dict
    sig_offsets: tuple
    polarity_offset: int = 2
    stf_symbols: int = 2

    @property
    def n_used(self):
        return len(self.used)

    @property
    def n_data(self):
        return len(self.used) - len(self.pilots)

    @property
    def guard(self):
        return self.n_fft // 4

    def rotation(self, k):
        if self.width == 4:
            return 1.0 if k < 0 else 1j
        if self.width == 8:
            return 1.0 if k < -64 else -1.0
        return 1.0


def _plan(width):
    if width == 1:
        return TonePlan(1, 32, 13, (-7, 7), (1, -1), 8,
                        tuple(k for k in range(-13, 14) if k != 0),
                        _ltf_1mhz(), _stf_1mhz(), (0,), polarity_offset=6, stf_symbols=4)
    if width == 2:
        return TonePlan(2, 64, 28, (-21, -7, 7, 21), (1, 1, 1, -1), 13,
                        tuple(k for k in range(-28, 29) if k != 0),
                        _ltf_2mhz(), _stf(2), (0,))
    if width == 4:
        return TonePlan(4, 128, 58, (-53, -25, -11, 11, 25, 53), (1, 1, 1, -1, -1, 1), 18,
                        tuple(k for k in range(-58, 59) if abs(k) > 1),
                        _ltf_4mhz(), _stf(4), (-32, 32))
    return TonePlan(8, 256, 122, (-103, -75, -39, -11, 11, 39, 75, 103),
                    (1, 1, 1, -1, -1, 1, 1, 1), 26,
                    tuple(k for k in range(-122, 123) if abs(k) > 1),
                    _ltf_8mhz(), _stf(8), (-96, -32, 32, 96))


PLANS = {w: _plan(w) for w in WIDTHS + (1,)}

# SIG symbol of one 2 MHz subchannel
SIG_PILOTS = (-21, -7, 7, 21)
SIG_PILOT_VALUES = (1, 1, 1, -1)
SIG_DATA_TONES = tuple(k for k in range(-26, 27) if k != 0 and k not in SIG_PILOTS)


def repetition(width, mcs):
    """Copies of every coded bit on air: 2 for MCS 10, else 1."""
    return 2 if width == 1 and mcs == 10 else 1


def mcs_params(width, mcs):
    """Return (bits per tone, n_cbps, n_dbps, (num, den)) or None for an invalid pair.

    For MCS 10, n_cbps counts the coded bits of a symbol before the repetition.
    """
    if not 0 <= mcs <= (10 if width == 1 else 9):
        return None
    bits, num, den = MCS_TABLE[mcs]
    n_cbps = PLANS[width].n_data * bits // repetition(width, mcs)
    if (n_cbps * num) % den:
        return None
    return bits, n_cbps, n_cbps * num // den, (num, den)


def n_sym_for(width, mcs, aggregation, length):
    params = mcs_params(width, mcs)
    if params is None:
        return None
    if aggregation:
        return length
    n_dbps = params[2]
    return -(-(8 * length + SERVICE_BITS + TAIL_BITS) // n_dbps)


def interleave_map(n_cbps, bits, n_columns):
    """Position j of code bit k within one symbol."""
    n_rows = n_cbps // n_columns
    s = max(1, bits // 2)
    k = np.arange(n_cbps)
    i = n_rows * (k % n_columns) + k // n_columns
    j = s * (i // s) + (i + n_cbps - (n_columns * i) // n_cbps) % s
    return j


def repeat_block(block):
    """MCS 10 repetition of one symbol's 12 coded bits: the block, then the masked copy."""
    block = np.asarray(block, dtype=np.uint8)
    return np.concatenate((block, block ^ REPETITION_MASK))


def combine_repetition(llrs):
    """Add the masked copy of every 24-LLR symbol to its first half."""
    pairs = np.asarray(llrs, dtype=float).reshape(-1, 2, 12)
    sign = 1.0 - 2.0 * REPETITION_MASK
    return (pairs[:, 0] + pairs[:, 1] * sign).reshape(-1)


def sig_1mhz_pilots(index):
    """Pilot values of 1 MHz SIG symbol index, tones -7 and 7."""
    return np.array([POLARITY[index % 127] * (1 if (index + l) % 2 == 0 else -1)
                     for l in range(2)], dtype=float)


def sig_interleave_map():
    k = np.arange(48)
    return 3 * (k % 16) + k // 16


def pilot_values(plan, n, traveling):
    """Pilot values of data symbol n, value k for pilot k in the order the pilots are given."""
    count = len(plan.pilots)
    polarity = POLARITY[(n + plan.polarity_offset) % 127]
    gain = 1.5 if traveling else 1.0
    return np.array([gain * polarity * plan.psi[(n + l) % count] for l in range(count)])


def gray_levels(bits_per_axis):
    """PAM level for each axis bit pattern, first bit most significant."""
    levels = np.zeros(1 << bits_per_axis)
    for pattern in range(1 << bits_per_axis):
        index = 0
        value = pattern
        while value:
            index ^= value
            value >>= 1
        levels[pattern] = 2 * index - ((1 << bits_per_axis) - 1)
    return levels


def constellation(bits):
    """Return (points, bit matrix) for a Gray-mapped constellation of 'bits' per tone."""
    if bits == 1:
        points = np.array([-1.0 + 0j, 1.0 + 0j])
        labels = np.array([[0], [1]])
        return points, labels
    half = bits // 2
    levels = gray_levels(half)
    scale = np.sqrt(2 * (4 ** half - 1) / 3)
    points = []
    labels = []
    for value in range(1 << bits):
        label = [(value >> (bits - 1 - b)) & 1 for b in range(bits)]
        i_pattern = int("".join(str(b) for b in label[:half]), 2)
        q_pattern = int("".join(str(b) for b in label[half:]), 2)
        points.append((levels[i_pattern] + 1j * levels[q_pattern]) / scale)
        labels.append(label)
    return np.array(points), np.array(labels)
