# LDPC decoder, bit-exact fixed point

import os
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import ldpc

DEFAULT_PATH = os.path.normpath(
    os.path.join(os.path.dirname(__file__), "..", "..", "tables", "ldpc_matrices.txt"))

BLOCK_COLUMNS = 24
LIFTING = {648: 27, 1296: 54, 1944: 81}
LENGTH_CODES = (648, 1296, 1944)
RATE_CODES = ((1, 2), (2, 3), (3, 4), (5, 6))
POSTERIOR_LIMIT = 127
MAGNITUDE_LIMIT = 63
LLR_MIN = -32
LLR_MAX = 31
CAP_MAX = 31

# Reset values of LDPC_CFG at 2, 4 and 8 MHz
RESET_CAPS = (11, 8, 5)


@lru_cache(maxsize=None)
def load_matrices(path=DEFAULT_PATH):
    """Base matrices by (length, (numerator, denominator)), -1 for an empty block."""
    matrices = ldpc.read_matrices(path)
    result = {}
    for (length, rate), rows in matrices.items():
        base = np.array(rows, dtype=np.int64)
        layers = BLOCK_COLUMNS * (rate[1] - rate[0]) // rate[1]
        if base.shape[0] != layers:
            raise ValueError(f"{path}: code {length} {rate[0]}/{rate[1]} has {base.shape[0]} rows, "
                             f"expected {layers}")
        if base.max() >= LIFTING[length] or base.min() < -1:
            raise ValueError(f"{path}: code {length} {rate[0]}/{rate[1]} has a shift out of range")
        result[(length, rate)] = base
    if len(result) != len(LENGTH_CODES) * len(RATE_CODES):
        raise ValueError(f"{path}: {len(result)} codes, expected 12")
    return result


class Code:
    """One parity-check matrix with the bit indices of every layer's edges."""

    def __init__(self, length, rate, base):
        self.length = length
        self.rate = rate
        self.z = LIFTING[length]
        self.k = length * rate[0] // rate[1]
        self.base = base
        self.layers = []
        lanes = np.arange(self.z)
        for row in base:
            columns = np.flatnonzero(row >= 0)
            shifts = row[columns]
            # Row r of the layer checks bit c Z + ((r + s) mod Z) of block (m, c)
            index = columns[:, None] * self.z + (lanes[None, :] + shifts[:, None]) % self.z
            self.layers.append(index)

    def syndrome_ok(self, bits):
        bits = np.asarray(bits, dtype=np.uint8)
        return all(not np.bitwise_xor.reduce(bits[index], axis=0).any() for index in self.layers)


@lru_cache(maxsize=None)
def code(length, rate, path=DEFAULT_PATH):
    rate = tuple(rate)
    return Code(length, rate, load_matrices(path)[(length, rate)])


@dataclass
class Params:
    """Codeword layout of one PPDU, the fields of ctx.ldpc_params."""
    length: int
    n_cw: int
    shorten_base: int
    shorten_extra: int
    puncture_base: int
    puncture_extra: int
    repeat_base: int
    repeat_extra: int
    n_pld: int
    n_avbits: int

    def shorten(self, index):
        return self.shorten_base + (1 if index < self.shorten_extra else 0)

    def puncture(self, index):
        return self.puncture_base + (1 if index < self.puncture_extra else 0)

    def repeat(self, index):
        return self.repeat_base + (1 if index < self.repeat_extra else 0)


def as_params(layout):
    """Params from any object or mapping that carries the ctx.ldpc_params fields."""
    if isinstance(layout, Params):
        return layout
    names = Params.__dataclass_fields__
    if isinstance(layout, dict):
        return Params(**{name: int(layout[name]) for name in names})
    return Params(**{name: int(getattr(layout, name)) for name in names})


def transmitted_length(code_, params, index):
    return code_.length - params.shorten(index) - params.puncture(index)


def codeword_llr_counts(code_, params):
    """LLRs that each codeword takes from the stream: transmitted plus repeated bits."""
    return [transmitted_length(code_, params, index) + params.repeat(index)
            for index in range(params.n_cw)]


def transmitted_positions(code_, params, index):
    """Codeword position of each transmitted bit: kept information bits, then kept parity bits."""
    info = code_.k - params.shorten(index)
    parity_end = code_.length - params.puncture(index)
    return np.concatenate([np.arange(info), np.arange(code_.k, parity_end)])


def saturate(values):
    return np.clip(values, -POSTERIOR_LIMIT, POSTERIOR_LIMIT)


