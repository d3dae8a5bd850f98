# LDPC codes, the codeword layout of an LDPC PPDU, and a belief-propagation decoder

from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

import numpy as np

from . import phy

MATRIX_FILE = Path(__file__).resolve().parents[2] / "tables" / "ldpc_matrices.txt"

LENGTHS = (648, 1296, 1944)
RATES = ((1, 2), (2, 3), (3, 4), (5, 6))
BLOCK_COLUMNS = 24

# LDPC tone mapping distance of each width (S1G 2, 4, 8 MHz as VHT 20, 40, 80 MHz)
D_TM = {2: 4, 4: 6, 8: 9, 1: 8}


def read_matrices(path=MATRIX_FILE):
    """Return {(length, (num, den)): list of rows of 24 shifts} from the table file."""
    codes = {}
    current = None
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            if words[0] == "code":
                num, den = (int(v) for v in words[2].split("/"))
                current = codes.setdefault((int(words[1]), (num, den)), [])
                continue
            if current is None or len(words) != BLOCK_COLUMNS:
                raise ValueError(f"{path}:{number}: expected a code line or 24 shifts")
            current.append([int(v) for v in words])
    for (n, (num, den)), rows in codes.items():
        if len(rows) != BLOCK_COLUMNS * (den - num) // den:
            raise ValueError(f"{path}: code {n} {num}/{den} has {len(rows)} rows")
    return codes


@lru_cache(maxsize=None)
def _matrices():
    return read_matrices()


class Code:
    """One of the twelve codes, with its expanded checks."""

    def __init__(self, n, rate):
        rate = tuple(rate)
        self.n = n
        self.rate = rate
        self.z = n // BLOCK_COLUMNS
        self.base = np.array(_matrices()[(n, rate)], dtype=np.int64)
        self.m_blocks = len(self.base)
        self.kb = BLOCK_COLUMNS - self.m_blocks
        self.k = self.kb * self.z
        z = self.z
        checks = []
        variables = []
        for m, row in enumerate(self.base):
            for c, s in enumerate(row):
                if s < 0:
                    continue
                r = np.arange(z)
                checks.append(m * z + r)
                variables.append(c * z + (r + s) % z)
        check = np.concatenate(checks)
        variable = np.concatenate(variables)
        order = np.lexsort((variable, check))
        self.edge_check = check[order]
        self.edge_variable = variable[order]
        self.check_start = np.searchsorted(self.edge_check, np.arange(self.m_blocks * z))

    def syndrome(self, bits):
        bits = np.asarray(bits, dtype=np.int64)
        return np.bincount(self.edge_check, weights=bits[self.edge_variable],
                           minlength=self.n - self.k).astype(np.int64) & 1

    def _block_product(self, s, vector):
        """The shifted identity with shift s times a Z-bit vector."""
        return np.roll(vector, -s)

    def encode(self, info):
        """Systematic codeword of K information bits, information first."""
        info = np.asarray(info, dtype=np.uint8)
        assert len(info) == self.k
        z = self.z
        lam = np.zeros((self.m_blocks, z), dtype=np.uint8)
        for m in range(self.m_blocks):
            for c in range(self.kb):
                s = self.base[m, c]
                if s >= 0:
                    lam[m] ^= self._block_product(s, info[c * z:(c + 1) * z])
        parity = np.zeros((self.m_blocks, z), dtype=np.uint8)
        # The first parity column has shifts 1, 0, 1 and the dual diagonal cancels in the sum
        parity[0] = np.bitwise_xor.reduce(lam, axis=0)
        for m in range(self.m_blocks - 1):
            acc = lam[m].copy()
            for j in range(m + 1):
                s = self.base[m, self.kb + j]
                if s >= 0:
                    acc ^= self._block_product(s, parity[j])
            parity[m + 1] = acc
        return np.concatenate((info, parity.reshape(-1)))

    def decode(self, llr, iterations=50):
        """Sum-product decoding of n LLRs (positive favours 0); returns (bits, iterations, ok)."""
        llr = np.asarray(llr, dtype=float)
        ev = self.edge_variable
        starts = self.check_start
        r = np.zeros(len(ev))
        posterior = llr.copy()
        bits = (posterior < 0).astype(np.uint8)
        if not self.syndrome(bits).any():
            return bits, 0, True
        for iteration in range(1, iterations + 1):
            q = posterior[ev] - r
            magnitude = np.minimum(np.abs(q), 40.0)
            phi = -np.log(np.tanh(np.maximum(magnitude, 1e-12) / 2))
            negative = (q < 0).astype(np.int64)
            total_phi = np.add.reduceat(phi, starts)
            total_sign = np.add.reduceat(negative, starts) & 1
            check = self.edge_check
            other = np.maximum(total_phi[check] - phi, 1e-12)
            value = -np.log(np.tanh(np.minimum(other, 40.0) / 2))
            sign = 1 - 2 * (total_sign[check] ^ negative)
            r = sign * value
            posterior = llr + np.bincount(ev, weights=r, minlength=self.n)
            bits = (posterior < 0).astype(np.uint8)
            if not self.syndrome(bits).any():
                return bits, iteration, True
        return bits, iterations, False


