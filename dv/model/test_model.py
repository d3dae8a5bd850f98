#!/usr/bin/env python3
# Reference model self-test

import filecmp
import os
import sys
import tempfile
import time
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_cases  # noqa: E402
import gen_levels  # noqa: E402
import gen_random  # noqa: E402
from kdmodel import cases, channel, coding, ldpc, ldpc_fixed, mac, phy, rx, tables, tx  # noqa: E402

TABLES = tables.load()
OWN = mac.mac_bytes(gen_cases.OWN_ADDRESS)


def independent_crc(bits, polynomial=0x13, width=4, covered=38):
    """SIG CRC by polynomial division: ones preset, complemented remainder."""
    message = 0
    for bit in bits[:covered]:
        message = (message << 1) | int(bit)
    message ^= ((1 << width) - 1) << (covered - width)
    dividend = message << width
    for shift in range(covered + width - 1, width - 1, -1):
        if dividend >> shift & 1:
            dividend ^= polynomial << (shift - width)
    return (dividend & ((1 << width) - 1)) ^ ((1 << width) - 1)


def test_sig_crc_known_answer():
    # Check the example of 26 message bits whose CRC-4 is 0101, c3 first, against both the
    # division above and the table-driven register over the same 26 bits
    example = [int(c) for c in "11011001110110100111101111"]
    assert independent_crc(example, covered=26) == 0b0101, "division misses the example"
    short = tables.load()
    short.crc["short"].bits = len(example)
    assert short.crc_result(example) >> 4 == 0b0101, "table CRC misses the example"

    # The S1G_1M entry covers exactly these 26 bits
    assert tables.load().crc_result(example, "1m") >> 4 == 0b0101, "1 MHz CRC misses it"


def test_sig_crc_round_trip():
    rng = np.random.default_rng(7)
    for fmt in tables.FORMATS:
        for _ in range(200):
            values = {"MCS": int(rng.integers(0, 10)), "LENGTH": int(rng.integers(0, 512)),
                      "ID": int(rng.integers(0, 512)), "BW": int(rng.integers(0, 3)),
                      "AGGREGATION": int(rng.integers(0, 2)), "SGI": int(rng.integers(0, 2)),
                      "TRAVELING": int(rng.integers(0, 2)), "UPLINK": int(rng.integers(0, 2)),
                      "SMOOTHING": int(rng.integers(0, 2)), "RESPONSE": int(rng.integers(0, 4))}
            bits = TABLES.pack_sig(fmt, values)
            fields, ok = TABLES.unpack_sig(fmt, bits)
            assert ok, "CRC-4 does not round-trip"
            for name, value in values.items():
                if TABLES.field_position(fmt, name)[1]:
                    assert fields[name] == value, name
            offset, width = TABLES.field_position(fmt, "CRC")
            reference = independent_crc(bits, covered=TABLES.crc[fmt].bits)
            assert [int(b) for b in bits[offset:offset + width]] == [
                (reference >> (width - 1 - i)) & 1 for i in range(width)], "CRC differs from division"
            broken = list(bits)
            broken[offset + int(rng.integers(0, width))] ^= 1
            assert not TABLES.unpack_sig(fmt, broken)[1], "corrupted CRC accepted"


def test_delimiter_crc_and_fcs():
    frame = mac.frame_with_length(gen_cases.OWN_ADDRESS, gen_cases.PEER_ADDRESS, 100, 1)
    assert zlib.crc32(frame[:-4]).to_bytes(4, "little") == frame[-4:]
    word = mac.delimiter(100)
    assert mac.delimiter_valid(word)
    # The CRC byte carries c7 in its first air bit (bit 0)
    crc = independent_crc(coding.bytes_to_bits(word[:2]), polynomial=0x107, width=8, covered=16)
    assert mac.reverse_byte(crc) == word[2]


def test_ldpc_encoder():
    # Every code of the table: each encoded word satisfies H c = 0, with information first
    rng = np.random.default_rng(11)
    assert len(ldpc.read_matrices()) == 12
    for n in ldpc.LENGTHS:
        for rate in ldpc.RATES:
            code = ldpc.code(n, rate)
            assert code.k == n * rate[0] // rate[1]
            for _ in range(4):
                info = rng.integers(0, 2, code.k).astype(np.uint8)
                word = code.encode(info)
                assert not code.syndrome(word).any(), f"H c != 0 for {n} {rate}"
                assert (word[:code.k] == info).all()
                broken = word.copy()
                broken[int(rng.integers(0, n))] ^= 1
                assert code.syndrome(broken).any()


def ldpc_fields(params):
    return (params.n_sym, params.length, params.n_cw, params.shorten_base, params.shorten_extra,
            params.puncture_base, params.puncture_extra, params.repeat_base, params.repeat_extra,
            params.n_pld, params.n_avbits)


