#!/usr/bin/env python3
"""Write SIG vectors and their expected parse, rate and PPDU end for tb_sig."""

import math
import random
import sys
from fractions import Fraction
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TABLE_FILE = ROOT / "dv" / "tables" / "kd_tables.txt"
sys.path.insert(0, str(ROOT / "dv" / "model"))

from kdmodel import ldpc, phy  # noqa: E402

FIELDS = ("MU_SU", "STBC", "UPLINK", "BW", "NSTS", "ID", "SGI", "CODING", "LDPC_EXTRA", "MCS",
          "SMOOTHING", "AGGREGATION", "LENGTH", "RESPONSE", "TRAVELING", "NDP", "CRC", "TAIL",
          "RESERVED")
DATA_FIELDS = tuple(name for name in FIELDS if name not in ("CRC", "TAIL"))
FMT_1M = 2
BW_1MHZ = 4
SIG_LENGTH = {0: 48, 1: 48, FMT_1M: 36}
LAYOUT_BASE = {0: 0x400, 1: 0x480, FMT_1M: 0x580}
SERVICE_BITS = 8
TAIL_BITS = 6
DATA_TONES = {0: 52, 1: 108, 2: 234, 3: 468, BW_1MHZ: 24}
MCS_RATES = [(1, Fraction(1, 2)), (2, Fraction(1, 2)), (2, Fraction(3, 4)), (4, Fraction(1, 2)),
             (4, Fraction(3, 4)), (6, Fraction(2, 3)), (6, Fraction(3, 4)), (6, Fraction(5, 6)),
             (8, Fraction(3, 4)), (8, Fraction(5, 6))]
NO_EVENT = 7
EV_SIG_CRC, EV_UNSUPPORTED, EV_ID_FILTER = 0, 1, 2
OFFSET_NONE, OFFSET_OWN, OFFSET_OTHER, OFFSET_OWN_THEN_OTHER = 0, 1, 2, 3
# The previous PPDU got its offset and was abandoned before its SIG, then this PPDU's
# offset never comes, comes after the SIG bits but before the result, or after the result
OFFSET_STALE_MISSING, OFFSET_STALE_LATE_PARSE, OFFSET_STALE_LATE_DONE = 4, 5, 6
# The own offset comes only while the unit is disabled, so it must not be taken
OFFSET_DISABLED = 7
OFFSET_USED = (OFFSET_OWN, OFFSET_OWN_THEN_OTHER, OFFSET_STALE_LATE_PARSE)
BUILDS = {"ap": (2, 9), "sta": (1, 7)}
WIDTH_MHZ = {0: 2, 1: 4, 2: 8}
LDPC_LENGTH_CODE = {648: 0, 1296: 1, 1944: 2}
LDPC_FIELDS = ("n_cw", "shorten_base", "shorten_extra", "puncture_base", "puncture_extra",
               "repeat_base", "repeat_extra", "n_pld", "n_avbits")
# How the bench checks ctx.ldpc_params: not at all, against the model, or all zero
PARAMS_SKIP, PARAMS_MODEL, PARAMS_ZERO = 0, 1, 2


