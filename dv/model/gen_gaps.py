#!/usr/bin/env python3
# Gap case generator

import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
import gen_listen  # noqa: E402
from kdmodel import cases, channel, coding, mac, phy, rx, tx  # noqa: E402

FILE_UNITS_PER_LSB = 16
CYCLES_PER_SAMPLE = {1: 32, 2: 16, 4: 8, 8: 4}
BUDGET_EXTRA_CYCLES = 60000

GAP_OWN_ID = 0x0C3
GAP_FOREIGN_ID = 0x1AA
NOISE_DB = 12.0
LISTEN_US = 1000
PAIR_SPACING_US = 600
SET_SPACING_US = 300
GAP_CTRL = gen_cases.CTRL_RX_ENABLE | gen_cases.CTRL_ID_FILTER
REG_ID_MATCH0 = 0x00C

# Four STF periods of noise, which the interface specification counts as 64 us at 1 MHz
FOUR_PERIODS_US = {1: 64, 2: 32, 4: 32, 8: 32}

# Refusals of PPDU A, each with the front state that must follow its rx_end
KIND_REASON = {"filtered": "filtered", "stbc": "unsupported", "crc": "sig_crc"}
KIND_FRONT = {"filtered": "S", "stbc": "S", "crc": "L"}
KIND_TEXT = {"filtered": f"ID 0x{GAP_FOREIGN_ID:03X}",
             "stbc": "STBC over two streams",
             "crc": "one SIG CRC bit flipped"}
FORMAT_NAME = {"short": "S1G_SHORT", "long": "S1G_LONG", "1m": "S1G_1M"}


@dataclass
class Air:
    """One PPDU at an antenna level, gap noise samples after the previous PPDU's last sample."""
    ppdu: tx.Ppdu
    level_db: float
    gap: int
    reason: str = "good"
    mpdus: list = field(default_factory=list)
    front: str = "-"
    label: str = ""
    to_sig_end: bool = False
    run_on: int = 0


@dataclass
class GapCase:
    name: str
    seed: int
    summary: str
    width: int
    bursts: list
    builds: tuple = ("ap", "sta")
    ctrl: int = GAP_CTRL
    tail: int = 300
    ci: tuple = ()
    noise_db: tuple = (NOISE_DB, NOISE_DB)


def samples(width, micro):
    return int(round(width * micro))


def sig_id(width):
    """The ID that the filter passes, which the 1 MHz SIG does not carry."""
    return 0 if width == 1 else GAP_OWN_ID


def fmt_of(width, fmt="short"):
    return "1m" if width == 1 else fmt


def frame(length, sequence):
    """An MPDU of exactly length bytes with a good FCS, a QoS data frame where it fits.

    The capture check dissects every MPDU, so none is shorter than an ACK (14 bytes).
    """
    assert length >= 14
    if length >= 30:
        return gen_cases.own_frame(length, sequence, 0x40 + sequence % 64)

    # Shorter frames take a control frame header, which the receiver passes with the RA filter off
    body = bytes((0xD4, 0x00, 0x00, 0x00)) + mac.mac_bytes(gen_cases.OWN_ADDRESS)
    body += bytes((sequence + i) & 0xFF for i in range(max(0, length - 4 - len(body))))
    body = body[:length - 4]
    return body + coding.fcs(body)


def scrambler_seed(sequence):
    return (0x11 + 5 * sequence) & 0x7F or 0x5D


def received(width, mcs, length, sequence, level_db, gap, fmt="short"):
    """A PPDU of one MPDU that passes the ID filter and must be received good."""
    data = frame(length, sequence)
    ppdu = tx.Ppdu(fmt=fmt_of(width, fmt), width=width, mcs=mcs, id=sig_id(width), psdu=data,
                   seed=scrambler_seed(sequence))
    return Air(ppdu, level_db, gap, mpdus=[gen_cases.plain(data)],
               label=f"{FORMAT_NAME[fmt_of(width, fmt)]} MCS {mcs} {length} B at {level_db:g} dB")