def test_ldpc_codeword_params():
    # Worked by hand from the process in doc/ldpc.rst; 8 MHz MCS 9 has N_DBPS 1560, N_CBPS 1872
    # 14 bytes: one symbol, N_pld 1560, one 1944 codeword, 60 shortened, 12 punctured, and no
    # extra symbol because 12 is below 32.4; 75 and 76 bytes differ only in their padding
    for length in (14, 75, 76):
        p = ldpc.codeword_params(8, 9, 0, length, 0)
        assert ldpc_fields(p) == (1, 1944, 1, 60, 0, 12, 0, 0, 0, 1560, 1872), (length, p)
        assert not ldpc.tx_extra(1, 1560, 1872, (5, 6))
    # 400 bytes: 3208 bits fill 3 symbols, N_pld 4680, three 1944 codewords of 1560
    # information bits each, 180 shortened and 36 punctured in all
    p = ldpc.codeword_params(8, 9, 0, 400, 0)
    assert ldpc_fields(p) == (3, 1944, 3, 60, 0, 12, 0, 0, 0, 4680, 5616), p
    assert [p.info_bits(i) for i in range(3)] == [1560, 1560, 1560]
    # 2 MHz MCS 0, 100 bytes: 808 bits fill 32 symbols, N_pld 832, 1664 available, L 1944,
    # 140 shortened, 140 punctured > 97.2 with 140 < 168, so the transmitter adds the extra
    # symbol, which leaves 88 punctured
    p = ldpc.codeword_params(2, 0, 0, 100, 0)
    assert ldpc_fields(p) == (32, 1944, 1, 140, 0, 140, 0, 0, 0, 832, 1664), p
    assert ldpc.tx_extra(32, 832, 52, (1, 2))
    p = ldpc.codeword_params(2, 0, 0, 100, 1)
    assert ldpc_fields(p) == (33, 1944, 1, 140, 0, 88, 0, 0, 0, 832, 1716), p
    # 2 MHz MCS 7, one symbol (N_pld 260, 312 available): L 648, 280 shortened, 56 punctured
    # > 10.8 and 280 < 336, so the transmitter adds the extra symbol; the receiver then repeats
    # 624 - 108 - 260 = 256 bits; a 1-byte PSDU and one aggregated symbol give the same layout
    assert ldpc.tx_extra(1, 260, 312, (5, 6))
    p = ldpc.codeword_params(2, 7, 1, 2, 1)
    assert ldpc_fields(p) == (2, 648, 1, 280, 0, 0, 0, 256, 0, 260, 624), p
    assert ldpc.codeword_params(2, 7, 0, 1, 1) == p
    # 8 MHz MCS 7, one symbol and the extra one: N_pld 1170, L 1944, 450 shortened, 1494 sent,
    # 2808 - 324 - 1170 = 1314 repeated, the heaviest repetition the transmitter's rule gives
    assert ldpc.tx_extra(1, 1170, 1404, (5, 6))
    p = ldpc.codeword_params(8, 7, 0, 145, 1)
    assert ldpc_fields(p) == (2, 1944, 1, 450, 0, 0, 0, 1314, 0, 1170, 2808), p
    assert p.sent_bits(0) == 1494
    # Aggregated, 200 symbols at 2 MHz MCS 4: N_pld 31200, 22 codewords of 1944
    p = ldpc.codeword_params(2, 4, 1, 200, 0)
    assert (p.n_cw, p.length, p.n_pld) == (22, 1944, 31200)
    assert p.n_shrt == 22 * 1458 - 31200 and (p.shorten_base, p.shorten_extra) == divmod(876, 22)
    # Every spread adds up, and every PPDU's coded bits fill N_avbits
    for width in phy.WIDTHS:
        for mcs in range(10):
            if phy.mcs_params(width, mcs) is None:
                assert ldpc.codeword_params(width, mcs, 0, 10, 0) is None
                continue
            for aggregation, lengths in ((0, (1, 14, 75, 200, 511)), (1, (1, 2, 9, 60))):
                for length in lengths:
                    for extra in (0, 1):
                        p = ldpc.codeword_params(width, mcs, aggregation, length, extra)
                        if p is None:
                            assert aggregation and length - extra < 1
                            continue
                        total = sum(p.sent_bits(i) + p.repeat(i) for i in range(p.n_cw))
                        assert total == p.n_avbits, (width, mcs, aggregation, length, extra)
                        assert sum(p.info_bits(i) for i in range(p.n_cw)) == p.n_pld
                        assert p.n_avbits == p.n_sym * phy.mcs_params(width, mcs)[1]
                        assert p.shorten_extra < p.n_cw and p.repeat_extra < p.n_cw
                        assert p.puncture_extra < p.n_cw
    # Every SIG's layout fits the fields of kd_pkg::kd_ldpc_params_t (LDPC_BIT_W 11,
    # LDPC_CW_W 10, LDPC_REPEAT_W 16, DATA_BITS_W 20)
    limits = {"n_cw": 10, "shorten_base": 11, "shorten_extra": 10, "puncture_base": 11,
              "puncture_extra": 10, "repeat_base": 16, "repeat_extra": 10, "n_pld": 20,
              "n_avbits": 20}
    # Check also that no codeword repeats more bits than it sends, so that no copy wraps, and
    # find the heaviest repetition over every SIG and over the SIGs of the transmitter's rule
    largest = dict.fromkeys(limits, 0)
    heaviest = heaviest_by_rule = (0, 0, None)
    for width in phy.WIDTHS:
        for mcs in range(10):
            for aggregation in (0, 1):
                for length in range(512):
                    for extra in (0, 1):
                        p = ldpc.codeword_params(width, mcs, aggregation, length, extra)
                        if p is None:
                            continue
                        for name in limits:
                            largest[name] = max(largest[name], getattr(p, name))
                        case = (width, mcs, aggregation, length, extra)
                        assert all(p.repeat(i) <= p.sent_bits(i) for i in range(p.n_cw)), case
                        repeat = (p.repeat(0), p.sent_bits(0), case)
                        heaviest = max(heaviest, repeat, key=lambda r: r[0])
                        rule = ldpc.tx_extra(p.n_sym_init, p.n_pld,
                                             phy.mcs_params(width, mcs)[1], p.rate)
                        if rule == bool(extra):
                            heaviest_by_rule = max(heaviest_by_rule, repeat, key=lambda r: r[0])
    for name, bits in limits.items():
        assert largest[name] < 1 << bits, f"{name} reaches {largest[name]}"
    assert heaviest[:2] == (1860, 1884) and heaviest[2][:2] == (8, 9), heaviest
    assert heaviest_by_rule[:2] == (1314, 1494) and heaviest_by_rule[2][:2] == (8, 7), \
        heaviest_by_rule
    print(f"  heaviest repetition {heaviest[0]} over {heaviest[1]} sent bits {heaviest[2]}, "
          f"by the extra-symbol rule {heaviest_by_rule[0]} over {heaviest_by_rule[1]} "
          f"{heaviest_by_rule[2]}")
    print(f"  largest fields {largest}")


