#!/usr/bin/env python3
"""Write the LDPC bench's LLR streams and the reference model's results."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from kdmodel import ldpc, ldpc_fixed, phy  # noqa: E402

SEED = 20261220
LLR_GAIN = 8.0
# Caps of 2, 4, 8 and 1 MHz, the order of LDPC_CFG's fields
CAP_1MHZ_RESET = 11
DEFAULT_CAPS = tuple(ldpc_fixed.RESET_CAPS) + (CAP_1MHZ_RESET,)
BW_1MHZ = 4
WIDTH_INDEX = {0: 0, 1: 1, 2: 2, BW_1MHZ: 3}
ONE_MHZ_DATA_TONES = 24
RATE_INDEX = {(1, 2): 0, (2, 3): 1, (3, 4): 2, (5, 6): 3}
LENGTH_INDEX = {648: 0, 1296: 1, 1944: 2}

# Pacing: full rate (8 LLRs every cycle), random counts with gaps, or PACE_FIXED + n for n
# LLRs every cycle, as the demapper gives them at n bits per tone
PACE_FULL = 0
PACE_RANDOM = 1
PACE_FIXED = 10

# Abort kinds
ABORT_NONE = 0
ABORT_FLUSH = 1
ABORT_RESET = 2

# Noise: 0 is noiseless, a negative sigma gives uniform random LLRs
HOPELESS = -1.0
RANDOM_CASES = 12

# Repetition against the same codeword without it: trials per LLR gain and layout in the
# bench, and in the model alone
REPEAT_GAINS = (8, 31)
REPEAT_SIGMA = 0.56
REPEAT_TRIALS = 8
REPEAT_MODEL_TRIALS = 60


def layout(length, rate, n_cw, shorten=0, puncture=0, repeat=0):
    """Spread the totals over the codewords, the first codewords taking one more."""
    k = length * rate[0] // rate[1]
    return ldpc.CodewordParams(
        n_sym=0, n_sym_init=0, rate=rate, length=length, n_cw=n_cw,
        shorten_base=shorten // n_cw, shorten_extra=shorten % n_cw,
        puncture_base=puncture // n_cw, puncture_extra=puncture % n_cw,
        repeat_base=repeat // n_cw, repeat_extra=repeat % n_cw,
        n_pld=n_cw * k - shorten, n_avbits=n_cw * length - shorten - puncture + repeat,
        n_shrt=shorten, n_punc=puncture, n_rep=repeat)


def from_sig(width, mcs, aggregation, length, extra):
    """Layout that the receiver computes from the SIG fields."""
    params = ldpc.codeword_params(width, mcs, aggregation, length, extra)
    if params is None:
        raise ValueError(f"no LDPC layout for {width} MHz MCS {mcs} length {length}")
    return params


def quantize(rng, bits, sigma, gain=LLR_GAIN):
    """Demapper LLRs, positive for bit 1, over BPSK with Gaussian noise."""
    if sigma < 0:
        return rng.integers(ldpc_fixed.LLR_MIN, ldpc_fixed.LLR_MAX + 1, len(bits))
    symbols = 2.0 * bits - 1.0 + sigma * rng.standard_normal(len(bits))
    return np.clip(np.round(symbols * gain), ldpc_fixed.LLR_MIN,
                   ldpc_fixed.LLR_MAX).astype(np.int64)


def by_rule(width, mcs, aggregation, length):
    """Layout of a SIG whose extra-symbol bit the transmitter's rule sets."""
    params = from_sig(width, mcs, aggregation, length, 0)
    n_cbps = phy.mcs_params(width, mcs)[1]
    extra = ldpc.tx_extra(params.n_sym_init, params.n_pld, n_cbps, params.rate)
    return from_sig(width, mcs, aggregation, length, int(extra))