def refused(width, kind, mcs, length, sequence, level_db, gap):
    """PPDU A, refused at its SIG in one of the three ways of KIND_REASON."""
    data = frame(length, sequence)
    ppdu = tx.Ppdu(fmt=fmt_of(width), width=width, mcs=mcs, id=sig_id(width), psdu=data,
                   seed=scrambler_seed(sequence))
    if kind == "filtered":
        assert width > 1, "the 1 MHz SIG has no ID"
        ppdu.id = GAP_FOREIGN_ID
    elif kind == "stbc":
        ppdu.extra = {"STBC": 1, "NSTS": 1}
    else:
        ppdu.corrupt_crc = True
    return Air(ppdu, level_db, gap, reason=KIND_REASON[kind], front=KIND_FRONT[kind],
               label=(f"{FORMAT_NAME[fmt_of(width)]} MCS {mcs} {length} B at {level_db:g} dB, "
                      f"{KIND_TEXT[kind]}"),
               to_sig_end=kind == "stbc")


def sig_end_offset(ppdu, result, width):
    """Samples from the first STF sample to the end that the SIG as sent gives, and N_sym.

    The rules are those of the SIG parser guide (PPDU end): N_LTF from N_STS, N_DBPS for N_STS or
    N_STS / 2 streams with STBC, an even count with STBC, and for LDPC N_SYM_init plus the extra
    symbol, with no tail. The transmitter always sends one LTF, so extra LTFs push the data back.
    """
    sent = tx.sig_values(ppdu, result.length)
    plan = phy.PLANS[width]
    symbol = plan.n_fft + plan.guard
    n_sts = sent["NSTS"] + 1
    n_ltf = {1: 1, 2: 2, 3: 4, 4: 4}[n_sts]
    data_start = result.data_start + (n_ltf - 1) * symbol
    streams = n_sts // 2 if sent["STBC"] else n_sts
    sig_width = width if width == 1 else phy.CODE_WIDTH[sent["BW"]]
    n_dbps = phy.mcs_params(sig_width, sent["MCS"])[2] * streams
    if sent["AGGREGATION"]:
        n_sym = sent["LENGTH"]
    elif sent["CODING"]:
        n_sym = -(-(8 * sent["LENGTH"] + phy.SERVICE_BITS) // n_dbps) + sent["LDPC_EXTRA"]
    else:
        n_sym = -(-(8 * sent["LENGTH"] + phy.SERVICE_BITS + phy.TAIL_BITS) // n_dbps)
    if sent["STBC"]:
        n_sym += n_sym % 2
    assert not sent["SGI"]
    return data_start + n_sym * symbol, n_sym


def air_of(burst, result, width):
    """The PPDU's samples, continued or cut to the end that its SIG gives where asked.

    A PPDU that sleeps to the end of its SIG must not leave noise before that end, because the
    gap to the next PPDU counts from it. The samples added repeat the PPDU's own data symbols,
    also for the symbols that run on past that end.
    """
    air = result.samples
    n_sym = result.n_sym
    if burst.to_sig_end:
        end, n_sym = sig_end_offset(burst.ppdu, result, width)
        plan = phy.PLANS[width]
        end += burst.run_on * (plan.n_fft + plan.guard)
        if end > len(air):
            data = air[result.data_start:]
            repeats = -(-(end - len(air)) // len(data))
            air = np.concatenate([air] + [data] * repeats)
        air = air[:end]
    return air, n_sym


def layout(case, table):
    """Place every PPDU of the case and give its samples at unit power."""
    placed = []
    position = 0
    for burst in case.bursts:
        result = tx.transmit(burst.ppdu, table)
        air, n_sym = air_of(burst, result, case.width)
        start = position + burst.gap
        placed.append((burst, result, start, air, n_sym))
        position = start + len(air)
    return placed, position + case.tail


def build(case, table, kept=None):
    """Samples of both chains in file units and the expected PPDUs.

    Both chains carry the same PPDUs, each under its own noise, and the station build plays
    chain 0. With kept given, only those PPDUs are on the air, over the same noise.
    """
    placed, total = layout(case, table)
    clean = np.zeros(total, complex)
    for index, (burst, _, start, air, _) in enumerate(placed):
        if kept is None or index in kept:
            clean[start:start + len(air)] += air * np.sqrt(10 ** (burst.level_db / 10))
    rng = np.random.default_rng(case.seed)
    chains = [clean + channel.noise(rng, total, 10 ** (level / 10)) for level in case.noise_db]
    i_values = np.stack([np.round(FILE_UNITS_PER_LSB * x.real) for x in chains], axis=1)
    q_values = np.stack([np.round(FILE_UNITS_PER_LSB * x.imag) for x in chains], axis=1)
    expected = [expected_record(case, index, burst, result, start, air, n_sym)
                for index, (burst, result, start, air, n_sym) in enumerate(placed)]
    return i_values, q_values, expected, placed


def expected_record(case, index, burst, result, start, air, n_sym):
    ppdu = burst.ppdu
    sent = tx.sig_values(ppdu, result.length)
    width = case.width if case.width == 1 else phy.CODE_WIDTH[sent["BW"]]
    return cases.ExpectedPpdu(
        index, start, burst.reason, fmt_of(case.width, ppdu.fmt), width, sent["MCS"],
        sent["LENGTH"], bool(sent["AGGREGATION"]), bool(sent["SGI"]), sent["ID"],
        bool(sent["UPLINK"]), n_sym, start + len(air), list(burst.mpdus))


# Refused PPDU A and PPDU B

def pair_draws(width, seed, count=6, top_b_db=49):
    """MCS, length and level of A, the kind of its refusal, and MCS and level of B, per pair."""
    rng = np.random.default_rng(seed)
    kinds = ("stbc", "crc") if width == 1 else ("filtered", "stbc", "crc")
    draws = []
    for pair in range(count):
        draws.append((kinds[pair % len(kinds)], int(rng.integers(1, 4)), int(rng.integers(60, 121)),
                      float(rng.integers(50, 60)), int(rng.integers(1, 4)),
                      float(rng.integers(40, top_b_db + 1))))
    return draws


def pair_bursts(width, draws, gaps_us, sequence):
    bursts = []
    for pair, (kind, mcs_a, length_a, level_a, mcs_b, level_b) in enumerate(draws):
        lead = LISTEN_US if pair == 0 else PAIR_SPACING_US
        bursts.append(refused(width, kind, mcs_a, length_a, sequence + 2 * pair, level_a,
                              samples(width, lead)))
        bursts.append(received(width, mcs_b, 60, sequence + 2 * pair + 1, level_b,
                               samples(width, gaps_us[pair])))
    return bursts


def pair_summary(width, gap_text, count="six", top_b_db=49):
    kinds = "STBC and SIG CRC" if width == 1 else "ID, STBC and SIG CRC"
    fmt = "S1G_1M" if width == 1 else "S1G_SHORT"
    return (f"{width} MHz, ID filter for ID 0x{GAP_OWN_ID:03X} downlink, "
            f"noise of {NOISE_DB:g} dB on "
            f"each chain, 1 ms of noise, then {count} pairs {PAIR_SPACING_US} us apart: BCC "
            f"{fmt} PPDU A at MCS 1 to 3, 60 to 120 bytes and 50 to 59 dB, refused by turns for "
            f"its {kinds}, then PPDU B at MCS 1 to 3, 60 bytes and 40 to {top_b_db} dB "
            f"{gap_text}")


def pair_cases():
    out = []
    for width, seed in ((1, 901), (2, 902), (4, 903), (8, 904)):
        builds = ("ap",) if width == 8 else ("ap", "sta")
        draws = pair_draws(width, seed)
        four = FOUR_PERIODS_US[width]
        out.append(GapCase(
            f"gap_four_w{width}", seed,
            pair_summary(width, f"whose first STF sample follows {four} us (four STF periods, "
                                f"{samples(width, four)} samples) of noise after A's last sample"),
            width, pair_bursts(width, draws, [four] * len(draws), 100 + 20 * width),
            builds=builds, ci=("ap",) if width == 8 else ("sta",) if width == 2 else ()))

        # The same pairs with B 100 us and then 160 us after A, each kind at both gaps
        kinds = 2 if width == 1 else 3
        gaps = [100 if (pair // kinds) % 2 == 0 else 160 for pair in range(len(draws))]
        out.append(GapCase(
            f"gap_late_w{width}", seed + 10,
            pair_summary(width, "100 us after A's last sample in the first "
                                + ("two" if kinds == 2 else "three") + " pairs and 160 us after it "
                                "in the next, and so on"),
            width, pair_bursts(width, draws, gaps, 100 + 20 * width), builds=builds))

    # Twenty pairs with B at the weak end of its range, for more chances in one run
    width, seed = 4, 1203
    four = FOUR_PERIODS_US[width]
    draws = pair_draws(width, seed, count=20, top_b_db=43)
    out.append(GapCase(
        f"gap_more_w{width}", seed,
        pair_summary(width, f"whose first STF sample follows {four} us (four STF periods, "
                            f"{samples(width, four)} samples) of noise after A's last sample",
                     count="twenty", top_b_db=43),
        width, pair_bursts(width, draws, [four] * len(draws), 100 + 20 * width)))
    return out


# Other gaps after a refusal or a PPDU

def sig_failure_case():
    """8 MHz PPDUs 33 us apart, every seventh with its SIG CRC broken."""
    width = 8
    rng = np.random.default_rng(911)
    bursts = []
    for index in range(22):
        gap = samples(width, LISTEN_US) if index == 0 else 264
        mcs = int(rng.integers(3, 6))
        length = int(rng.integers(14, 41))
        if index % 7 == 6:
            burst = refused(width, "crc", mcs, length, 300 + index, 50.0, gap)
        else:
            burst = received(width, mcs, length, 300 + index, 50.0, gap)
        bursts.append(burst)
    return GapCase(
        "gap_sigcrc_w8", 911,
        f"8 MHz, ID filter for ID 0x{GAP_OWN_ID:03X} downlink, "
        f"noise of {NOISE_DB:g} dB on each chain, "
        "1 ms of noise, then 22 S1G_SHORT PPDUs at 50 dB, MCS 3 to 5 and 14 to 40 bytes, each "
        "264 samples (33 us) after the last sample of the one before, every seventh with one SIG "
        "CRC bit flipped",
        width, bursts, builds=("ap",))


def ldpc_empty(width, mcs, sequence, level_db, gap, run_on=0):
    """An S1G_LONG LDPC SIG with LENGTH 0, unsupported, whose end its SIG gives.

    With run_on, the air goes on for that many symbols after that end, so that the receiver
    listens to the rest of it, and the expected end is the air end, as for a SIG CRC failure.
    """
    ppdu = tx.Ppdu(fmt="long", width=width, mcs=mcs, id=GAP_OWN_ID, psdu=bytes(1),
                   seed=scrambler_seed(sequence), ldpc=True, ldpc_extra=False,
                   extra={"LENGTH": 0, "LDPC_EXTRA": 0})
    label = f"S1G_LONG LDPC MCS {mcs} LENGTH 0 at {level_db:g} dB"
    if run_on:
        label += f", on the air {run_on} symbols past the end of its SIG"
    return Air(ppdu, level_db, gap, reason="unsupported", front="S", to_sig_end=True,
               run_on=run_on, label=label)


def ldpc_empty_case(name, seed, noise_db):
    """After an empty LDPC SIG, an STBC PPDU 497 samples after its end, then a PPDU to receive."""
    width = 8
    bursts = []
    for index, (mcs, run_on, stbc_mcs, level) in enumerate((
            (0, 0, 1, 45.0), (1, 0, 2, 40.0), (2, 0, 3, 34.0),
            (0, 2, 2, 44.0), (1, 4, 3, 38.0), (2, 6, 1, 36.0))):
        lead = LISTEN_US if index == 0 else SET_SPACING_US
        bursts.append(ldpc_empty(width, mcs, 400 + 3 * index, 55.0, samples(width, lead), run_on))
        bursts.append(refused(width, "stbc", stbc_mcs, 80, 401 + 3 * index, level, 497))
        bursts.append(received(width, 2, 60, 402 + 3 * index, 45.0,
                               samples(width, SET_SPACING_US)))
    noise = (f"noise of {noise_db[0]:g} dB on each chain" if noise_db[0] == noise_db[1] else
             f"noise of {noise_db[0]:g} dB on chain 0 and {noise_db[1]:g} dB on chain 1")
    return GapCase(
        name, seed,
        f"8 MHz, ID filter for ID 0x{GAP_OWN_ID:03X} downlink and LDPC on, {noise}, "
        "1 ms of noise, then six times an S1G_LONG LDPC SIG with LENGTH 0 at "
        "55 dB (MCS 0 to 2), on the air up to the end that its SIG gives in the first three and "
        "2, 4 and 6 symbols past it in the last three, an S1G_SHORT STBC PPDU of 80 bytes at 34 "
        "to 45 dB whose first STF sample follows 497 samples (62 us) of noise after the first "
        f"one's last sample, and {SET_SPACING_US} us later a PPDU of 60 bytes at 45 dB",
        width, bursts, builds=("ap",), ctrl=GAP_CTRL | gen_cases.CTRL_LDPC_ENABLE,
        noise_db=noise_db)


def stronger_case():
    """2 MHz PPDUs, each followed 67 samples after its end by one 11 dB stronger."""
    width = 2
    rng = np.random.default_rng(913)
    bursts = []
    for pair in range(12):
        lead = LISTEN_US if pair == 0 else PAIR_SPACING_US
        level = float(rng.integers(38, 47))
        bursts.append(received(width, int(rng.integers(1, 4)), 60, 500 + 2 * pair, level,
                               samples(width, lead)))
        bursts.append(received(width, int(rng.integers(1, 4)), 60, 501 + 2 * pair, level + 11.0,
                               67))
    return GapCase(
        "gap_stronger_w2", 913,
        f"2 MHz, ID filter for ID 0x{GAP_OWN_ID:03X} downlink, "
        f"noise of {NOISE_DB:g} dB on each chain, "
        "1 ms of noise, then twelve pairs 600 us apart of S1G_SHORT PPDUs of 60 bytes at MCS 1 "
        "to 3: one at 38 to 46 dB, then one 11 dB stronger whose first STF sample follows 67 "
        "samples (4.2 STF periods) of noise after the first one's last sample",
        width, bursts)


def case_list():
    # Chain 1 noise of 27 dB leaves that chain, attacked to about index 60 by the LDPC SIG, too
    # close under the listen band for a return in one step when the SIG's end has passed, so it
    # climbs back 3 dB a window while chain 0 returns at once
    return pair_cases() + [sig_failure_case(),
                             ldpc_empty_case("gap_ldpc_empty_w8", 912, (NOISE_DB, NOISE_DB)),
                             ldpc_empty_case("gap_ldpc_noisy_w8", 914, (NOISE_DB, 27.0)),
                             stronger_case()]


# Case files

def config_writes(case):
    writes = gen_cases.config_writes(gen_cases.Case(case.name, case.seed, case.summary,
                                                    ctrl=case.ctrl, width=case.width))
    return [(REG_ID_MATCH0, 1 << 10 | GAP_OWN_ID,
             f"ID_MATCH0 ID 0x{GAP_OWN_ID:03X}, downlink, enabled")
            if address == REG_ID_MATCH0 else (address, data, note)
            for address, data, note in writes]


def describe(case):
    noise = (f"{case.noise_db[0]:g} dB" if case.noise_db[0] == case.noise_db[1] else
             " and ".join(f"{level:g} dB on chain {chain}"
                          for chain, level in enumerate(case.noise_db)))
    lines = [f"case {case.name}: {case.summary}",
             "generated by dv/model/gen_gaps.py, do not edit",
             f"seed {case.seed}, width {case.width} MHz, {case.width} Msps, 2 chains",
             f"impairments: AWGN of {noise} at the antenna, independent on each chain, "
             "each PPDU at its own level on both chains"]
    if "sta" not in case.builds:
        lines.append("the expected results hold for the ap build")
    return lines


def front_letters(case):
    return "".join(burst.front for burst in case.bursts)


def cycle_budget(case, lines):
    return -(-(lines * CYCLES_PER_SAMPLE[case.width] + BUDGET_EXTRA_CYCLES) // 10000) * 10000


def test_lines(case, lines):
    """Lines of dv/tests/tests.txt for the case, one per build."""
    out = []
    for build_name in case.builds:
        name = case.name if build_name == "ap" else f"{case.name}_sta"
        plusargs = "+scenario=bring_up +gain_loop"
        if front_letters(case).strip("-"):
            plusargs += f" +front_after_end={front_letters(case)}"
        plusargs += f" +max_cycles={cycle_budget(case, lines)}"
        if build_name not in case.ci:
            plusargs += " +make_test_only"
        out.append(f"{name:<22} {build_name:<3} {case.name:<18} {plusargs}")
    return out


def write_case(case, table, directory):
    i_values, q_values, expected, placed = build(case, table)
    listing = [f"PPDU {index} lines {start} to {start + len(air)}, {start - previous} lines after "
               f"the last: {burst.label}, expected {burst.reason}"
               for index, ((burst, _, start, air, _), previous) in enumerate(
                   zip(placed, [0] + [s + len(a) for _, _, s, a, _ in placed]))]
    header = describe(case) + listing + [
        "one line per sample: I Q of chain 0, then I Q of chain 1, "
        "in 1/16 ADC LSB at gain index 64",
        "levels in dB re 1 LSB squared at gain index 64, to be played with the gain loop on",
        f"{len(i_values)} sample lines follow"]
    base = os.path.join(directory, case.name)
    cases.write_samples(base + ".smp", header, i_values, q_values)
    cases.write_writes(base + ".cfg", describe(case)[:2], config_writes(case))
    notes = ["start and end count sample lines from 0, comment lines excluded",
             "end is the first sample line after the PPDU as computed from its SIG",
             "a sig_crc PPDU lists its transmitted fields and air end, which the receiver cannot "
             "know",
             "an STBC or LENGTH 0 PPDU is sent up to the end that its SIG gives, and its end "
             "here is that end unless the summary says that its air goes on past it"]
    cases.write_expected(base + ".exp", describe(case)[:2] + notes, expected)
    return len(i_values), expected


def stf_rise(case, air, placed):
    """Rise in dB that the detection rule gives each PPDU's STF on the antenna signal.

    The rule is the detector's own (doc/det.rst) with every gain step taken out: the largest rise
    over the lines within one period of the STF's last sample that pass the correlation test.
    """
    magnitude, window_power, rise, lag, _ = gen_listen.detection_sums(case, air)
    plan = phy.PLANS[case.width]
    stf_length = len(tx.stf_samples(plan, plan.stf_symbols))
    rises = []
    for _, _, start, _, _ in placed:
        last = start + stf_length - 1
        lines = np.arange(last - lag, last + lag + 1)
        passing = magnitude[lines] >= gen_listen.DET_THRESHOLD * window_power[lines]
        rises.append(float(np.max(np.where(passing, rise[lines], -np.inf))))
    return rises


def check_case(case, table, directory):
    """Check a committed case against the detection rule and the floating-point receiver.

    Every STF must pass the detection rule on the antenna signal of each chain by the reset rise
    margin plus the headroom of gen_listen.py. The model's own detector asks for a rise over one
    symbol before its peak, which a PPDU four periods behind a stronger one fails, so the model
    decodes every second PPDU with the others taken out of the air, and the rest in turn. Each
    must come out with its reason and, when good, its bytes.
    """
    base = os.path.join(directory, case.name)
    air = cases.read_samples(base + ".smp") / FILE_UNITS_PER_LSB
    expected = cases.read_expected(base + ".exp")
    config = rx.RxConfig.from_writes([(a, d) for a, d, _ in config_writes(case)])
    placed, _ = layout(case, table)

    # Run the detection rule on each chain
    margin = gen_listen.DET_CFG_RESET >> 8 & 0xFF
    for chain in range(air.shape[1]):
        rises = stf_rise(case, air[:, chain], placed)
        low = [index for index, value in enumerate(rises)
               if value < margin + gen_listen.FAIR_HEADROOM_DB]
        assert not low, f"{case.name} chain {chain}: the rule fails the STF of PPDU {low}"
        print(f"  {case.name} chain {chain}: every STF passes the detection rule, rise "
              f"{min(rises):.1f} to {max(rises):.1f} dB")

    # Decode each half of the PPDUs with the other half silent
    for parity in (0, 1):
        kept = {index for index in range(len(placed)) if index % 2 == parity}
        i_values, q_values, _, _ = build(case, table, kept)
        alone = (i_values + 1j * q_values) / FILE_UNITS_PER_LSB
        for build_name in case.builds:
            config.max_mcs = rx.BUILD_MAX_MCS[build_name]
            chains = alone if build_name == "ap" else alone[:, 0]
            found = rx.Receiver(config, table).receive(chains)
            starts = [want.start for want in expected if want.index in kept]
            extra = [int(p.start) for p in found
                     if min(abs(int(p.start) - start) for start in starts) > 4]
            assert not extra, f"{case.name} {build_name}: detections at lines {extra}"
            for want in expected:
                if want.index not in kept:
                    continue
                where = f"{case.name} {build_name} PPDU {want.index}"
                matches = [p for p in found if abs(int(p.start) - want.start) <= 4]
                assert len(matches) == 1, f"{where}: not found at line {want.start}"
                got = matches[0]
                assert got.reason == want.reason, f"{where}: reason {got.reason}"
                assert [m.data for m in got.mpdus] == [m.data for m in want.mpdus], \
                    f"{where}: MPDUs"
            print(f"  {case.name} {build_name}: PPDUs {min(kept)}, {min(kept) + 2} and on, "
                  "alone, decode with their reasons and MPDUs")


def report(case, written):
    count, expected = written
    print(f"wrote {case.name}: {count} samples, {len(expected)} PPDUs "
          f"({', '.join(p.reason for p in expected)})", flush=True)
    for line in test_lines(case, count):
        print(f"  {line}")


def main():
    gen_cases.generator_main("Write the gap test cases", case_list(), write_case,
                             lambda case, table, directory, _: check_case(case, table, directory),
                             report)


if __name__ == "__main__":
    main()