def ldpc_ampdu(frames, width, mcs):
    """A-MPDU PSDU of an LDPC PPDU filling N_SYM_init symbols."""
    raw = sum(4 + len(f) + (-len(f) % 4) for f in frames)
    n_sym_init = tx.ldpc_symbols_for(width, mcs, raw)
    return mac.build_ampdu(frames, tx.ldpc_psdu_capacity(width, mcs, n_sym_init))


def ldpc_loopback(ppdu, snr_db=30.0, seed=0):
    result = tx.transmit(ppdu, TABLES)
    rng = np.random.default_rng(seed)
    samples = np.concatenate((np.zeros(400), result.samples, np.zeros(400)))
    samples = channel.awgn(rng, samples, snr_db)
    config = rx.RxConfig(width=ppdu.width, ldpc_enable=True)
    return result, rx.Receiver(config, TABLES).receive(samples)


def test_ldpc_loopback():
    # Clean LDPC PPDUs through the transmitter and the floating-point receiver: every width,
    # both formats, short GI, aggregation, the extra symbol and padding to whole symbols
    cases_run = [
        (2, 0, "short", False, False, gen_cases.own_frame(100, 1)),
        (2, 7, "long", True, False, gen_cases.own_frame(30, 2)),
        (4, 7, "short", False, True, gen_cases.own_frame(60, 3)),
        (4, 3, "long", False, False, gen_cases.own_frame(120, 4)),
        (8, 9, "short", False, False, mac.ack_frame(gen_cases.OWN_ADDRESS)),
        (8, 9, "short", True, False, gen_cases.own_frame(75, 5)),
        (8, 9, "short", False, False, gen_cases.own_frame(400, 6)),
        (8, 2, "long", True, False, gen_cases.own_frame(200, 7)),
    ]
    for width, mcs, fmt, sgi, aggregation, frame in cases_run:
        frames = [frame]
        psdu = ldpc_ampdu(frames, width, mcs) if aggregation else frame
        ppdu = tx.Ppdu(fmt=fmt, width=width, mcs=mcs, sgi=sgi, aggregation=aggregation,
                       id=gen_cases.OWN_ID, psdu=psdu, ldpc=True, seed=0x31)
        result, found = ldpc_loopback(ppdu, seed=width + mcs)
        assert len(found) == 1 and found[0].reason == "good", (width, mcs, found)
        assert found[0].n_sym == result.n_sym and found[0].ldpc_failed == 0
        assert [m.data for m in found[0].mpdus] == frames, (width, mcs)
        assert found[0].ldpc_params == result.ldpc_params
    # The extra symbol: 2 MHz MCS 7, three aggregated symbols and the extra one
    frame = gen_cases.own_frame(90, 8)
    psdu = ldpc_ampdu([frame], 2, 7)
    ppdu = tx.Ppdu(width=2, mcs=7, aggregation=True, id=gen_cases.OWN_ID, psdu=psdu, ldpc=True)
    result, found = ldpc_loopback(ppdu)
    assert result.ldpc_params.n_sym == 4 and result.length == 4, result.ldpc_params
    assert [m.data for m in found[0].mpdus] == [frame]
    # With LDPC disabled the PPDU is unsupported and sleeps to the same end
    samples = np.concatenate((np.zeros(400), result.samples, np.zeros(400)))
    off = rx.Receiver(rx.RxConfig(width=2), TABLES).receive(channel.awgn(
        np.random.default_rng(1), samples, 30.0))
    assert off[0].reason == "unsupported" and off[0].end == found[0].end
    # A receiver without the tone mapper fails, so the cases depend on it
    saved = ldpc.D_TM[8]
    ppdu = tx.Ppdu(width=8, mcs=9, id=gen_cases.OWN_ID, ldpc=True,
                   psdu=gen_cases.own_frame(400, 6))
    result = tx.transmit(ppdu, TABLES)
    samples = channel.awgn(np.random.default_rng(2), np.concatenate(
        (np.zeros(400), result.samples, np.zeros(400))), 30.0)
    try:
        ldpc.D_TM[8] = 1
        broken = rx.Receiver(rx.RxConfig(width=8, ldpc_enable=True), TABLES).receive(samples)
    finally:
        ldpc.D_TM[8] = saved
    assert not broken[0].mpdus[0].fcs_ok, "decodes without the tone mapper"