def one_mhz_mcs(mcs):
    """Bits per tone, N_CBPS, N_DBPS and rate of a 1 MHz MCS, MCS 10 after the combiner."""
    if mcs == 10:
        return 1, 12, 6, (1, 2)
    bits, num, den = phy.MCS_TABLE[mcs]
    n_cbps = ONE_MHZ_DATA_TONES * bits
    return bits, n_cbps, n_cbps * num // den, (num, den)


def from_sig_1mhz(mcs, aggregation, length, extra):
    """Layout of a 1 MHz SIG, as at the other widths with the 1 MHz N_CBPS and N_DBPS."""
    _, n_cbps, n_dbps, rate = one_mhz_mcs(mcs)
    if aggregation:
        n_sym_init = length - extra
    else:
        n_sym_init = -(-(8 * length + phy.SERVICE_BITS) // n_dbps)
    return ldpc.layout(n_sym_init, n_sym_init * n_dbps, n_cbps, rate, extra)


def by_rule_1mhz(mcs, aggregation, length):
    """1 MHz layout with the extra-symbol bit that the transmitter's rule sets."""
    params = from_sig_1mhz(mcs, aggregation, length, 0)
    _, n_cbps, _, rate = one_mhz_mcs(mcs)
    extra = ldpc.tx_extra(params.n_sym_init, params.n_pld, n_cbps, rate)
    return from_sig_1mhz(mcs, aggregation, length + int(extra) if aggregation else length,
                         int(extra))


def width_cap(caps, bw):
    """Iteration cap of the PPDU's width, 0 taken as 1."""
    return max(1, int(caps[WIDTH_INDEX[bw]]))


def tone_pace(width, mcs):
    """LLRs of one tone in every cycle."""
    return PACE_FIXED + phy.mcs_params(width, mcs)[0]


class Bench:
    def __init__(self):
        self.rng = np.random.default_rng(SEED)
        self.cases = []

    def add(self, name, params, sigma, bw=2, caps=DEFAULT_CAPS, pace=PACE_RANDOM,
            abort=ABORT_NONE, abort_at=0, abort_wait=0, abort_bits=0, enable_drops=False,
            require_stall=False, require_busy=False, prompt=False, group="-", data=None,
            llrs=None):
        rate = tuple(params.rate)
        if llrs is None:
            data = self.rng.integers(0, 2, params.n_pld).astype(np.uint8)
            llrs = quantize(self.rng, ldpc.encode(params, data), sigma)
        cap = width_cap(caps, bw)
        stream, codewords = ldpc_fixed.decode_ppdu(params, rate, llrs, cap)
        tag = len(self.cases) % 15 + 1
        self.cases.append(dict(name=name, tag=tag, bw=bw, rate=rate, caps=caps, params=params,
                               llrs=llrs, pace=pace, abort=abort, abort_at=abort_at,
                               abort_wait=abort_wait, abort_bits=abort_bits,
                               enable_drops=enable_drops,
                               require_stall=require_stall, require_busy=require_busy,
                               prompt=prompt, group=group, data=data, stream=stream,
                               codewords=codewords))
        failed = sum(not word.parity_ok for word in codewords)
        capped = sum(not word.settled for word in codewords)
        iterations = " ".join(str(word.iterations) for word in codewords)
        print(f"gen: {name}: {params.length} {rate[0]}/{rate[1]}, {params.n_cw} codewords, "
              f"{len(llrs)} LLRs, cap {cap}, iterations {iterations}, {capped} at the cap "
              f"without the stop rule, {failed} failing a parity check", flush=True)

    def find(self, name, params, sigma, wanted, cap, attempts=400, **options):
        """Add a case whose first codeword's decode result satisfies wanted."""
        code = ldpc_fixed.code(params.length, tuple(params.rate))
        count = ldpc_fixed.codeword_llr_counts(code, params)[0]
        for _ in range(attempts):
            data = self.rng.integers(0, 2, params.n_pld).astype(np.uint8)
            llrs = quantize(self.rng, ldpc.encode(params, data), sigma)
            posterior = ldpc_fixed.assemble(code, params, 0, llrs[:count])
            if wanted(ldpc_fixed.decode(code, posterior, cap)):
                self.add(name, params, sigma, data=data, llrs=llrs, **options)
                return
        raise RuntimeError(f"{name}: no codeword in {attempts} attempts fits")

    def write(self, build):
        with open(build / "ldpc_stimulus.txt", "w") as handle:
            handle.write(f"{len(self.cases)}\n")
            for case in self.cases:
                params = case["params"]
                fields = [case["name"], case["tag"], case["bw"], RATE_INDEX[case["rate"]],
                          *case["caps"], LENGTH_INDEX[params.length], params.n_cw,
                          params.shorten_base, params.shorten_extra, params.puncture_base,
                          params.puncture_extra, params.repeat_base, params.repeat_extra,
                          params.n_pld, params.n_avbits, case["pace"], case["abort"],
                          case["abort_at"], case["abort_wait"], case["abort_bits"],
                          int(case["enable_drops"])]
                handle.write(" ".join(str(field) for field in fields) + "\n")
                for start in range(0, len(case["llrs"]), 32):
                    handle.write(" ".join(str(value) for value in case["llrs"][start:start + 32]))
                    handle.write("\n")
        with open(build / "ldpc_expected.txt", "w") as handle:
            for case in self.cases:
                handle.write(f"case {case['name']} {case['tag']} {case['abort']} "
                             f"{int(case['require_stall'])} {int(case['enable_drops'])} "
                             f"{int(case['require_busy'])} {int(case['prompt'])} "
                             f"{case['group']}\n")
                bits = "".join(str(int(bit)) for bit in case["stream"])
                handle.write(f"bits {bits}\n")
                if case["group"] != "-":
                    handle.write(f"data {''.join(str(int(bit)) for bit in case['data'])}\n")
                for word in case["codewords"]:
                    handle.write(f"cw {int(word.parity_ok)} {word.iterations} "
                                 f"{int(word.settled)}\n")
                handle.write("end\n")


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    bench = Bench()
    add = bench.add

    # Every code, two codewords with one extra shortened bit, light noise
    for length in (648, 1296, 1944):
        for rate in ((1, 2), (2, 3), (3, 4), (5, 6)):
            add(f"code_{length}_r{rate[0]}{rate[1]}",
                layout(length, rate, 2, shorten=2 * (length // 40) + 1), 0.35,
                bw=len(bench.cases) % 3)

    # Column map of every code: one codeword of random LLRs each, without shortening
    for length in (648, 1296, 1944):
        for rate in ((1, 2), (2, 3), (3, 4), (5, 6)):
            add(f"map_{length}_r{rate[0]}{rate[1]}", layout(length, rate, 1), HOPELESS,
                bw=len(bench.cases) % 3, pace=PACE_FULL if len(bench.cases) % 2 else PACE_RANDOM)

    # Noiseless codeword without shortening, and heavy noise far past the threshold
    add("noiseless", layout(1944, (1, 2), 1), 0.0)
    add("no_shorten", layout(1944, (5, 6), 3), 0.3)
    add("hopeless", layout(1944, (2, 3), 2), HOPELESS)

    # Near the threshold, where some codewords fail at the cap
    add("threshold_1296_r12", layout(1296, (1, 2), 6, shorten=13), 0.82, bw=1)
    add("threshold_1944_r34", layout(1944, (3, 4), 3, shorten=40), 0.58, bw=2)
    add("threshold_648_r56", layout(648, (5, 6), 4, shorten=9), 0.5, bw=0)

    # Shortening at its extreme: 16 and 8 information bits left
    add("shorten_max_648", layout(648, (1, 2), 1, shorten=324 - 16), 0.6, bw=0)
    add("shorten_max_1944", layout(1944, (5, 6), 1, shorten=1620 - 8), 0.45, bw=2)

    # Puncturing: light, and 30 % of the parity bits as at 2 MHz MCS 0 with 244 bytes
    add("puncture_r56", layout(1944, (5, 6), 3, shorten=100, puncture=3 * 32 + 2), 0.3)
    add("puncture_max", from_sig(2, 0, 0, 244, 1), 0.3, bw=0)

    # Repetition of part of the codeword, with the extra repeated bit in the first codewords
    add("repeat_extra", layout(1296, (2, 3), 3, shorten=3 * 50 + 1, repeat=3 * 40 + 2), 0.5,
        bw=1)

    # Strong LLRs of mixed signs, every transmitted bit repeated once, so that sums reach 64
    params = layout(648, (1, 2), 1, shorten=300, repeat=348)
    bits = ldpc.encode(params, bench.rng.integers(0, 2, params.n_pld).astype(np.uint8))
    strong = np.where(bits == 1, ldpc_fixed.LLR_MAX, ldpc_fixed.LLR_MIN)
    flips = bench.rng.random(len(bits)) < 0.08
    add("repeat_strong", params, 0.0, bw=0, llrs=np.where(flips, -strong - (strong < 0), strong))

    # Heaviest repetition of the transmitter's rule (8 MHz MCS 7, one symbol and the extra
    # one), paired with the same LLRs of the codeword sent without repetition
    repeated = by_rule(8, 7, 0, 145)
    plain = layout(repeated.length, tuple(repeated.rate), 1, shorten=repeated.n_shrt)
    sent = plain.n_avbits
    print(f"gen: heaviest repetition {repeated.repeat(0)} over {repeated.sent_bits(0)} bits, "
          f"sigma {REPEAT_SIGMA}, {REPEAT_TRIALS} bench and {REPEAT_MODEL_TRIALS} model trials "
          f"per gain", flush=True)
    for gain in REPEAT_GAINS:
        errors = {"repeat": 0, "plain": 0}
        for trial in range(REPEAT_MODEL_TRIALS):
            data = bench.rng.integers(0, 2, repeated.n_pld).astype(np.uint8)
            llrs = quantize(bench.rng, ldpc.encode(repeated, data), REPEAT_SIGMA, gain)
            for kind, params, stream_llrs in (("repeat", repeated, llrs),
                                              ("plain", plain, llrs[:sent])):
                if trial < REPEAT_TRIALS:
                    add(f"{kind}_g{gain}_{trial}", params, REPEAT_SIGMA, bw=2, pace=PACE_FULL,
                        group=f"{kind}_g{gain}", data=data, llrs=stream_llrs)
                stream, _ = ldpc_fixed.decode_ppdu(params, tuple(params.rate), stream_llrs,
                                                   DEFAULT_CAPS[2])
                errors[kind] += bool((stream != data).any())
        print(f"gen: model, gain {gain}: {errors['repeat']} of {REPEAT_MODEL_TRIALS} PPDUs with "
              f"bit errors with repetition, {errors['plain']} without", flush=True)
        if errors["repeat"] > errors["plain"]:
            raise RuntimeError(f"gain {gain}: repetition gives more PPDUs with bit errors")

    # Flush and reset in mid-repetition, each followed by a clean repeated codeword
    middle = sent + repeated.repeat(0) // 2
    add("flush_repeat", repeated, 0.5, bw=2, abort=ABORT_FLUSH, abort_at=middle, abort_wait=0)
    add("after_flush_repeat", repeated, 0.5, bw=2)
    add("reset_repeat", repeated, 0.5, bw=2, abort=ABORT_RESET, abort_at=middle, abort_wait=0)
    add("after_reset_repeat", repeated, 0.5, bw=2)

    # Heaviest shortening and puncturing: 2 MHz MCS 6 to 8 with 1 and 2 bytes (0 bytes has no
    # layout), and MCS 0 with 1 byte (22 constant lines against 4 LLR lines), at the LLRs of
    # one tone per cycle and at 8 per cycle
    for mcs in (6, 7, 8, 0):
        for psdu in (1, 2):
            params = by_rule(2, mcs, 0, psdu)
            add(f"short_mcs{mcs}_{psdu}_bytes", params, 0.4, bw=0, pace=tone_pace(2, mcs),
                prompt=True)
    add("short_mcs0_full_rate", by_rule(2, 0, 0, 1), 0.4, bw=0, pace=PACE_FULL)

    # Line port busy: 116 bits sent and repeated against 20 constant lines, at full rate
    add("port_busy", layout(648, (5, 6), 3, shorten=3 * 532, repeat=3 * 116), 0.4, bw=0,
        pace=PACE_FULL, require_busy=True)

    # Several codewords with remainders: 400 bytes at 8 MHz MCS 9 (three codewords of 1,560
    # information bits), an A-MPDU at 8 MHz MCS 2 with the extra symbol (1,228 and 1,229),
    # and directed remainders on shortening and puncturing
    add("ppdu_400_bytes", from_sig(8, 9, 0, 400, 0), 0.5, bw=2)
    add("ampdu_8mhz_mcs2", from_sig(8, 2, 1, 8, 1), 0.55, bw=2)
    add("multi_codeword", layout(648, (3, 4), 6, shorten=6 * 20 + 5, puncture=6 * 5 + 3), 0.35,
        bw=0)
    add("beat_straddle", layout(648, (5, 6), 5, shorten=5 * 7 + 3, puncture=5 * 3 + 1), 0.3,
        bw=1)

    # Stop rule and caps
    add("early_stop", layout(1296, (3, 4), 4, shorten=4 * 30), 0.5, bw=1,
        caps=(12, 31, 5, CAP_1MHZ_RESET))
    bench.find("stop_after_change", layout(648, (3, 4), 1), 0.6,
               lambda result: (True, True) in result.trace, 31, attempts=4000, bw=1,
               caps=(12, 31, 5, CAP_1MHZ_RESET))
    add("cap_reached", layout(648, (2, 3), 4, shorten=11), 0.62, bw=0,
        caps=(3, 8, 5, CAP_1MHZ_RESET))

    # At the cap with hard decisions that satisfy every check, and with ones that do not
    bench.find("cap_valid_codeword", by_rule(8, 9, 0, 75), 0.5,
               lambda result: result.syndrome_ok and not result.settled, 5, bw=2)
    bench.find("cap_invalid_codeword", by_rule(8, 9, 0, 75), 0.5,
               lambda result: not result.syndrome_ok, 5, bw=2)
    add("cap_zero", layout(1296, (1, 2), 2, shorten=5), 0.6, bw=1,
        caps=(12, 0, 5, CAP_1MHZ_RESET))
    add("cap_31", layout(648, (1, 2), 2), HOPELESS, bw=2,
        caps=(12, 8, 31, CAP_1MHZ_RESET))

    # Full-rate LLRs against slow codewords, so both banks fill and in.ready drops
    add("backpressure", layout(1944, (1, 2), 4), HOPELESS, bw=2,
        caps=(12, 8, 31, CAP_1MHZ_RESET), pace=PACE_FULL, require_stall=True)
    add("full_rate_clean", layout(1296, (5, 6), 4, shorten=4 * 11 + 3), 0.25, bw=2,
        pace=PACE_FULL)

    # Enable dropped at random while LLRs arrive, while decoding and while bits leave
    add("enable_low", layout(1296, (5, 6), 3, shorten=3 * 9 + 1), 0.3, bw=1, enable_drops=True)

    # Flush in mid-iteration, then a clean PPDU
    add("flush_mid", layout(1944, (1, 2), 3), HOPELESS, bw=2,
        caps=(12, 8, 31, CAP_1MHZ_RESET), abort=ABORT_FLUSH, abort_at=1944 + 500, abort_wait=40)
    add("after_flush", layout(648, (1, 2), 1), 0.0, bw=0)

    # Reset in mid-decode, then a clean PPDU offered in the first cycle after reset
    add("reset_mid", layout(1296, (2, 3), 2), HOPELESS, bw=1,
        caps=(12, 31, 5, CAP_1MHZ_RESET), abort=ABORT_RESET, abort_at=1296 + 200, abort_wait=60)
    add("after_reset", layout(648, (3, 4), 2, shorten=20), 0.0, bw=0, pace=PACE_FULL)

    # Flush while the first codeword still arrives, and while the first bits leave
    add("flush_input", layout(1296, (3, 4), 2, shorten=21), 0.3, bw=1, abort=ABORT_FLUSH,
        abort_at=600, abort_wait=0)
    add("flush_output", layout(648, (1, 2), 3, shorten=7), 0.0, bw=0, abort=ABORT_FLUSH,
        abort_at=3 * 648 - 7, abort_bits=321 + 322 + 100)
    add("after_flush_output", layout(1944, (2, 3), 1, shorten=99), 0.3, bw=2)

    # Random layouts, noise, caps and pacing
    for index in range(RANDOM_CASES):
        length = int(bench.rng.choice(ldpc_fixed.LENGTH_CODES))
        rate = ldpc_fixed.RATE_CODES[int(bench.rng.integers(0, 4))]
        n_cw = int(bench.rng.integers(1, 4))
        k = length * rate[0] // rate[1]
        parity = length - k
        shorten = int(bench.rng.integers(0, n_cw * (k - 1)))
        puncture = repeat = 0
        if bench.rng.random() < 0.5:
            puncture = int(bench.rng.integers(0, n_cw * parity // 4))
        else:
            least_sent = length - shorten // n_cw - (1 if shorten % n_cw else 0)
            repeat = int(bench.rng.integers(0, n_cw * least_sent))
        sigma = float(bench.rng.choice((0.3, 0.5, 0.7, 0.9, HOPELESS)))
        caps = tuple(int(cap) for cap in bench.rng.integers(0, 32, 3)) + (CAP_1MHZ_RESET,)
        add(f"random_{index:02d}", layout(length, rate, n_cw, shorten, puncture, repeat), sigma,
            bw=int(bench.rng.integers(0, 3)), caps=caps,
            pace=PACE_FULL if bench.rng.random() < 0.3 else PACE_RANDOM)

    # 1 MHz: MCS 10's combined LLRs (12 per symbol) one per cycle, the longest PSDU (511 bytes,
    # 684 symbols, five codewords) and the heaviest puncturing (one byte), an A-MPDU with the
    # extra symbol, and MCS 0, 7 and 9 at the LLRs of one tone per cycle
    add("w1_mcs10_511_bytes", from_sig_1mhz(10, 0, 511, 0), 0.5, bw=BW_1MHZ, pace=PACE_FIXED + 1)
    for psdu in (1, 3):
        add(f"w1_mcs10_{psdu}_bytes", by_rule_1mhz(10, 0, psdu), 0.3, bw=BW_1MHZ,
            pace=PACE_FIXED + 1, prompt=True)
    add("w1_mcs10_ampdu_extra", from_sig_1mhz(10, 1, 41, 1), 0.5, bw=BW_1MHZ)
    for mcs, psdu in ((0, 100), (7, 200), (9, 511)):
        add(f"w1_mcs{mcs}_{psdu}_bytes", by_rule_1mhz(mcs, 0, psdu), 0.4, bw=BW_1MHZ,
            pace=PACE_FIXED + one_mhz_mcs(mcs)[0])

    # The 1 MHz cap is its own: far from the caps of the other widths in both directions
    add("w1_cap_low", from_sig_1mhz(10, 0, 60, 0), HOPELESS, bw=BW_1MHZ, caps=(31, 31, 31, 2))
    add("w1_cap_high", from_sig_1mhz(0, 0, 40, 0), HOPELESS, bw=BW_1MHZ, caps=(1, 1, 1, 9))
    add("w2_after_w1", layout(648, (1, 2), 1), HOPELESS, bw=0, caps=(3, 1, 1, 9))

    bench.write(build)
    total = sum(len(case["llrs"]) for case in bench.cases)
    print(f"gen: wrote {len(bench.cases)} cases, {total} LLRs to {build}")


if __name__ == "__main__":
    main()
