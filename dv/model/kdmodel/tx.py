# PPDU transmitter

from dataclasses import dataclass, field

import numpy as np

from . import coding, ldpc, phy
from .tables import load as load_tables


@dataclass
class Ppdu:
    fmt: str = "short"
    width: int = 2
    mcs: int = 0
    sgi: bool = False
    traveling: bool = False
    aggregation: bool = False
    smoothing: bool = False
    id: int = 0
    uplink: bool = False
    psdu: bytes = b""
    seed: int = 0x5D
    response: int = 0
    corrupt_crc: bool = False
    allow_invalid: bool = False
    ldpc: bool = False
    ldpc_extra: object = None
    extra: dict = field(default_factory=dict)


@dataclass
class TxResult:
    samples: np.ndarray
    n_sym: int
    length: int
    sig_bits: list
    data_start: int
    symbol_starts: list
    ldpc_params: object = None


def psdu_capacity(width, mcs, n_sym):
    """PSDU bytes carried by n_sym symbols when aggregation is on."""
    n_dbps = phy.mcs_params(width, mcs)[2]
    return (n_sym * n_dbps - phy.SERVICE_BITS - phy.TAIL_BITS) // 8


def symbols_for(width, mcs, n_bytes):
    n_dbps = phy.mcs_params(width, mcs)[2]
    return -(-(8 * n_bytes + phy.SERVICE_BITS + phy.TAIL_BITS) // n_dbps)


def ldpc_psdu_capacity(width, mcs, n_sym_init):
    """PSDU bytes of an aggregated LDPC PPDU of n_sym_init symbols before the extra one."""
    n_dbps = phy.mcs_params(width, mcs)[2]
    return (n_sym_init * n_dbps - phy.SERVICE_BITS) // 8


def ldpc_symbols_for(width, mcs, n_bytes):
    """N_SYM_init of an LDPC data field of n_bytes, without the extra symbol."""
    n_dbps = phy.mcs_params(width, mcs)[2]
    return -(-(8 * n_bytes + phy.SERVICE_BITS) // n_dbps)


def ldpc_layout(ppdu):
    """(LENGTH, extra bit, codeword layout) of an LDPC PPDU."""
    _, n_cbps, n_dbps, rate = phy.mcs_params(ppdu.width, ppdu.mcs)
    n_sym_init = ldpc_symbols_for(ppdu.width, ppdu.mcs, len(ppdu.psdu))
    if ppdu.aggregation:
        if len(ppdu.psdu) != ldpc_psdu_capacity(ppdu.width, ppdu.mcs, n_sym_init):
            raise ValueError("an aggregated LDPC PSDU must fill N_SYM_init symbols")
        probe = ldpc.codeword_params(ppdu.width, ppdu.mcs, True, n_sym_init, 0)
    else:
        probe = ldpc.codeword_params(ppdu.width, ppdu.mcs, False, len(ppdu.psdu), 0)
    if ppdu.ldpc_extra is None:
        extra = ldpc.needs_extra_symbol(probe.n_punc, probe.n_shrt, probe.n_cw, probe.length,
                                        *rate)
    else:
        extra = bool(ppdu.ldpc_extra)
    length = n_sym_init + int(extra) if ppdu.aggregation else len(ppdu.psdu)
    params = ldpc.codeword_params(ppdu.width, ppdu.mcs, ppdu.aggregation, length, int(extra))
    return length, extra, params


def carrier_mcs(width, mcs):
    """MCS that carries the data field; an invalid pair is sent at the MCS below it."""
    if phy.mcs_params(width, mcs) is not None:
        return mcs
    carrier = mcs - 1
    assert phy.MCS_TABLE[carrier][0] == phy.MCS_TABLE[mcs][0]
    return carrier


def invalid_symbols(width, mcs, n_bytes):
    """Symbol count of an invalid pair, with N_DBPS rounded down."""
    bits, num, den = phy.MCS_TABLE[mcs]
    n_dbps = phy.PLANS[width].n_data * bits * num // den
    return -(-(8 * n_bytes + phy.SERVICE_BITS + phy.TAIL_BITS) // n_dbps)


def ofdm_symbol(plan, tones, n_tone, guard):
    spectrum = np.zeros(plan.n_fft, dtype=complex)
    for k, value in tones.items():
        spectrum[k % plan.n_fft] = value * plan.rotation(k)
    body = np.fft.ifft(spectrum) * plan.n_fft / np.sqrt(n_tone)
    return np.concatenate((body[plan.n_fft - guard:], body)) if guard else body


def stf_samples(plan, n_symbols, gain=1.0):
    body = ofdm_symbol(plan, plan.stf, len(plan.stf), 0) * gain
    total = n_symbols * (plan.n_fft + plan.guard)
    return np.tile(body, -(-total // len(body)))[:total]


def ltf1_samples(plan):
    """LTF1: a double guard and two symbols, and at 1 MHz two more with their own guards."""
    body = ofdm_symbol(plan, ltf_tones(plan), plan.n_used, 0)
    parts = [body[-2 * plan.guard:], body, body]
    if plan.width == 1:
        parts += [body[-plan.guard:], body, body[-plan.guard:], body]
    return np.concatenate(parts)


def sig_symbols_1mhz(plan, bits):
    """Six BPSK symbols of the 36-bit SIG at MCS 10."""
    coded = coding.conv_encode(np.array(bits, dtype=np.uint8))
    order = phy.interleave_map(24, 1, plan.n_columns)
    data_tones = [k for k in plan.used if k not in plan.pilots]
    out = []
    for index in range(len(coded) // 12):
        block = phy.repeat_block(coded[12 * index:12 * index + 12])
        interleaved = np.zeros(24, dtype=np.uint8)
        interleaved[order] = block
        tones = dict(zip(data_tones, 2.0 * interleaved - 1.0))
        tones.update(zip(plan.pilots, phy.sig_1mhz_pilots(index)))
        out.append(ofdm_symbol(plan, tones, plan.n_used, plan.guard))
    return out


def ltf_tones(plan):
    return dict(plan.ltf)


def sig_symbols(plan, bits, rotations):
    coded = coding.conv_encode(np.array(bits, dtype=np.uint8))
    order = phy.sig_interleave_map()
    n_sub = len(plan.sig_offsets)
    out = []
    for index, rotation in enumerate(rotations):
        block = coded[48 * index: 48 * index + 48]
        interleaved = np.zeros(48, dtype=np.uint8)
        interleaved[order] = block
        values = (2.0 * interleaved - 1.0) * rotation
        polarity = phy.POLARITY[index]
        tones = {}
        for offset in plan.sig_offsets:
            for k, v in zip(phy.SIG_DATA_TONES, values):
                tones[offset + k] = v
            for k, v in zip(phy.SIG_PILOTS, phy.SIG_PILOT_VALUES):
                tones[offset + k] = polarity * v
        out.append(ofdm_symbol(plan, tones, 52 * n_sub, plan.guard))
    return out


def sig_values(ppdu, length, ldpc_extra=False):
    return {
        "MU_SU": 0,
        "STBC": 0,
        "UPLINK": int(ppdu.uplink),
        "BW": phy.WIDTH_CODE.get(ppdu.width, 0),
        "NSTS": 0,
        "ID": ppdu.id,
        "SGI": int(ppdu.sgi),
        "CODING": int(ppdu.ldpc),
        # The 1 MHz SIG sends the bit as reserved, 1, with BCC
        "LDPC_EXTRA": int(bool(ldpc_extra) or (ppdu.width == 1 and not ppdu.ldpc)),
        "MCS": ppdu.mcs,
        "SMOOTHING": int(ppdu.smoothing),
        "AGGREGATION": int(ppdu.aggregation),
        "LENGTH": length,
        "RESPONSE": ppdu.response,
        "TRAVELING": int(ppdu.traveling),
        "NDP": 0,
        **ppdu.extra,
    }


def data_bits(ppdu, n_sym, n_dbps):
    total = n_sym * n_dbps

    # Cut the PSDU of an invalid pair to what its carrier MCS holds; no receiver decodes it
    psdu_bits = coding.bytes_to_bits(ppdu.psdu)[:total - phy.SERVICE_BITS - phy.TAIL_BITS]
    bits = np.zeros(total, dtype=np.uint8)
    start = phy.SERVICE_BITS
    bits[start:start + len(psdu_bits)] = psdu_bits
    scrambled = bits ^ coding.scrambler_sequence(ppdu.seed, total)

    # Place the tail right after the PSDU for aggregation 0 and at the very end for aggregation 1
    if ppdu.aggregation:
        tail = total - phy.TAIL_BITS
    else:
        tail = start + len(psdu_bits)
    scrambled[tail:tail + phy.TAIL_BITS] = 0
    return scrambled


def ldpc_data_bits(ppdu, params):
    """Scrambled SERVICE, PSDU and zero pad bits, N_pld in all."""
    bits = np.zeros(params.n_pld, dtype=np.uint8)
    psdu_bits = coding.bytes_to_bits(ppdu.psdu)
    bits[phy.SERVICE_BITS:phy.SERVICE_BITS + len(psdu_bits)] = psdu_bits
    return bits ^ coding.scrambler_sequence(ppdu.seed, params.n_pld)


def ldpc_tone_order(plan, n_sd):
    """Position among the data tones of each constellation point of an LDPC symbol."""
    return ldpc.tone_map(n_sd, ldpc.D_TM[plan.width])


def data_symbols(ppdu, plan, n_sym, tables, params=None):
    mcs = carrier_mcs(ppdu.width, ppdu.mcs)
    bits_per_tone, n_cbps, n_dbps, rate = phy.mcs_params(ppdu.width, mcs)
    copies = phy.repetition(ppdu.width, mcs)
    n_air = n_cbps * copies
    if params is not None:
        coded = ldpc.encode(params, ldpc_data_bits(ppdu, params))
        order = np.arange(n_air)
        tone_order = ldpc_tone_order(plan, plan.n_data)
    else:
        coded = coding.puncture(coding.conv_encode(data_bits(ppdu, n_sym, n_dbps)), rate)
        order = phy.interleave_map(n_air, bits_per_tone, plan.n_columns)
        tone_order = None
    points, labels = phy.constellation(bits_per_tone)
    weights = 1 << np.arange(bits_per_tone - 1, -1, -1)
    lookup = np.zeros(1 << bits_per_tone, dtype=complex)
    lookup[labels @ weights] = points
    symbols = []
    for n in range(n_sym):
        block = coded[n * n_cbps:(n + 1) * n_cbps]
        if copies > 1:
            block = phy.repeat_block(block)
        interleaved = np.zeros(n_air, dtype=np.uint8)
        interleaved[order] = block
        values = lookup[interleaved.reshape(-1, bits_per_tone) @ weights]
        if tone_order is not None:
            mapped = np.zeros(len(values), dtype=complex)
            mapped[tone_order] = values
            values = mapped
        if ppdu.traveling:
            pilots = tables.pilots(phy.TABLE_INDEX[ppdu.width], n)
        else:
            pilots = plan.pilots
        data_tones = [k for k in plan.used if k not in pilots]
        tones = dict(zip(data_tones, values))
        tones.update(zip(pilots, phy.pilot_values(plan, n, ppdu.traveling)))
        guard = plan.guard if (n == 0 or not ppdu.sgi) else plan.n_fft // 8
        symbols.append(ofdm_symbol(plan, tones, plan.n_used, guard))
    return symbols


def transmit(ppdu, tables=None):
    tables = tables or load_tables()
    plan = phy.PLANS[ppdu.width]
    params = phy.mcs_params(ppdu.width, ppdu.mcs)

    # Send an invalid pair only on request, with its data at the MCS below it
    ldpc_params = None
    ldpc_extra = False
    if ppdu.ldpc:
        if params is None:
            raise ValueError(f"MCS {ppdu.mcs} is not valid at {ppdu.width} MHz")
        length, ldpc_extra, ldpc_params = ldpc_layout(ppdu)
        n_sym = ldpc_params.n_sym
    elif params is None:
        if not ppdu.allow_invalid or ppdu.aggregation:
            raise ValueError(f"MCS {ppdu.mcs} is not valid at {ppdu.width} MHz")
        n_sym = invalid_symbols(ppdu.width, ppdu.mcs, len(ppdu.psdu))
    else:
        n_sym = symbols_for(ppdu.width, ppdu.mcs, len(ppdu.psdu))
    if ppdu.ldpc:
        pass
    elif ppdu.aggregation:
        if len(ppdu.psdu) != psdu_capacity(ppdu.width, ppdu.mcs, n_sym):
            raise ValueError("an aggregated PSDU must fill its last symbol")
        length = n_sym
    else:
        length = len(ppdu.psdu)
    if length >= 512:
        raise ValueError("LENGTH does not fit in 9 bits")

    fmt = "1m" if ppdu.width == 1 else ppdu.fmt
    bits = tables.pack_sig(fmt, sig_values(ppdu, length, ldpc_extra))
    if ppdu.corrupt_crc:
        offset = tables.field_position(fmt, "CRC")[0]
        bits[offset] ^= 1
    rotations = (1j, 1j) if fmt == "short" else (1j, 1.0)

    # Build the preamble field by field; the STF of an MCS 10 PPDU is 3 dB up
    boost = np.sqrt(2.0) if ppdu.width == 1 and ppdu.mcs == 10 else 1.0
    parts = [stf_samples(plan, plan.stf_symbols, boost)]
    parts.append(ltf1_samples(plan))
    if fmt == "1m":
        parts.extend(sig_symbols_1mhz(plan, bits))
    else:
        parts.extend(sig_symbols(plan, bits, rotations))
    if fmt == "long":
        parts.append(stf_samples(plan, 1))
        dltf = ofdm_symbol(plan, ltf_tones(plan), plan.n_used, plan.guard)
        parts.append(dltf)
        parts.append(dltf.copy())
    data_start = sum(len(p) for p in parts)

    symbols = data_symbols(ppdu, plan, n_sym, tables, ldpc_params)
    starts = []
    position = data_start
    for symbol in symbols:
        starts.append(position)
        position += len(symbol)
    samples = np.concatenate(parts + symbols)
    return TxResult(samples, n_sym, length, bits, data_start, starts, ldpc_params)