def test_viterbi_decisions():
    rng = np.random.default_rng(11)
    for rate in coding.PUNCTURE:
        data = np.concatenate((rng.integers(0, 2, 600).astype(np.uint8), np.zeros(6, np.uint8)))
        coded = coding.puncture(coding.conv_encode(data), rate)
        soft = (1 - 2.0 * coded) * 8 + rng.normal(0, 3, len(coded))
        llrs = np.clip(np.round(soft), -32, 31).astype(int)
        decoded = coding.viterbi_decisions(llrs, rate, len(data))
        errors = int(np.sum(decoded != data))
        assert errors == 0, f"rate {rate}: {errors} bit errors"


def receive_case(name, directory, build="ap", receiver_class=rx.Receiver):
    base = os.path.join(directory, name)
    samples = cases.read_samples(base + ".smp")
    config = rx.RxConfig.from_writes(cases.read_config(base + ".cfg"),
                                     max_mcs=rx.BUILD_MAX_MCS[build])
    return receiver_class(config, TABLES).receive(channel.adc(samples.real, samples.imag, 64))


def check_case(name, directory, build="ap", receiver_class=rx.Receiver):
    base = os.path.join(directory, name)
    received = receive_case(name, directory, build, receiver_class)
    expected = cases.read_expected(base + ".exp")
    assert len(received) == len(expected), f"{name}: {len(received)} PPDUs, {len(expected)} expected"
    for want, got in zip(expected, received):
        # A PPDU of another width has no start that the configured width defines
        slack = 80 if want.reason == "unsupported" and want.n_sym == 0 else 4
        assert abs(int(got.start) - want.start) <= slack, f"{name}: start {got.start} for {want.start}"
        assert got.reason == want.reason, f"{name}: reason {got.reason} for {want.reason}"
        assert got.fmt == want.fmt, f"{name}: format {got.fmt}"
        assert len(got.mpdus) == len(want.mpdus), f"{name}: {len(got.mpdus)} MPDUs"
        may_fail = want.ldpc is not None and want.ldpc.failed_max > 0
        for want_mpdu, got_mpdu in zip(want.mpdus, got.mpdus):
            if want_mpdu.fcs_ok:
                assert zlib.crc32(want_mpdu.data[:-4]).to_bytes(4, "little") == want_mpdu.data[-4:]
            if may_fail and got_mpdu.data != want_mpdu.data:
                # A failed codeword leaves wrong bytes of the same length and a bad FCS
                assert (got_mpdu.index, got_mpdu.aggregated, got_mpdu.resync, got_mpdu.fcs_ok,
                        got_mpdu.truncated, len(got_mpdu.data)) == (
                            want_mpdu.index, want_mpdu.aggregated, want_mpdu.resync, False,
                            want_mpdu.truncated, len(want_mpdu.data)), f"{name}: MPDU flags"
                continue
            assert (got_mpdu.index, got_mpdu.aggregated, got_mpdu.resync, got_mpdu.fcs_ok,
                    got_mpdu.truncated) == (want_mpdu.index, want_mpdu.aggregated,
                                            want_mpdu.resync, want_mpdu.fcs_ok,
                                            want_mpdu.truncated), f"{name}: MPDU flags"
            if want_mpdu.truncated:
                assert want_mpdu.data.startswith(got_mpdu.data), f"{name}: truncated bytes"
            else:
                assert got_mpdu.data == want_mpdu.data, f"{name}: MPDU bytes"


def test_cases_decode():
    for case in gen_cases.case_list():
        for build in case.builds:
            check_case(case.name, gen_cases.CASES_DIR, build)
        print(f"  case {case.name} matches its .exp ({' and '.join(case.builds)} build)")


def test_random_ldpc_cases():
    # The CI random cases that mix BCC and LDPC decode as their .exp says
    for case in gen_random.case_set(gen_random.CI_SEEDS, gen_random.CI_PPDUS):
        if case.name.startswith("random_ldpc_"):
            check_case(case.name, gen_cases.CASES_DIR, case.builds[0])
            print(f"  case {case.name} matches its .exp ({case.builds[0]} build)")


class EqualNoiseReceiver(rx.Receiver):
    """Deliberately wrong: combines the chains as if their noise were equal."""

    def _chain_weights(self, first, second):
        return np.ones(first.shape[1])


class ShortFirstGuardReceiver(rx.Receiver):
    """Deliberately wrong: gives the first data symbol of a short-GI PPDU the short guard."""

    def _guard(self, index, guard, short_guard):
        return short_guard


def delivered(name, receiver_class):
    found = receive_case(name, gen_cases.CASES_DIR, receiver_class=receiver_class)
    return any(m.fcs_ok for p in found for m in p.mpdus)


def test_cases_need_their_feature():
    # Check that each corner case fails on a receiver without the feature it targets
    assert not delivered("mrc_unequal", EqualNoiseReceiver), "mrc_unequal decodes without MRC"
    print("  mrc_unequal fails with equal chain weights")
    for name in ("sgi_first_symbol", "w2_mcs7_sgi", "w8_mcs9_sgi"):
        assert not delivered(name, ShortFirstGuardReceiver), f"{name} decodes with a short guard"
        print(f"  {name} fails with a short guard on the first data symbol")

    # Check that tp_wrap crosses both pilot wraps and turns the pilot phase over
    found = receive_case("tp_wrap", gen_cases.CASES_DIR)
    turns = np.ptp(found[0].common_phase) / (2 * np.pi)
    count = len(TABLES.tp_patterns[phy.WIDTH_CODE[2]])
    assert found[0].n_sym > 127 and found[0].n_sym > count, "tp_wrap too short for the wraps"
    assert turns > 1, f"tp_wrap pilot phase moves only {turns:.2f} turns"
    print(f"  tp_wrap: {found[0].n_sym} symbols, {count} patterns, pilot phase {turns:.1f} turns")