@lru_cache(maxsize=None)
def code(n, rate):
    return Code(n, tuple(rate))


@dataclass
class CodewordParams:
    """Codeword layout of an LDPC PPDU, with the fields of kd_pkg::kd_ldpc_params_t."""
    n_sym: int
    n_sym_init: int
    rate: tuple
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
    n_shrt: int
    n_punc: int
    n_rep: int

    @property
    def k(self):
        return self.length * self.rate[0] // self.rate[1]

    def _split(self, base, extra, i):
        return base + (1 if i < extra else 0)

    def shorten(self, i):
        return self._split(self.shorten_base, self.shorten_extra, i)

    def puncture(self, i):
        return self._split(self.puncture_base, self.puncture_extra, i)

    def repeat(self, i):
        return self._split(self.repeat_base, self.repeat_extra, i)

    def info_bits(self, i):
        return self.k - self.shorten(i)

    def sent_bits(self, i):
        """Transmitted bits of codeword i before repetition."""
        return self.length - self.shorten(i) - self.puncture(i)

    def fields(self):
        """The kd_ldpc_params_t fields by name."""
        return {name: getattr(self, name) for name in (
            "length", "n_cw", "shorten_base", "shorten_extra", "puncture_base",
            "puncture_extra", "repeat_base", "repeat_extra", "n_pld", "n_avbits")}