def assemble(code_, params, index, llrs):
    """Posteriors of codeword index from its LLRs, demapper convention (positive for bit 1)."""
    llrs = np.asarray(llrs, dtype=np.int64)
    if llrs.min(initial=0) < LLR_MIN or llrs.max(initial=0) > LLR_MAX:
        raise ValueError("LLR outside the 6-bit range")
    positions = transmitted_positions(code_, params, index)
    sent = len(positions)
    repeat = params.repeat(index)
    if len(llrs) != sent + repeat:
        raise ValueError(f"codeword {index} takes {sent + repeat} LLRs, got {len(llrs)}")
    if repeat > sent:
        raise ValueError(f"codeword {index} repeats {repeat} bits over {sent} transmitted")
    posterior = np.zeros(code_.length, dtype=np.int64)
    posterior[code_.k - params.shorten(index):code_.k] = POSTERIOR_LIMIT
    posterior[positions] = -llrs[:sent]

    # Add the repeated bits to the first transmitted positions
    targets = positions[:repeat]
    posterior[targets] = saturate(posterior[targets] - llrs[sent:])
    return posterior


@dataclass
class Result:
    bits: np.ndarray
    iterations: int
    parity_ok: bool
    syndrome_ok: bool
    settled: bool
    trace: list


def decode(code_, posterior, cap):
    """Layered normalized min-sum with the stop rule; returns hard decisions of all positions."""
    limit = max(1, int(cap))
    values = np.array(posterior, dtype=np.int64)
    messages = [np.zeros(index.shape, dtype=np.int64) for index in code_.layers]
    iteration = 0
    settled = False
    trace = []
    while iteration < limit and not settled:
        iteration += 1
        held = True
        changed = False
        for layer, index in enumerate(code_.layers):
            read = values[index]
            decisions = read < 0
            if np.bitwise_xor.reduce(decisions, axis=0).any():
                held = False

            # Extrinsic values, two minima, first edge and signs
            q = saturate(read - messages[layer])
            magnitude = np.minimum(np.abs(q), MAGNITUDE_LIMIT)
            first = np.argmin(magnitude, axis=0)
            ordered = np.partition(magnitude, 1, axis=0)
            min1 = ordered[0]
            min2 = ordered[1]
            signs = q < 0
            parity = np.bitwise_xor.reduce(signs, axis=0)

            # New messages scaled by 3/4, then posteriors
            edges = np.arange(index.shape[0])[:, None]
            chosen = np.where(edges == first[None, :], min2[None, :], min1[None, :])
            scaled = (3 * chosen) >> 2
            update = np.where(signs ^ parity[None, :], -scaled, scaled)
            written = saturate(q + update)
            if ((written < 0) != decisions).any():
                changed = True
            values[index] = written
            messages[layer] = update
        settled = held and not changed
        trace.append((held, changed))
    bits = (values < 0).astype(np.uint8)

    # Check the delivered decisions, also for a codeword that reached the cap
    syndrome_ok = code_.syndrome_ok(bits)
    if settled and not syndrome_ok:
        raise AssertionError("stop rule held on decisions that fail a check")
    return Result(bits=bits, iterations=iteration, parity_ok=syndrome_ok,
                  syndrome_ok=syndrome_ok, settled=settled, trace=trace)


def effective_cap(caps, bw):
    """Iteration cap of the PPDU's width, 0 taken as 1."""
    return max(1, int(caps[bw]))


@dataclass
class Codeword:
    info_bits: np.ndarray
    iterations: int
    parity_ok: bool
    syndrome_ok: bool
    settled: bool
    trace: list
    llr_start: int
    llr_count: int


def decode_ppdu(layout, rate, llrs, cap, path=DEFAULT_PATH):
    """Decode the LLR stream of one PPDU; returns the bit stream and the codeword results."""
    params = as_params(layout)
    rate = RATE_CODES[rate] if isinstance(rate, int) else tuple(rate)
    code_ = code(params.length, rate, path)
    llrs = np.asarray(llrs, dtype=np.int64)
    counts = codeword_llr_counts(code_, params)
    if sum(counts) != len(llrs) or len(llrs) != params.n_avbits:
        raise ValueError(f"{len(llrs)} LLRs, n_avbits {params.n_avbits}, codewords take "
                         f"{sum(counts)}")
    codewords = []
    start = 0
    for index, count in enumerate(counts):
        posterior = assemble(code_, params, index, llrs[start:start + count])
        result = decode(code_, posterior, cap)
        info = result.bits[:code_.k - params.shorten(index)]
        codewords.append(Codeword(info_bits=info, iterations=result.iterations,
                                  parity_ok=result.parity_ok, syndrome_ok=result.syndrome_ok,
                                  settled=result.settled, trace=result.trace, llr_start=start,
                                  llr_count=count))
        start += count
    stream = (np.concatenate([word.info_bits for word in codewords]) if codewords
              else np.zeros(0, dtype=np.uint8))
    return stream, codewords