def test_expected_quality():
    # Check the expected SNR of each measured PPDU against the floating-point receiver's estimate
    for name in ("snr_steps", "snr_steps_sig_smoothing", "quality_tag"):
        found = receive_case(name, gen_cases.CASES_DIR)
        expected = cases.read_expected(os.path.join(gen_cases.CASES_DIR, name + ".exp"))
        for got, want in zip(found, expected):
            if want.quality.snr_tolerance_db == 0:
                continue
            error = got.snr_db - want.quality.snr_db
            assert abs(error) <= want.quality.snr_tolerance_db, \
                f"{name}: model SNR {got.snr_db:.2f} dB for {want.quality.snr_db:.2f} dB"
            print(f"  {name} PPDU {want.index}: model SNR {got.snr_db:.2f} dB, expected "
                  f"{want.quality.snr_db:.2f} +/- {want.quality.snr_tolerance_db:.2f} dB")


def test_level_cases():
    # The cases of gen_levels.py match a fresh generation and decode as their .exp says
    gen_levels.check_all(gen_levels.case_list(), TABLES, gen_cases.CASES_DIR)


def test_cases_up_to_date():
    with tempfile.TemporaryDirectory() as scratch:
        for case in gen_cases.case_list():
            gen_cases.write_case(case, TABLES, scratch)
            for suffix in (".smp", ".cfg", ".exp"):
                name = case.name + suffix
                assert filecmp.cmp(os.path.join(scratch, name),
                                   os.path.join(gen_cases.CASES_DIR, name), shallow=False), \
                    f"{name} differs from a fresh generation"


def loopback(ppdu, snr_db=30.0, seed=0, interferer=None):
    rng = np.random.default_rng(seed)
    plan = phy.PLANS[ppdu.width]
    result = tx.transmit(ppdu, TABLES)
    signal = np.concatenate((np.zeros(300, complex), result.samples, np.zeros(300, complex)))
    signal = channel.two_tap(signal)
    signal = channel.sample_offset(signal, 25.0)
    signal = channel.frequency_offset(signal, 40e3, ppdu.width * 1e6)
    signal = channel.awgn(rng, signal, snr_db)
    if interferer is not None:
        signal = signal + channel.tone(len(signal), 10 ** (interferer[1] / 10), interferer[0],
                                       plan.n_fft)
    return rx.Receiver(rx.RxConfig(width=ppdu.width), TABLES).receive(signal)


def test_loopback_modes():
    frame = mac.frame_with_length(gen_cases.OWN_ADDRESS, gen_cases.PEER_ADDRESS, 120, 9)
    count = 0
    for width in phy.WIDTHS:
        for mcs in range(10):
            if phy.mcs_params(width, mcs) is None:
                continue
            for fmt, sgi, traveling in (("short", False, False), ("long", True, True)):
                ppdu = tx.Ppdu(fmt=fmt, width=width, mcs=mcs, sgi=sgi, traveling=traveling,
                               id=gen_cases.OWN_ID, psdu=frame, seed=0x40 + mcs)
                found = loopback(ppdu, snr_db=12 + 3.5 * mcs, seed=mcs + width)
                assert len(found) == 1 and found[0].reason == "good", \
                    f"{width} MHz MCS {mcs} {fmt}: {[p.reason for p in found]}"
                assert found[0].mpdus[0].data == frame and found[0].mpdus[0].fcs_ok, \
                    f"{width} MHz MCS {mcs} {fmt}: bad MPDU"
                count += 1
    print(f"  {count} loopback PPDUs decoded")


def test_aggregated_long_ppdu():
    frames = [mac.frame_with_length(gen_cases.OWN_ADDRESS, gen_cases.PEER_ADDRESS, 200, i)
              for i in range(4)]
    psdu, n_sym = gen_cases.aggregated(frames, 3)
    ppdu = tx.Ppdu(width=2, mcs=3, aggregation=True, traveling=True, sgi=True,
                   id=gen_cases.OWN_ID, psdu=psdu)
    found = loopback(ppdu, snr_db=25.0, seed=5)
    assert len(found) == 1 and found[0].n_sym == n_sym
    assert [m.data for m in found[0].mpdus] == frames


def test_pilot_interferer():
    frame = mac.frame_with_length(gen_cases.OWN_ADDRESS, gen_cases.PEER_ADDRESS, 100, 3)
    ppdu = tx.Ppdu(width=2, mcs=1, traveling=True, id=gen_cases.OWN_ID, psdu=frame)
    found = loopback(ppdu, snr_db=25.0, seed=3, interferer=(7, -20.0))
    assert len(found) == 1 and found[0].mpdus and found[0].mpdus[0].fcs_ok