def _select(n_avbits, n_pld, num, den):
    """N_CW and L_LDPC from the available and payload bits; comparisons in exact integers."""
    # N_avbits >= N_pld + X (1 - R) is den N_avbits >= den N_pld + X (den - num)
    def fits(extra):
        return den * n_avbits >= den * n_pld + extra * (den - num)
    if n_avbits <= 648:
        return 1, 1296 if fits(912) else 648
    if n_avbits <= 1296:
        return 1, 1944 if fits(1464) else 1296
    if n_avbits <= 1944:
        return 1, 1944
    if n_avbits <= 2592:
        return 2, 1944 if fits(2916) else 1296
    return -(-n_pld * den // (1944 * num)), 1944


def _spread(total, n_cw):
    return total // n_cw, total % n_cw


def needs_extra_symbol(n_punc, n_shrt, n_cw, length, num, den):
    """The transmitter's rule for the LDPC extra symbol, in exact integers."""
    parity = n_cw * length * (den - num)          # den times N_CW L (1 - R)
    # N_punc > 0.1 N_CW L (1 - R)  and  N_shrt < 1.2 N_punc R / (1 - R),  or  N_punc > 0.3 ...
    first = 10 * den * n_punc > parity and 10 * n_shrt * (den - num) < 12 * n_punc * num
    return first or 10 * den * n_punc > 3 * parity


def layout(n_sym_init, n_pld, n_cbps, rate, extra):
    """Codeword layout from N_SYM_init, N_pld and the extra-symbol bit."""
    num, den = rate
    n_avbits = n_sym_init * n_cbps
    n_cw, length = _select(n_avbits, n_pld, num, den)
    k_total = n_cw * length * num // den
    n_shrt = max(0, k_total - n_pld)
    if extra:
        n_avbits += n_cbps
    n_punc = max(0, n_cw * length - n_avbits - n_shrt)
    n_rep = max(0, n_avbits - n_cw * length * (den - num) // den - n_pld)
    shorten = _spread(n_shrt, n_cw)
    puncture = _spread(n_punc, n_cw)
    repeat = _spread(n_rep, n_cw)
    return CodewordParams(n_sym_init + int(bool(extra)), n_sym_init, (num, den), length, n_cw,
                          shorten[0], shorten[1], puncture[0], puncture[1],
                          repeat[0], repeat[1], n_pld, n_avbits, n_shrt, n_punc, n_rep)


def tx_extra(n_sym_init, n_pld, n_cbps, rate):
    """Whether the transmitter sets the LDPC extra symbol bit."""
    p = layout(n_sym_init, n_pld, n_cbps, rate, False)
    return needs_extra_symbol(p.n_punc, p.n_shrt, p.n_cw, p.length, *rate)


def codeword_params(width, mcs, aggregation, length, ldpc_extra):
    """Codeword layout that the receiver computes from the SIG of an LDPC PPDU.

    Returns a CodewordParams with n_sym and every kd_ldpc_params_t field, or None when the
    width and MCS pair is invalid or the SIG leaves no data symbol.
    """
    params = phy.mcs_params(width, mcs)
    if params is None:
        return None
    _, n_cbps, n_dbps, rate = params
    extra = int(bool(ldpc_extra))

    # Take N_pld in whole symbols for both aggregation values
    if aggregation:
        n_sym_init = length - extra
        if n_sym_init < 1:
            return None
    else:
        if length < 1:
            return None
        n_sym_init = -(-(8 * length + phy.SERVICE_BITS) // n_dbps)
    return layout(n_sym_init, n_sym_init * n_dbps, n_cbps, rate, extra)


def encode(params, data):
    """Coded bits of a data field: N_pld scrambled bits in, N_avbits coded bits out."""
    data = np.asarray(data, dtype=np.uint8)
    assert len(data) == params.n_pld
    c = code(params.length, params.rate)
    out = []
    position = 0
    for i in range(params.n_cw):
        n_info = params.info_bits(i)
        info = np.zeros(c.k, dtype=np.uint8)
        info[:n_info] = data[position:position + n_info]
        position += n_info
        word = c.encode(info)
        kept = np.concatenate((word[:n_info], word[c.k:c.n - params.puncture(i)]))
        repeat = params.repeat(i)
        assert repeat <= len(kept), "repetition wraps"
        out.append(np.concatenate((kept, kept[:repeat])))
    coded = np.concatenate(out)
    assert len(coded) == params.n_avbits
    return coded


def codeword_llrs(params, llrs, i, offset):
    """Full-length LLRs of codeword i from the channel LLRs starting at offset."""
    c = code(params.length, params.rate)
    n_info = params.info_bits(i)
    sent = params.sent_bits(i)
    repeat = params.repeat(i)
    rx = np.asarray(llrs[offset:offset + sent + repeat], dtype=float)
    assert repeat <= sent, "repetition wraps"
    combined = rx[:sent].copy()
    combined[:repeat] += rx[sent:sent + repeat]
    full = np.zeros(c.n)
    full[:n_info] = combined[:n_info]
    full[n_info:c.k] = 1e3          # shortened bits are known zeros
    kept_parity = sent - n_info
    full[c.k:c.k + kept_parity] = combined[n_info:]
    return full, offset + sent + repeat


def decode(params, llrs, iterations=50):
    """Decode N_avbits LLRs (positive favours 0) into N_pld bits; returns (bits, failed count)."""
    c = code(params.length, params.rate)
    out = []
    failed = 0
    offset = 0
    for i in range(params.n_cw):
        if offset >= len(llrs):
            break
        full, offset = codeword_llrs(params, llrs, i, offset)
        bits, _, ok = c.decode(full, iterations)
        failed += int(not ok)
        out.append(bits[:params.info_bits(i)])
    bits = np.concatenate(out) if out else np.zeros(0, dtype=np.uint8)
    return bits, failed


def tone_map(n_sd, d_tm):
    """Data tone t(k) of constellation point k."""
    k = np.arange(n_sd)
    return d_tm * (k % (n_sd // d_tm)) + (k * d_tm) // n_sd
