#!/usr/bin/env python3
# LDPC throughput target

import argparse
import sys
from pathlib import Path

import numpy as np

import common
from common import say
from kdmodel import ldpc

WIDTH = 8
MCS = 9
LENGTH_SYMBOLS = 511
SNR_DB = 40.0
MPDU_LENGTHS = (1200, 1600, 2000)
LEAD_SAMPLES = 2000


def ampdu_layout():
    """N_SYM_init and extra bit whose LENGTH, the extra symbol included, is 511 symbols."""
    n_cbps, n_dbps, rate = common.phy.mcs_params(WIDTH, MCS)[1:]
    for n_sym_init in (LENGTH_SYMBOLS, LENGTH_SYMBOLS - 1):
        n_pld = n_sym_init * n_dbps
        extra = ldpc.tx_extra(n_sym_init, n_pld, n_cbps, rate)
        if n_sym_init + int(extra) == LENGTH_SYMBOLS:
            return n_sym_init, extra
    raise ValueError("no N_SYM_init gives 511 symbols")


def frames_for(capacity):
    """MPDUs that fill an A-MPDU of capacity bytes to within its last word."""
    frames = []
    used = 0
    while True:
        length = MPDU_LENGTHS[len(frames) % len(MPDU_LENGTHS)]
        left = capacity - used - 4
        if left < length + 4 + MPDU_LENGTHS[0]:
            length = left - left % 4
            frames.append(common.mac.frame_with_length(
                common.OWN_ADDRESS, common.PEER_ADDRESS, length, len(frames) + 1, len(frames)))
            return frames
        frames.append(common.mac.frame_with_length(common.OWN_ADDRESS, common.PEER_ADDRESS, length,
                                                   len(frames) + 1, len(frames)))
        used += 4 + length


def main():
    parser = argparse.ArgumentParser(description="LDPC A-MPDU of 511 symbols at 8 MHz MCS 9")
    parser.add_argument("--build", default=common.DEFAULT_BUILD)
    common.add_options(parser)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per run, s")
    args = parser.parse_args()
    build = Path(args.build).resolve() / "throughput" / f"gain_{args.gain}"
    table = common.tables.load()

    # Build the A-MPDU so that its LENGTH is 511 symbols
    n_sym_init, extra = ampdu_layout()
    capacity = common.tx.ldpc_psdu_capacity(WIDTH, MCS, n_sym_init)
    frames = frames_for(capacity)
    psdu = common.mac.build_ampdu(frames, capacity)
    ppdu = common.tx.Ppdu(width=WIDTH, mcs=MCS, sgi=True, aggregation=True, id=common.OWN_ID,
                          psdu=psdu, seed=0x4B, ldpc=True)
    result = common.tx.transmit(ppdu, table)
    layout = result.ldpc_params
    assert result.length == LENGTH_SYMBOLS and result.n_sym == LENGTH_SYMBOLS
    say(f"throughput: A-MPDU of {len(frames)} MPDUs, {len(psdu)} bytes, LENGTH {result.length} "
        f"symbols ({n_sym_init} and {'an' if extra else 'no'} extra symbol), "
        f"{layout.n_cw} codewords of {layout.length} bits at rate "
        f"{layout.rate[0]}/{layout.rate[1]}, short GI")

    # Play it once through the access-point build, clean, with the MAC never stalling
    rng = np.random.default_rng(800)
    noise_power = 10 ** (-SNR_DB / 10)
    stim = common.Stimulus(WIDTH)
    stim.add(common.channel.noise(rng, LEAD_SAMPLES, noise_power))
    expected = [common.cases.ExpectedMpdu(k, True, False, True, False, f)
                for k, f in enumerate(frames)]
    stim.add_ppdu(ppdu, result, common.channel.awgn(rng, result.samples, SNR_DB), 0, "good",
                  expected, label="A-MPDU")
    stim.add(common.channel.noise(rng, LEAD_SAMPLES, noise_power))
    name = "ap_8mhz_mcs9_511"
    header = [f"throughput {name}: LDPC A-MPDU of {LENGTH_SYMBOLS} symbols at 8 MHz MCS 9, "
              f"short GI, SNR {SNR_DB:g} dB"]
    ctrl = common.CTRL_RX_ENABLE | common.CTRL_LDPC_ENABLE
    lines = stim.write(build / name, header, common.config_writes(WIDTH, ctrl, gain=args.gain))
    cycles = lines * common.CYCLES_PER_SAMPLE[WIDTH]
    say(f"{name}: wrote {lines} sample lines, {cycles} cycles")
    binary = common.build_bench(args.build, "ap", args.reuse_bench)
    if binary is None:
        say("throughput: the bench did not build: FAIL")
        return 1
    plusargs = common.bench_plusargs(args, WIDTH, cycles)
    run = common.simulate(binary, build / name, name, build / "runs", plusargs, args.timeout)
    say(f"  {name}: {'completed' if run.completed else 'DID NOT COMPLETE (' + run.why + ')'} in "
        f"{run.wall:.0f} s, {run.summary or 'no summary line'}")

    # Stalls of the decoder's input, codewords and MPDUs
    ldpc_run = common.parse_ldpc(run)
    counters = ldpc_run.counters
    words = ldpc_run.codewords_of(0)
    good = [frame for frame, flag in run.frames if flag and common.fcs_good(frame)]
    matched = sum(1 for frame in frames if frame in good)
    problems = []
    if not run.completed:
        problems.append(f"not measured ({run.why})")
    if set(counters) != {"ldpc_beats", "ldpc_stalls", "eq_stalls"}:
        problems.append("the stall counters were not read")
    if run.ends.get(0, ("never",))[0] != "good":
        problems.append(f"rx_end {run.ends.get(0, ('never',))[0]}")
    if len(words) != layout.n_cw:
        problems.append(f"{len(words)} of {layout.n_cw} codewords reported")
    if run.errors:
        problems.append("failed checks " + ", ".join(f"{k} {v}" for k, v in run.errors.items()))
    failed_words = sum(1 for word in words if not word[1])
    iterations = [word[2] for word in words]
    say("")
    say(f"codewords: {len(words)} decoded, {failed_words} failed their checks, iterations "
        f"{min(iterations, default=0)} to {max(iterations, default=0)}, "
        f"mean {np.mean(iterations) if iterations else 0:.2f}")
    say(f"LLR beats taken by the LDPC decoder: {counters.get('ldpc_beats')} for "
        f"{layout.n_avbits} LLRs, cycles with a beat held back: {counters.get('ldpc_stalls')}")
    say(f"cycles with an equalized tone held back by the demapper: {counters.get('eq_stalls')}")
    say(f"MPDUs with a good FCS: {matched} of {len(frames)}")
    if 0 in run.byte_latency and 0 in run.ends:
        say(f"last byte {run.byte_latency[0]} cycles and rx_end {run.ends[0][1]} cycles after the "
            f"last sample")
    ok = (not problems and counters.get("ldpc_stalls") == 0 and matched == len(frames)
          and len(good) == len(frames))
    for problem in problems:
        say(f"  {problem}")
    say(f"throughput ap: {counters.get('ldpc_stalls', 'no')} stall cycles of pass 2 at the "
        f"LDPC decoder, {matched} of {len(frames)} MPDUs good: {common.verdict(ok)}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