def scalar_ldpc_decode(code, posterior, cap):
    """Row-by-row min-sum straight from the decoder text, for comparison with the vector model."""
    values = [int(value) for value in posterior]
    layers = []
    for row in code.base:
        layers.append([[column * code.z + (lane + shift) % code.z
                        for column, shift in enumerate(row) if shift >= 0]
                       for lane in range(code.z)])
    messages = [[[0] * len(bits) for bits in layer] for layer in layers]
    clip = lambda value: max(-127, min(127, value))  # noqa: E731
    iterations = 0
    while True:
        iterations += 1
        held, changed = True, False
        for layer, rows in enumerate(layers):
            for row, bits in enumerate(rows):
                read = [values[bit] for bit in bits]
                if sum(value < 0 for value in read) % 2:
                    held = False
                extrinsic = [clip(value - old) for value, old in zip(read, messages[layer][row])]
                magnitudes = [min(abs(value), 63) for value in extrinsic]
                ordered = sorted(magnitudes)
                first = magnitudes.index(ordered[0])
                parity = sum(value < 0 for value in extrinsic) % 2
                for edge, bit in enumerate(bits):
                    magnitude = 3 * (ordered[1] if edge == first else ordered[0]) // 4
                    negative = parity ^ (extrinsic[edge] < 0)
                    message = -magnitude if negative else magnitude
                    messages[layer][row][edge] = message
                    written = clip(extrinsic[edge] + message)
                    changed |= (written < 0) != (read[edge] < 0)
                    values[bit] = written
        if (held and not changed) or iterations >= max(1, cap):
            return [int(value < 0) for value in values], iterations, held and not changed


def ldpc_noisy_zero_codeword(rng, code, sigma):
    """Posteriors of the all-zero codeword, which every code contains, over a noisy channel."""
    llrs = np.clip(np.round((-1.0 + sigma * rng.standard_normal(code.length)) * 8), -32, 31)
    return -llrs.astype(np.int64)


def test_ldpc_fixed_matrices():
    matrices = ldpc_fixed.load_matrices()
    assert len(matrices) == 12
    for (length, rate), base in matrices.items():
        layers = 24 * (rate[1] - rate[0]) // rate[1]
        assert base.shape == (layers, 24), (length, rate)
        parity = base[:, 24 - layers:]
        # Dual-diagonal parity part after the first parity column
        for layer in range(layers):
            assert parity[layer, layer] == 0 or layer == 0, (length, rate, layer)
        assert (parity[:, 0] >= 0).sum() == 3, (length, rate)


def test_ldpc_fixed_noiseless_stops_after_one():
    rng = np.random.default_rng(30)
    for (length, rate) in ldpc_fixed.load_matrices():
        code = ldpc_fixed.code(length, rate)
        result = ldpc_fixed.decode(code, np.full(length, 8), 12)
        assert result.iterations == 1 and result.parity_ok, (length, rate)
        assert not result.bits.any()
        word = ldpc.code(length, rate).encode(rng.integers(0, 2, code.k))
        result = ldpc_fixed.decode(code, np.where(word == 1, -20, 20), 12)
        assert result.iterations == 1 and result.parity_ok, (length, rate)
        assert (result.bits == word).all()


def test_ldpc_fixed_cap():
    rng = np.random.default_rng(31)
    code = ldpc_fixed.code(648, (1, 2))
    hopeless = rng.integers(-32, 32, 648)
    for cap, expected in ((0, 1), (1, 1), (5, 5), (31, 31)):
        result = ldpc_fixed.decode(code, hopeless, cap)
        assert result.iterations == expected and not result.parity_ok, (cap, result.iterations)
    assert ldpc_fixed.effective_cap((12, 0, 5), 1) == 1


def test_ldpc_fixed_parity_at_cap():
    # A codeword with one weak wrong bit is corrected in the first iteration, which a cap of 1
    # ends before the stop rule can hold; parity_ok follows the delivered decisions
    rng = np.random.default_rng(36)
    for (length, rate) in ldpc_fixed.load_matrices():
        code = ldpc_fixed.code(length, rate)
        word = ldpc.code(length, rate).encode(rng.integers(0, 2, code.k))
        posterior = np.where(word == 1, -20, 20)
        flipped = int(rng.integers(0, length))
        posterior[flipped] = 2 if word[flipped] else -2
        result = ldpc_fixed.decode(code, posterior, 1)
        assert result.iterations == 1 and not result.settled, (length, rate)
        assert result.parity_ok and (result.bits == word).all(), (length, rate)
        result = ldpc_fixed.decode(code, posterior, 5)
        assert result.iterations == 2 and result.settled and result.parity_ok, (length, rate)


def test_ldpc_fixed_matches_scalar_decoder():
    rng = np.random.default_rng(32)
    runs = [((648, (1, 2)), 0.8, 8), ((648, (5, 6)), 0.5, 6), ((648, (2, 3)), 0.7, 31)]
    for (length, rate), sigma, cap in runs:
        code = ldpc_fixed.code(length, rate)
        for _ in range(2):
            posterior = ldpc_noisy_zero_codeword(rng, code, sigma)
            result = ldpc_fixed.decode(code, posterior, cap)
            bits, iterations, settled = scalar_ldpc_decode(code, posterior, cap)
            assert list(result.bits) == bits, (length, rate)
            assert (result.iterations, result.settled) == (iterations, settled), (length, rate)
            assert result.parity_ok == code.syndrome_ok(bits), (length, rate)