def ldpc_edges():
    """SIGs whose available bits sit on a selection limit, or meet a length margin exactly or
    just miss it, or whose payload fills its 1944-bit codewords exactly. The rule only picks
    the stimulus; the expected layout still comes from the model."""
    kinds = {}
    for width in (2, 4, 8):
        for mcs in range(10):
            params = phy.mcs_params(width, mcs)
            if params is None:
                continue
            num, den = params[3]
            for aggregation in (0, 1):
                for length in range(512):
                    layout = ldpc.codeword_params(width, mcs, aggregation, length, 0)
                    if layout is None:
                        continue
                    available, payload = layout.n_avbits, layout.n_pld
                    names = []
                    if available in (648, 1296, 1944, 2592):
                        names.append(f"limit{available}")
                    for low, high, margin in ((0, 648, 912), (648, 1296, 1464), (1944, 2592, 2916)):
                        if low < available <= high:
                            difference = den * available - den * payload - margin * (den - num)
                            if difference == 0:
                                names.append(f"margin{margin}_met")
                            elif -den <= difference < 0:
                                names.append(f"margin{margin}_missed")
                    if available > 2592 and payload % (1944 * num // den) == 0:
                        names.append("full_codewords")
                    for name in names:
                        kinds.setdefault(name, []).append((width, mcs, aggregation, length))
    edges = []
    for name, found in sorted(kinds.items()):
        picked = found if name.startswith("margin") else found[::max(1, len(found) // 3)][:3]
        edges += [(name, *sig) for sig in picked]
    return edges


def ldpc_layout_1mhz(values):
    """The model's layout rule applied with the 1 MHz N_CBPS and N_DBPS of the documents, MCS 10
    with 12 and 6, the bits before the repetition."""
    mcs = values["MCS"]
    if mcs > 10:
        return None
    if mcs == 10:
        n_cbps, n_dbps, rate = 12, 6, (1, 2)
    else:
        bits, rate = MCS_RATES[mcs]
        n_cbps = DATA_TONES[BW_1MHZ] * bits
        n_dbps = int(n_cbps * rate)
        rate = (rate.numerator, rate.denominator)
    extra = int(bool(values["LDPC_EXTRA"]))
    length = values["LENGTH"]
    if values["AGGREGATION"]:
        n_sym_init = length - extra
        if n_sym_init < 1:
            return None
    else:
        if length < 1:
            return None
        n_sym_init = -(-(8 * length + SERVICE_BITS) // n_dbps)
    return ldpc.layout(n_sym_init, n_sym_init * n_dbps, n_cbps, rate, extra)


def ldpc_layout(values):
    """The model's codeword layout of an LDPC SIG with one stream, or None."""
    if not values["CODING"] or values["STBC"] or values["NSTS"]:
        return None
    if values["FMT"] == FMT_1M:
        return ldpc_layout_1mhz(values)
    if values["BW"] not in WIDTH_MHZ:
        return None
    return ldpc.codeword_params(WIDTH_MHZ[values["BW"]], values["MCS"], values["AGGREGATION"],
                                values["LENGTH"], values["LDPC_EXTRA"])


def read_tables():
    memory = {}
    for line in TABLE_FILE.read_text().splitlines():
        text = line.split("#", 1)[0].split()
        if len(text) == 2:
            memory[int(text[0], 16)] = int(text[1], 16)
    layout = []
    for fmt in range(3):
        entries = {}
        for index, name in enumerate(FIELDS):
            data = memory.get(LAYOUT_BASE[fmt] + index * 4, 0)
            entries[name] = (data & 0x3F, (data >> 8) & 0xF)
        layout.append(entries)
    crc = {0: memory[0x500], 1: memory[0x500], FMT_1M: memory[0x504]}
    return layout, crc


def crc_value(bits, crc):
    polynomial, init, xor_out, covered = crc & 0xFF, (crc >> 8) & 0xFF, (crc >> 16) & 0xFF, \
        (crc >> 24) & 0x3F
    register = init
    for bit in bits[:covered]:
        feedback = bit ^ (register >> 7)
        register = (register << 1) & 0xFF
        if feedback:
            register ^= polynomial
    return register ^ xor_out


def pack(layout, crc, fmt, values):
    bits = [0] * 48
    for name in DATA_FIELDS:
        offset, width = layout[fmt][name]
        for i in range(width):
            bits[offset + i] = (values.get(name, 0) >> i) & 1
    result = crc_value(bits, crc[fmt])
    offset, width = layout[fmt]["CRC"]
    for i in range(width):
        bits[offset + i] = (result >> (7 - i)) & 1
    return bits


def unpack(layout, crc, fmt, bits):
    """Fields and CRC check of 48 received bits, a truncated CRC can miss an error."""
    values = {"FMT": fmt}
    for name in DATA_FIELDS:
        offset, width = layout[fmt][name]
        values[name] = sum(bits[offset + i] << i for i in range(width))
    result = crc_value(bits, crc[fmt])
    offset, width = layout[fmt]["CRC"]
    crc_ok = int(all(bits[offset + i] == (result >> (7 - i)) & 1 for i in range(width)))
    return values, crc_ok


def n_dbps(width, mcs, streams):
    if streams == 0:
        return None
    if width == BW_1MHZ and mcs == 10:
        return 6 * streams
    if mcs > 9:
        return None
    bits, rate = MCS_RATES[mcs]
    value = DATA_TONES[width] * bits * streams * rate
    return int(value) if value.denominator == 1 else None


def expected(values, cfg, build):
    """Return the expected result of one SIG, parsed from its own fields."""
    max_bw, max_mcs = BUILDS[build]
    narrow = values["FMT"] == FMT_1M
    n_sts = values["NSTS"] + 1
    stbc = values["STBC"]
    streams = n_sts // 2 if stbc and n_sts % 2 == 0 else (0 if stbc else n_sts)
    rate = n_dbps(BW_1MHZ if narrow else values["BW"], values["MCS"], streams)
    length = values["LENGTH"]
    ldpc = values["CODING"]
    n_sym = 0
    if rate is not None:
        if values["AGGREGATION"]:
            n_sym = length
        else:
            tail = 0 if ldpc else TAIL_BITS
            n_sym = math.ceil((SERVICE_BITS + 8 * length + tail) / rate)
            if stbc:
                n_sym += n_sym % 2
            if ldpc and values["LDPC_EXTRA"]:
                n_sym += 2 if stbc else 1
        if values["NDP"]:
            n_sym = 0
    layout = ldpc_layout(values)
    ldpc_ok = cfg["ldpc_enable"] and layout is not None
    if layout is not None and not values["NDP"]:
        n_sym = layout.n_sym
    # A 1 MHz SIG has no bandwidth field, and MCS 10 exists there in both builds
    width_ok = narrow or (values["BW"] == cfg["bw"] and values["BW"] <= max_bw)
    mcs_ok = values["MCS"] <= max_mcs or (narrow and values["MCS"] == 10)
    # An aggregated BCC data field must leave a bit after its tail for the MPDU unit
    bcc_ok = not values["AGGREGATION"] or (rate is not None and length * rate > TAIL_BITS)
    supported = (rate is not None and (bcc_ok if not ldpc else ldpc_ok) and not values["MU_SU"]
                 and not stbc and values["NSTS"] == 0 and not values["NDP"] and width_ok
                 and mcs_ok)
    pairs = [(cfg["en0"], cfg["id0"], cfg["ul0"]), (cfg["en1"], cfg["id1"], cfg["ul1"])]
    id_match = not cfg["id_filter"] or narrow or any(
        en and ident == values["ID"] and up == values["UPLINK"] for en, ident, up in pairs)
    t_u = 32 if cfg["bw"] == BW_1MHZ else 64 << cfg["bw"]
    t_cp = t_u // 4
    t_s = t_u + t_cp
    n_ltf = {1: 1, 2: 2, 3: 4, 4: 4}[n_sts]
    preamble = 2 * t_cp + 2 * t_u + 2 * t_s
    if narrow:
        # LTF1 of four symbols and SIG of six: 400 samples after the STF
        preamble = 10 * t_s + t_s * (n_ltf - 1)
    elif values["FMT"]:
        preamble += t_s * (2 + n_ltf)
    else:
        preamble += t_s * (n_ltf - 1)
    start = cfg["stf_end"]
    if cfg["sto_mode"] in OFFSET_USED:
        start += cfg["sto"]
    data = 0
    if n_sym:
        data = t_s + (n_sym - 1) * (t_s - t_cp // 2 if values["SGI"] else t_s)
    if layout is not None:
        data_bits = layout.n_pld
    elif values["AGGREGATION"]:
        data_bits = n_sym * (rate or 0) - TAIL_BITS
    else:
        data_bits = SERVICE_BITS + 8 * length
    return {
        "end_valid": int(rate is not None),
        "supported": int(supported),
        "id_match": int(id_match),
        "end_index": (start + preamble + data) % (1 << 24),
        "data_start": (start + preamble) % (1 << 24),
        "n_sym": n_sym,
        "n_dbps": rate or 0,
        "n_data_bits": data_bits,
    }


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    layout, crc = read_tables()
    rng = random.Random(2024)
    offset_rng = random.Random(2025)

    with open(build / "sig_tables.txt", "w") as handle:
        for fmt in range(3):
            for name in FIELDS:
                offset, width = layout[fmt][name]
                handle.write(f"{width:x} {offset:x}\n")
        handle.write(f"{crc[0]:08x}\n{crc[FMT_1M]:08x}\n")

    cases = []

    def base(**changes):
        values = {name: 0 for name in DATA_FIELDS}
        values.update(FMT=0, ID=90, MCS=0, LENGTH=100)
        values.update(changes)
        return values

    def config(**changes):
        cfg = dict(bw=0, id_filter=0, en0=1, id0=90, ul0=0, en1=0, id1=0, ul1=0,
                   stf_end=rng.randrange(1 << 24), sto=0, sto_mode=OFFSET_NONE, detect=None,
                   ldpc_enable=0)
        cfg.update(changes)
        return cfg

    def add(name, values, cfg, corrupt=None):
        cases.append((name, values, cfg, corrupt))

    # Good SIGs over widths, MCS, lengths, aggregation and guard interval
    for width in range(3):
        for mcs in range(10):
            for aggregation, length in ((0, 1), (0, 100), (0, 511), (1, 1), (1, 37), (1, 511)):
                for sgi in (0, 1):
                    fmt = (mcs + length + sgi) % 2
                    add(f"rate_w{width}_m{mcs}_a{aggregation}_l{length}_g{sgi}",
                        base(FMT=fmt, BW=width, MCS=mcs, AGGREGATION=aggregation, LENGTH=length,
                             SGI=sgi, BW_DUMMY=0), config(bw=width))
    # 16 MHz field and SIG bandwidth mismatch
    add("bw16_mismatch", base(BW=3, MCS=2), config(bw=0))
    add("bw_mismatch_4_in_2", base(BW=1, MCS=1), config(bw=0))
    add("bw_mismatch_2_in_8", base(BW=0, MCS=1, FMT=1), config(bw=2))

    # CRC failures: a data bit and a CRC bit flipped
    add("crc_data_bit", base(MCS=3), config(), corrupt=5)
    add("crc_field_bit", base(MCS=3), config(), corrupt=layout[0]["CRC"][0] + 1)
    add("crc_long_bit", base(FMT=1, MCS=2), config(), corrupt=30)

    # Each unsupported case, LDPC with its enable clear
    add("ldpc", base(CODING=1, MCS=2, LENGTH=103), config())
    add("ldpc_extra", base(CODING=1, LDPC_EXTRA=1, MCS=2, LENGTH=103), config())
    add("ldpc_disabled_w8_mcs9_aggregated", base(CODING=1, MCS=9, BW=2, AGGREGATION=1, LENGTH=20),
        config(bw=2))
    add("mu", base(FMT=1, MU_SU=1, MCS=1), config())
    add("stbc", base(STBC=1, NSTS=1, MCS=1, LENGTH=200), config())
    add("stbc_ldpc_extra", base(STBC=1, NSTS=1, CODING=1, LDPC_EXTRA=1, MCS=1), config())
    add("stbc_odd_streams", base(STBC=1, NSTS=0, MCS=1), config())
    add("two_streams", base(NSTS=1, MCS=0, LENGTH=256), config())
    add("three_streams_long", base(FMT=1, NSTS=2, MCS=4, LENGTH=300), config(bw=1, bw_x=0))
    add("four_streams", base(NSTS=3, MCS=9, LENGTH=300), config())
    add("ndp", base(NDP=1, LENGTH=0), config())
    add("mcs8_sta", base(MCS=8, BW=1), config(bw=1))
    add("mcs9_2mhz_one_stream", base(MCS=9, BW=0), config(bw=0))
    add("mcs9_2mhz_three_streams", base(MCS=9, BW=0, NSTS=2, FMT=1), config(bw=0))
    for mcs in (10, 11, 15):
        add(f"reserved_mcs{mcs}", base(MCS=mcs), config())

    # ID filter pairs
    add("id_pair0", base(ID=90), config(id_filter=1))
    add("id_pair1", base(ID=17, UPLINK=1), config(id_filter=1, en1=1, id1=17, ul1=1))
    add("id_pair1_uplink_differs", base(ID=17, UPLINK=0),
        config(id_filter=1, en1=1, id1=17, ul1=1))
    add("id_no_pair", base(ID=300), config(id_filter=1, en1=1, id1=17))
    add("id_pair_disabled", base(ID=90), config(id_filter=1, en0=0))
    add("id_filter_off", base(ID=300), config(id_filter=0))
    add("id_unsupported_first", base(ID=300, CODING=1), config(id_filter=1))

    # Timing offset from the estimator moves the end and the data start
    add("end_offset_positive", base(MCS=0, LENGTH=100), config(sto=5, sto_mode=OFFSET_OWN))
    add("end_offset_negative", base(MCS=2, LENGTH=60, SGI=1), config(sto=-7, sto_mode=OFFSET_OWN))
    add("end_offset_wrap", base(FMT=1, MCS=1, BW=1), config(bw=1, stf_end=(1 << 24) - 3, sto=6,
                                                             sto_mode=OFFSET_OWN))
    add("end_offset_extremes", base(MCS=4, BW=2), config(bw=2, sto=-128, sto_mode=OFFSET_OWN))
    add("end_offset_other_tag", base(MCS=0, LENGTH=100), config(sto=9, sto_mode=OFFSET_OTHER))
    add("end_offset_own_then_other", base(MCS=3, LENGTH=40),
        config(sto=-4, sto_mode=OFFSET_OWN_THEN_OTHER))
    add("end_offset_missing_filtered", base(ID=300), config(id_filter=1, sto_mode=OFFSET_NONE))
    add("end_offset_sig_crc", base(MCS=3), config(sto=3, sto_mode=OFFSET_OWN), corrupt=7)
    add("end_offset_while_disabled", base(MCS=1, LENGTH=70), config(sto=11,
                                                                     sto_mode=OFFSET_DISABLED))
    add("end_offset_while_disabled_long", base(FMT=1, MCS=5, LENGTH=30, BW=2),
        config(bw=2, sto=-9, sto_mode=OFFSET_DISABLED))

    # An abandoned PPDU's offset must not reach the next PPDU, with and without its detection
    for detect in (1, 0):
        suffix = "" if detect else "_no_detect"
        add(f"stale_offset_missing{suffix}", base(MCS=1, LENGTH=80),
            config(sto=6, sto_mode=OFFSET_STALE_MISSING, detect=detect))
        add(f"stale_offset_late_parse{suffix}", base(FMT=1, MCS=2, LENGTH=90, BW=1),
            config(bw=1, sto=-5, sto_mode=OFFSET_STALE_LATE_PARSE, detect=detect))
        add(f"stale_offset_late_done{suffix}", base(MCS=4, LENGTH=120, SGI=1, BW=2),
            config(bw=2, sto=9, sto_mode=OFFSET_STALE_LATE_DONE, detect=detect))

    # Data fields that leave no bit for the MPDU unit, and the shortest that leave some
    for width in range(3):
        for fmt in (0, 1):
            add(f"empty_w{width}_f{fmt}_a1_l0", base(FMT=fmt, BW=width, MCS=width + fmt,
                                                     AGGREGATION=1, LENGTH=0), config(bw=width))
            add(f"empty_ldpc_w{width}_f{fmt}_a1_l0",
                base(FMT=fmt, BW=width, MCS=width, CODING=1, AGGREGATION=1, LENGTH=0),
                config(bw=width, ldpc_enable=1))
            add(f"empty_ldpc_w{width}_f{fmt}_a1_x1_l1",
                base(FMT=fmt, BW=width, MCS=width, CODING=1, LDPC_EXTRA=1, AGGREGATION=1,
                     LENGTH=1), config(bw=width, ldpc_enable=1))
            add(f"empty_ldpc_w{width}_f{fmt}_a0_l0",
                base(FMT=fmt, BW=width, MCS=width, CODING=1, LENGTH=0),
                config(bw=width, ldpc_enable=1))
        add(f"empty_w{width}_m0_a1_l1", base(BW=width, MCS=0, AGGREGATION=1, LENGTH=1),
            config(bw=width))
    for mcs, length in ((10, 0), (10, 1), (0, 0), (3, 0), (10, 2), (10, 3), (0, 1), (0, 2)):
        for sgi in (0, 1):
            add(f"empty_1m_m{mcs}_a1_l{length}_g{sgi}",
                base(FMT=FMT_1M, MCS=mcs, AGGREGATION=1, LENGTH=length, SGI=sgi),
                config(bw=BW_1MHZ))
    for extra, aggregation, length in ((0, 1, 0), (1, 1, 1), (0, 0, 0)):
        add(f"empty_ldpc_1m_m10_a{aggregation}_x{extra}_l{length}",
            base(FMT=FMT_1M, MCS=10, CODING=1, LDPC_EXTRA=extra, AGGREGATION=aggregation,
                 LENGTH=length), config(bw=BW_1MHZ, ldpc_enable=1))

    # LDPC layout over every width, MCS, aggregation and extra-symbol setting
    ldpc_rng = random.Random(2026)
    for width in range(3):
        for mcs in range(10):
            for aggregation, lengths in ((0, (0, 1, 100, 511)), (1, (0, 1, 2, 37, 511))):
                for extra in (0, 1):
                    for length in lengths:
                        fmt = (width + mcs + length) % 2
                        sgi = (mcs + extra + length) % 2
                        add(f"ldpc_w{width}_m{mcs}_a{aggregation}_x{extra}_l{length}",
                            base(FMT=fmt, BW=width, MCS=mcs, CODING=1, LDPC_EXTRA=extra,
                                 AGGREGATION=aggregation, LENGTH=length, SGI=sgi),
                            config(bw=width, ldpc_enable=1, stf_end=ldpc_rng.randrange(1 << 24),
                                   sto=ldpc_rng.randrange(-20, 20), sto_mode=OFFSET_OWN))

    # Selection limits and margins
    for kind, width, mcs, aggregation, length in ldpc_edges():
        bw = {2: 0, 4: 1, 8: 2}[width]
        add(f"ldpc_edge_{kind}_w{bw}_m{mcs}_a{aggregation}_l{length}",
            base(BW=bw, MCS=mcs, CODING=1, AGGREGATION=aggregation, LENGTH=length,
                 FMT=length % 2),
            config(bw=bw, ldpc_enable=1, stf_end=ldpc_rng.randrange(1 << 24)))

    # Short and two-codeword PSDUs at 8 MHz MCS 9, then the same with the enable clear
    for length in (14, 75, 76, 400):
        for extra in (0, 1):
            add(f"ldpc_psdu{length}_x{extra}_w8_mcs9",
                base(BW=2, MCS=9, CODING=1, LDPC_EXTRA=extra, LENGTH=length, FMT=length % 2),
                config(bw=2, ldpc_enable=1, stf_end=ldpc_rng.randrange(1 << 24)))
    # Unaggregated SIGs whose layout differs between N_pld in symbols and in bytes: the padding
    # changes the shortening, the codeword count and the length, and gives the most repetition
    for name, bw, mcs, length, extra in (("w2_mcs0_l100", 0, 0, 100, 0),
                                         ("w2_mcs0_l100_extra", 0, 0, 100, 1),
                                         ("w2_mcs0_l240_count", 0, 0, 240, 0),
                                         ("w2_mcs2_l48_length", 0, 2, 48, 0),
                                         ("w8_mcs7_l1_extra_repeat", 2, 7, 1, 1),
                                         ("w8_mcs9_l1_extra_repeat", 2, 9, 1, 1)):
        add(f"ldpc_pld_{name}",
            base(BW=bw, MCS=mcs, CODING=1, LDPC_EXTRA=extra, LENGTH=length, FMT=length % 2),
            config(bw=bw, ldpc_enable=1, stf_end=ldpc_rng.randrange(1 << 24)))
    for length in (14, 400):
        add(f"ldpc_disabled_psdu{length}_w8_mcs9",
            base(BW=2, MCS=9, CODING=1, LENGTH=length),
            config(bw=2, ldpc_enable=0, stf_end=ldpc_rng.randrange(1 << 24)))

    # S1G_1M SIGs over MCS 0 to 10, lengths, aggregation and guard interval
    for mcs in range(11):
        for aggregation, length in ((0, 1), (0, 100), (0, 511), (1, 1), (1, 37), (1, 511)):
            for sgi in (0, 1):
                add(f"rate_1m_m{mcs}_a{aggregation}_l{length}_g{sgi}",
                    base(FMT=FMT_1M, MCS=mcs, AGGREGATION=aggregation, LENGTH=length, SGI=sgi,
                         LDPC_EXTRA=1, RESERVED=1), config(bw=BW_1MHZ))
    add("1m_reserved_bit_clear", base(FMT=FMT_1M, MCS=2, RESERVED=0), config(bw=BW_1MHZ))
    add("1m_crc_data_bit", base(FMT=FMT_1M, MCS=3), config(bw=BW_1MHZ), corrupt=9)
    add("1m_crc_field_bit", base(FMT=FMT_1M, MCS=10), config(bw=BW_1MHZ),
        corrupt=layout[FMT_1M]["CRC"][0] + 2)
    add("1m_two_streams", base(FMT=FMT_1M, NSTS=1, MCS=1, LENGTH=200), config(bw=BW_1MHZ))
    add("1m_four_streams", base(FMT=FMT_1M, NSTS=3, MCS=10, LENGTH=20), config(bw=BW_1MHZ))
    add("1m_stbc", base(FMT=FMT_1M, STBC=1, NSTS=1, MCS=0, LENGTH=40), config(bw=BW_1MHZ))
    add("1m_stbc_odd_streams", base(FMT=FMT_1M, STBC=1, MCS=0), config(bw=BW_1MHZ))
    add("1m_ndp", base(FMT=FMT_1M, NDP=1, LENGTH=0), config(bw=BW_1MHZ))
    for mcs in (11, 12, 15):
        add(f"1m_reserved_mcs{mcs}", base(FMT=FMT_1M, MCS=mcs), config(bw=BW_1MHZ))
    add("1m_id_filter_on", base(FMT=FMT_1M, MCS=10, LENGTH=30), config(bw=BW_1MHZ, id_filter=1,
                                                                        en0=1, id0=17))
    add("1m_ldpc_disabled", base(FMT=FMT_1M, CODING=1, MCS=10, LENGTH=30), config(bw=BW_1MHZ))
    add("1m_longest", base(FMT=FMT_1M, MCS=10, LENGTH=511), config(bw=BW_1MHZ, sto=-9,
                                                                    sto_mode=OFFSET_OWN))
    add("1m_longest_wrap", base(FMT=FMT_1M, MCS=10, LENGTH=511, SGI=1),
        config(bw=BW_1MHZ, stf_end=(1 << 24) - 100))
    add("1m_offset_other_tag", base(FMT=FMT_1M, MCS=4, LENGTH=90),
        config(bw=BW_1MHZ, sto=7, sto_mode=OFFSET_OTHER))
    for mcs in range(11):
        for aggregation, lengths in ((0, (1, 100, 511)), (1, (1, 2, 37, 511))):
            for extra in (0, 1):
                for length in lengths:
                    add(f"ldpc_1m_m{mcs}_a{aggregation}_x{extra}_l{length}",
                        base(FMT=FMT_1M, MCS=mcs, CODING=1, LDPC_EXTRA=extra,
                             AGGREGATION=aggregation, LENGTH=length, SGI=(mcs + length) % 2),
                        config(bw=BW_1MHZ, ldpc_enable=1, stf_end=ldpc_rng.randrange(1 << 24),
                               sto=ldpc_rng.randrange(-20, 20), sto_mode=OFFSET_OWN))

    # Random SIGs
    for number in range(260):
        values = base(FMT=rng.randrange(2) if number < 200 else FMT_1M)
        for name in DATA_FIELDS:
            offset, width = layout[values["FMT"]][name]
            if width:
                values[name] = rng.randrange(1 << width)
        values["MCS"] = rng.choice([rng.randrange(16), rng.randrange(10), rng.randrange(8)])
        for name in ("MU_SU", "STBC", "CODING", "NDP"):
            if layout[values["FMT"]][name][1] and rng.random() < 0.7:
                values[name] = 0
        if rng.random() < 0.6:
            values["NSTS"] = 0
        cfg = config(bw=BW_1MHZ if number >= 200 else rng.randrange(3),
                     id_filter=rng.randrange(2), id0=values["ID"] ^ (
            rng.randrange(2)), ul0=rng.randrange(2), en1=rng.randrange(2),
            id1=rng.randrange(512), ul1=rng.randrange(2))
        if rng.random() < 0.5 and cfg["bw"] != BW_1MHZ:
            values["BW"] = cfg["bw"]
        cfg.update(sto=offset_rng.randrange(-128, 128), sto_mode=offset_rng.randrange(7),
                   ldpc_enable=offset_rng.randrange(2))
        add(f"random_{number}", values, cfg,
            corrupt=rng.randrange(SIG_LENGTH[values["FMT"]]) if rng.random() < 0.1 else None)

    layouts = 0
    spread = 0
    with open(build / "sig_vectors.txt", "w") as handle:
        for index, (name, values, cfg, corrupt) in enumerate(cases):
            fmt = values["FMT"]
            for field in DATA_FIELDS:
                if layout[fmt][field][1] == 0:
                    values[field] = 0
                else:
                    values[field] &= (1 << layout[fmt][field][1]) - 1
            bits = pack(layout, crc, fmt, values)
            if corrupt is not None:
                bits[corrupt] ^= 1
            values, crc_ok = unpack(layout, crc, fmt, bits)
            word = sum(bit << i for i, bit in enumerate(bits))
            result = {build_name: expected(values, cfg, build_name) for build_name in BUILDS}
            tag = index % 16
            line = [name, fmt, f"{word:012x}", cfg["bw"], cfg["id_filter"], cfg["en0"], cfg["id0"],
                    cfg["ul0"], cfg["en1"], cfg["id1"], cfg["ul1"], f"{cfg['stf_end']:06x}", tag,
                    crc_ok, cfg["sto"], cfg["sto_mode"]]
            # The bench leaves out every eighth detection pulse unless the case says
            line.append(int(index % 8 != 6) if cfg["detect"] is None else cfg["detect"])
            line.append(cfg["ldpc_enable"])
            for build_name in BUILDS:
                r = result[build_name]
                supported = r["supported"] and crc_ok
                end_valid = r["end_valid"] and crc_ok
                if not crc_ok:
                    event = EV_SIG_CRC
                elif not supported:
                    event = EV_UNSUPPORTED
                elif not r["id_match"]:
                    event = EV_ID_FILTER
                else:
                    event = NO_EVENT
                line += [supported, r["id_match"], end_valid, f"{r['end_index']:06x}",
                         f"{r['data_start']:06x}", r["n_sym"], r["n_dbps"] if supported else 0,
                         r["n_data_bits"] if supported else 0, event]
            # Codeword layout, the same in both builds
            codewords = ldpc_layout(values) if crc_ok else None
            if codewords is not None:
                params = [PARAMS_MODEL, LDPC_LENGTH_CODE[codewords.length]] + [
                    getattr(codewords, name) for name in LDPC_FIELDS]
                layouts += 1
                spread += any(getattr(codewords, f"{name}_extra") for name in
                              ("shorten", "puncture", "repeat"))
            elif crc_ok and not values["CODING"]:
                params = [PARAMS_ZERO] + [0] * (1 + len(LDPC_FIELDS))
            else:
                params = [PARAMS_SKIP] + [0] * (1 + len(LDPC_FIELDS))
            line += [values["CODING"]] + params
            handle.write(" ".join(str(item) for item in line) + "\n")
    print(f"gen: {len(cases)} SIG vectors written to {build}, {layouts} with an LDPC layout "
          f"from the model, {spread} of them uneven over their codewords")


if __name__ == "__main__":
    main()