def test_ldpc_fixed_column_order_free():
    # Visiting the block columns of a layer in another order gives the same decode
    rng = np.random.default_rng(33)
    code = ldpc_fixed.code(1296, (3, 4))
    shuffled = ldpc_fixed.Code(code.length, code.rate, code.base)
    shuffled.layers = [index[rng.permutation(len(index))] for index in code.layers]
    for _ in range(3):
        posterior = ldpc_noisy_zero_codeword(rng, code, 0.55)
        first = ldpc_fixed.decode(code, posterior, 20)
        second = ldpc_fixed.decode(shuffled, posterior, 20)
        assert (first.bits == second.bits).all() and first.iterations == second.iterations


def test_ldpc_fixed_assembly():
    # 648 rate 1/2: 24 information bits, 300 shortened, 10 punctured, 314 parity bits sent,
    # then 330 repeated bits over the first of the 338 transmitted ones
    code = ldpc_fixed.code(648, (1, 2))
    params = ldpc_fixed.Params(length=648, n_cw=1, shorten_base=300, shorten_extra=0,
                               puncture_base=10, puncture_extra=0, repeat_base=330,
                               repeat_extra=0, n_pld=24, n_avbits=668)
    rng = np.random.default_rng(34)
    llrs = rng.integers(-32, 32, 668)
    llrs[:4] = -32
    llrs[338:342] = -32
    posterior = ldpc_fixed.assemble(code, params, 0, llrs)
    sent = list(range(24)) + list(range(324, 638))
    expected = [0] * 648
    for position in range(24, 324):
        expected[position] = 127
    for index, llr in enumerate(llrs):
        target = sent[index % len(sent)]
        value = -int(llr) if index < len(sent) else expected[target] - int(llr)
        expected[target] = max(-127, min(127, value))
    assert list(posterior) == expected
    assert list(posterior[:4]) == [64] * 4
    assert not posterior[638:].any()

    # More repeated bits than transmitted ones is no layout of the specification
    wrapped = ldpc_fixed.Params(length=648, n_cw=1, shorten_base=300, shorten_extra=0,
                                puncture_base=10, puncture_extra=0, repeat_base=339,
                                repeat_extra=0, n_pld=24, n_avbits=677)
    try:
        ldpc_fixed.assemble(code, wrapped, 0, np.zeros(677, dtype=np.int64))
    except ValueError:
        pass
    else:
        raise AssertionError("assembly took 339 repeated bits over 338 transmitted")


def test_ldpc_fixed_ppdu_split():
    # The first codewords take the extra shortened and repeated bits
    rng = np.random.default_rng(35)
    params = ldpc_fixed.Params(length=648, n_cw=3, shorten_base=20, shorten_extra=2,
                               puncture_base=0, puncture_extra=0, repeat_base=5,
                               repeat_extra=1, n_pld=3 * 324 - 62, n_avbits=3 * 648 - 62 + 16)
    code = ldpc_fixed.code(648, (1, 2))
    assert ldpc_fixed.codeword_llr_counts(code, params) == [633, 632, 633]
    llrs = np.clip(rng.integers(-12, 0, params.n_avbits), -32, 31)
    stream, words = ldpc_fixed.decode_ppdu(params, 0, llrs, 5)
    assert len(stream) == params.n_pld
    assert [len(word.info_bits) for word in words] == [303, 303, 304]


# 1 MHz self-checks
def loopback_1mhz(ppdu, snr_db=None, seed=0, impaired=False, **config):
    rng = np.random.default_rng(seed)
    result = tx.transmit(ppdu, TABLES)
    signal = np.concatenate((np.zeros(200, complex), result.samples, np.zeros(200, complex)))
    if impaired:
        signal = channel.two_tap(signal)
        signal = channel.sample_offset(signal, 25.0)
        signal = channel.frequency_offset(signal, 40e3, 1e6)
    if snr_db is not None:
        signal = channel.awgn(rng, signal, snr_db)
    else:
        signal = signal + channel.noise(rng, len(signal), 1e-6)
    settings = {"width": 1, "max_mcs": 9, "ldpc_enable": True, **config}
    return result, rx.Receiver(rx.RxConfig(**settings), TABLES).receive(signal)


def test_1mhz_loopback():
    # Send every 1 MHz MCS with both codes clean, then again with the impaired channel
    count = 0
    for impaired in (False, True):
        for mcs in range(11):
            for use_ldpc in (False, True):
                frame = mac.frame_with_length(gen_cases.OWN_ADDRESS, gen_cases.PEER_ADDRESS, 90,
                                              mcs)
                ppdu = tx.Ppdu(fmt="1m", width=1, mcs=mcs, psdu=frame, ldpc=use_ldpc,
                               sgi=impaired, traveling=impaired, seed=0x30 + mcs)
                snr = 12 + 3.5 * min(mcs, 9) if impaired else None
                result, found = loopback_1mhz(ppdu, snr, seed=mcs, impaired=impaired)
                where = f"1 MHz MCS {mcs} {'LDPC' if use_ldpc else 'BCC'}"
                assert len(found) == 1 and found[0].reason == "good", \
                    f"{where}: {[p.reason for p in found]}"
                assert found[0].fmt == "1m" and found[0].n_sym == result.n_sym, where
                assert found[0].mpdus[0].data == frame and found[0].mpdus[0].fcs_ok, where
                count += 1
    print(f"  {count} 1 MHz PPDUs decoded")


def test_1mhz_longest_ppdu():
    # The 511-byte PSDU at MCS 10 takes 684 symbols and 27,920 samples with both codes
    frame = mac.frame_with_length(gen_cases.OWN_ADDRESS, gen_cases.PEER_ADDRESS, 511, 5)
    for use_ldpc in (False, True):
        ppdu = tx.Ppdu(fmt="1m", width=1, mcs=10, psdu=frame, ldpc=use_ldpc, traveling=True)
        result, found = loopback_1mhz(ppdu, 20.0, seed=11, impaired=True)
        assert result.n_sym >= 684 and result.length == 511, result.n_sym
        if not use_ldpc:
            assert result.n_sym == 684 and len(result.samples) == 27920
        assert len(found) == 1 and found[0].reason == "good", [p.reason for p in found]
        assert found[0].mpdus[0].data == frame and found[0].mpdus[0].fcs_ok
        print(f"  511 bytes at MCS 10 {'LDPC' if use_ldpc else 'BCC'}: {result.n_sym} symbols")


def test_1mhz_sig_layout():
    # Pack the 36-bit SIG and read every field back; the reserved bits go out as ones
    values = {"NSTS": 0, "SGI": 1, "CODING": 1, "LDPC_EXTRA": 1, "STBC": 0, "MCS": 10,
              "AGGREGATION": 1, "LENGTH": 0x155, "RESPONSE": 2, "SMOOTHING": 1, "TRAVELING": 1,
              "NDP": 0}
    bits = TABLES.pack_sig("1m", values)
    assert len(bits) == 36 and bits[6] == 1 and bits[30:] == [0] * 6
    fields, ok = TABLES.unpack_sig("1m", bits)
    assert ok and all(fields[name] == value for name, value in values.items())
    assert TABLES.tp_patterns[phy.TABLE_INDEX[1]] == [(-13 + m, 1 + m) for m in range(13)]


class NoWidthCheckReceiver(rx.Receiver):
    """Deliberately wrong: has no width check."""

    def __init__(self, config=None, tables=None):
        super().__init__(config, tables)
        self.config.width_check = False


def test_1mhz_cases_need_their_feature():
    # Without the width check the other width's PPDU is parsed into its SIG
    found = receive_case("w1_rx_w2_ppdu", gen_cases.CASES_DIR, receiver_class=NoWidthCheckReceiver)
    assert found[0].reason != "unsupported" and found[0].width_score < rx.WIDTH_CHECK_THRESHOLD
    print(f"  w1_rx_w2_ppdu without the width check ends {found[0].reason}, "
          f"score {found[0].width_score:.2f}")

    # Without the early address check the foreign A-MPDUs deliver their MPDUs
    found = receive_case("w1_ampdu_ra", gen_cases.CASES_DIR, receiver_class=NoAmpduAddressReceiver)
    assert len(found[0].mpdus) == 1 and len(found[1].mpdus) == 3, \
        "w1_ampdu_ra needs no early address check"
    print("  w1_ampdu_ra delivers foreign MPDUs without the early address check")

    # The early-timing case holds PPDUs whose A/B slope wraps at half a turn
    found = receive_case("w1_early_timing", gen_cases.CASES_DIR)
    assert min(p.sto for p in found) <= -11, [p.sto for p in found]
    print(f"  w1_early_timing timing offsets {[p.sto for p in found]}")


def test_random_1mhz_cases():
    # The CI random 1 MHz cases of both codes decode as their .exp says
    for case in gen_random.case_set_1mhz(gen_random.CI_SEEDS, gen_random.CI_PPDUS):
        check_case(case.name, gen_cases.CASES_DIR, case.builds[0])
        print(f"  case {case.name} matches its .exp ({case.builds[0]} build)")


class NoAmpduAddressReceiver(rx.Receiver):
    """Deliberately wrong: applies the RA filter to unaggregated PPDUs only."""

    def _decode_data(self, *args, **kwargs):
        saved = self.config.ra_filter
        fields = args[2].fields
        if fields.get("AGGREGATION"):
            self.config.ra_filter = False
        try:
            return super()._decode_data(*args, **kwargs)
        finally:
            self.config.ra_filter = saved


TESTS = [test_sig_crc_known_answer, test_sig_crc_round_trip, test_delimiter_crc_and_fcs,
         test_ldpc_encoder, test_ldpc_codeword_params, test_ldpc_loopback,
         test_viterbi_decisions, test_cases_decode, test_random_ldpc_cases,
         test_cases_need_their_feature,
         test_expected_quality, test_cases_up_to_date,
         test_loopback_modes,
         test_aggregated_long_ppdu, test_pilot_interferer,
         test_ldpc_fixed_matrices, test_ldpc_fixed_noiseless_stops_after_one,
         test_ldpc_fixed_cap, test_ldpc_fixed_parity_at_cap,
         test_ldpc_fixed_matches_scalar_decoder,
         test_ldpc_fixed_column_order_free, test_ldpc_fixed_assembly, test_ldpc_fixed_ppdu_split,
         test_level_cases,
         test_1mhz_loopback, test_1mhz_longest_ppdu, test_1mhz_sig_layout,
         test_1mhz_cases_need_their_feature, test_random_1mhz_cases]


def main():
    passed = failed = 0
    for test in TESTS:
        began = time.time()
        print(f"running {test.__name__}", flush=True)
        try:
            test()
        except AssertionError as error:
            failed += 1
            print(f"FAIL {test.__name__}: {error}")
        else:
            passed += 1
            print(f"ok   {test.__name__} ({time.time() - began:.1f} s)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
