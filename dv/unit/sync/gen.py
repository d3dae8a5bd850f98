#!/usr/bin/env python3
"""Write the synchronizer bench's sample streams and expected schedules.

Every case is one sample stream with one or more PPDUs from the reference
model's transmitter, and the stand-in values the bench drives for the
detector, the timing offset, the format and the SIG result. The expected
window of every symbol is computed here from the window formulas of the
interface specification, never from the RTL. The file cases.txt in the build
folder holds, per case:

    case <name> <bw> <base> <strobe jitter> <ppdus> <events> <samples file>
    ppdu <detect at> <stf_end> <coarse> <true cfo> <bound> <sto> <sto delay>
         <stale sto> <format> <format delay> <n_sym> <sgi> <sig delay>
         <windows> <complete>
    win <sym> <data index> <first sample index>
    event <kind> <at sample> <length>

Sample positions count from the start of the stream, and sample indices are
(base + position) mod 2^24. A detection position of -1 puts the detection in
the first cycle after the reset event that comes before it. complete is 1 for
a PPDU that runs its whole schedule, 0 for one that its event stops, and 2 for
one detected after its STF end has left the ring: its event stops it too, and
neither its windows nor its CFO are compared, because the ring no longer holds
its samples.

The reference model has no 1 MHz transmitter yet, so the 1 MHz PPDUs are built
here from the 32-point tone plan: tones -13 to 13 without DC, pilots at +/-7,
and an LTF and SIG and data tones drawn at random with a fixed seed. Which
tones the 1 MHz STF uses is not settled, so both candidates are played: the
tones at multiples of 4, which repeat every 8 samples, and the tones at 2 plus
a multiple of 4, which change sign every 8 samples and repeat every 16.
"""

import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from kdmodel import tx  # noqa: E402

CHAINS = 2
INDEX_MOD = 1 << 24
TURN = 1 << 24
SCALE = 300.0
FULL_SCALE = 2047
RATES = {1: 1e6, 2: 2e6, 4: 4e6, 8: 8e6}
BW_CODE = {1: 4, 2: 0, 4: 1, 8: 2}
SYM = {"LTF1A": 0, "LTF1B": 1, "SIG1": 2, "SIG2": 3, "DLTF": 5, "SIGB": 6, "DATA": 7,
       "LTF1C": 8, "LTF1D": 9, "SIG3": 10, "SIG4": 11, "SIG5": 12, "SIG6": 13}
EVENT = {"flush": 1, "reset": 2, "disable": 3, "flush_cfo": 4, "flush_burst": 5}
LEAD_IN = 240
DETECT_LATENCY = {1: 4, 2: 6, 4: 10, 8: 20}
FORMAT_1M = 2
CHAIN1_GAIN = 0.7 * np.exp(0.9j)

# CFO error bounds in Hz: quantization only without noise, and about four
# standard deviations of the fine estimate (12 pairs on two chains) at 10 dB
BOUND_CLEAN_HZ = 150.0
BOUND_NOISE_HZ = 1000.0
BOUND_TIMING_HZ = 400.0


def hz_to_units(hz, width):
    return int(round(hz / RATES[width] * TURN))


def lengths(width):
    n = 64 * width // 2
    return n, n // 4


def expected_windows(width, fmt, n_sym, sgi, stf_end, sto):
    """First sample of every window, from the formulas of the interface."""
    n, t_cp = lengths(width)
    windows = [("LTF1A", 0, stf_end + 2 * t_cp - t_cp // 2),
               ("LTF1B", 0, stf_end + 2 * t_cp - t_cp // 2 + n)]
    symbols = []
    if width == 1:
        symbols += [("LTF1C", 0), ("LTF1D", 0)]
        symbols += [(f"SIG{number}", 0) for number in range(1, 7)]
    else:
        symbols += [("SIG1", 0), ("SIG2", 0)]
    if fmt == "long":
        symbols += [("DSTF", 0), ("DLTF", 0), ("SIGB", 0)]
    symbols += [("DATA", index) for index in range(n_sym)]
    begin = stf_end + 2 * t_cp + 2 * n
    starts = []
    for sym, index in symbols:
        guard = t_cp // 2 if (sym == "DATA" and index > 0 and sgi) else t_cp
        starts.append(begin)
        if sym != "DSTF":
            windows.append((sym, index, begin + guard - t_cp // 4 + sto))
        begin += guard + n
    return windows, starts


# 1 MHz tone plan
N_1MHZ = 32
GUARD_1MHZ = 8
USED_1MHZ = tuple(k for k in range(-13, 14) if k != 0)
PILOTS_1MHZ = (-7, 7)
STF_1MHZ = {"period8": (-12, -8, -4, 4, 8, 12), "period16": (-10, -6, -2, 2, 6, 10)}


def symbol_1mhz(tones, guard):
    """One 32-point OFDM symbol of unit power, with its guard interval in front."""
    spectrum = np.zeros(N_1MHZ, dtype=complex)
    for k, value in tones.items():
        spectrum[k % N_1MHZ] = value
    body = np.fft.ifft(spectrum) * N_1MHZ / np.sqrt(len(tones))
    return np.concatenate((body[N_1MHZ - guard:], body)) if guard else body


def transmit_1mhz(rng, n_sym, sgi, stf):
    """S1G_1M PPDU: STF, LTF1 of four symbols, six SIG symbols and the data."""
    values = np.sqrt(0.5) * (1 + 1j)
    stf_tones = {k: values * rng.choice([-1, 1]) for k in STF_1MHZ[stf]}
    stf_body = symbol_1mhz(stf_tones, 0)
    parts = [np.tile(stf_body, 5)]
    ltf_body = symbol_1mhz({k: float(rng.choice([-1, 1])) for k in USED_1MHZ}, 0)
    parts.append(np.concatenate((ltf_body[-2 * GUARD_1MHZ:], ltf_body, ltf_body)))
    for _ in range(2):
        parts.append(np.concatenate((ltf_body[-GUARD_1MHZ:], ltf_body)))
    for _ in range(6):
        parts.append(symbol_1mhz({k: float(rng.choice([-1, 1])) for k in USED_1MHZ}, GUARD_1MHZ))
    data_start = sum(len(part) for part in parts)
    starts = []
    for index in range(n_sym):
        guard = GUARD_1MHZ // 2 if (sgi and index > 0) else GUARD_1MHZ
        tones = {k: (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) * np.sqrt(0.5)
                 for k in USED_1MHZ}
        starts.append(sum(len(part) for part in parts))
        parts.append(symbol_1mhz(tones, guard))
    assert data_start == 560
    return np.concatenate(parts), starts


def clean_windows(windows, width, n_sym, sgi, stf_end_true):
    """Check that every 1 MHz window lies inside its own symbol at the true timing."""
    n, t_cp = lengths(width)
    _, starts = expected_windows(width, "short", n_sym, sgi, stf_end_true, 0)
    for sym, _, first in windows[:2]:
        assert stf_end_true <= first <= stf_end_true + 2 * t_cp + n, f"{sym} window outside LTF1"
    for (sym, index, first), begin in zip(windows[2:], starts):
        guard = t_cp // 2 if (sym == "DATA" and index > 0 and sgi) else t_cp
        assert begin <= first <= begin + guard, f"{sym} {index} window outside its symbol"


def coarse_estimate(x, width, stf_start, stf=None):
    """Detector stand-in: lag-L autocorrelation over the last six repetitions.

    At 1 MHz it takes the 128 samples after the first 32 us, and removes half a
    turn from the angle of an STF that changes sign every L samples.
    """
    n, _ = lengths(width)
    lag = n // 4
    first = stf_start + 4 * lag
    last = stf_start + 10 * lag - lag
    if width == 1:
        last = stf_start + 160 - lag
    product = np.sum(np.conj(x[0, first:last]) * x[0, first + lag:last + lag])
    product += np.sum(np.conj(x[1, first:last]) * x[1, first + lag:last + lag])
    if stf == "period16":
        product = -product
    return int(round(np.angle(product) / (2 * np.pi) / lag * TURN))


class Stream:
    """One case: a sample stream with its PPDUs and events."""

    def __init__(self, name, width, base=4096, jitter=0):
        self.name = name
        self.width = width
        self.base = base
        self.jitter = jitter
        self.parts = [np.zeros((CHAINS, LEAD_IN), dtype=complex)]
        self.ppdus = []
        self.events = []

    @property
    def length(self):
        return sum(part.shape[1] for part in self.parts)

    def add_ppdu(self, psdu_bytes=8, fmt="short", sgi=False, cfo_hz=10e3, coarse_bias_hz=0.0,
                 snr_db=None, seed=1, stf_error=0, sto=1, sto_delay=60, stale_sto=0,
                 format_delay=200, sig_delay=260, claimed_n_sym=None, complete=1,
                 detect_at=None, detect_after=None, gain_step=None, gap=160, trailing=None,
                 stf="period16", n_sym_1mhz=None):
        rng = np.random.default_rng(seed)
        if self.width == 1:
            fmt = "1m"
            n_sym_sent = n_sym_1mhz if n_sym_1mhz is not None else -(-(8 * psdu_bytes + 14) // 12)
            samples, symbol_starts = transmit_1mhz(rng, n_sym_sent, sgi, stf)
            result = SimpleNamespace(samples=samples, n_sym=n_sym_sent, symbol_starts=symbol_starts)
        else:
            ppdu = tx.Ppdu(fmt=fmt, width=self.width, mcs=0, sgi=sgi,
                           psdu=bytes(rng.integers(0, 256, psdu_bytes, dtype=np.uint8)))
            result = tx.transmit(ppdu)
        n, t_cp = lengths(self.width)
        start = self.length
        signal = result.samples.copy()

        # Gain loop still moving in the first repetitions
        if gain_step is not None:
            reps, factor = gain_step
            signal[:reps * n // 4] *= factor

        tail = trailing if trailing is not None else 2 * (n + t_cp)
        signal = np.concatenate((signal, np.zeros(tail, dtype=complex)))
        chains = np.vstack((signal, signal * CHAIN1_GAIN))
        rate = RATES[self.width]
        absolute = np.arange(start, start + chains.shape[1])
        chains = chains * np.exp(2j * np.pi * cfo_hz / rate * absolute)
        if snr_db is not None:
            sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))
            chains = chains + sigma * (rng.standard_normal(chains.shape)
                                       + 1j * rng.standard_normal(chains.shape))
        self.parts.append(chains)

        # Timing of the detector stand-in
        stf_end_true = start + (4 if self.width == 1 else 2) * (n + t_cp)
        stf_end = stf_end_true + stf_error
        n_sym = claimed_n_sym if claimed_n_sym is not None else result.n_sym
        windows, starts = expected_windows(self.width, fmt, n_sym, sgi, stf_end, sto)
        if stf_error == 0:
            # The formulas must land on the model's own symbol starts
            data_starts = [begin - start for begin in starts[-n_sym:]][:result.n_sym]
            assert data_starts == list(result.symbol_starts), f"{self.name}: symbol starts"
        if self.width == 1 and sto == -stf_error:
            clean_windows(windows, self.width, n_sym, sgi, stf_end_true)
        self.ppdus.append({
            "start": start,
            "detect_at": detect_at if detect_at is not None
            else stf_end_true + (detect_after or DETECT_LATENCY[self.width]),
            "stf_end": stf_end,
            "cfo_hz": cfo_hz,
            "coarse_bias": hz_to_units(coarse_bias_hz, self.width),
            "stf_start": start,
            "bound": BOUND_NOISE_HZ if snr_db is not None else
            (BOUND_TIMING_HZ if stf_error else BOUND_CLEAN_HZ),
            "sto": sto,
            "sto_delay": sto_delay,
            "stale_sto": stale_sto,
            "format": {"short": 0, "long": 1, "1m": FORMAT_1M}[fmt],
            "stf": stf if self.width == 1 else None,
            "format_delay": format_delay,
            "n_sym": n_sym,
            "sgi": int(sgi),
            "sig_delay": sig_delay,
            "windows": windows,
            "complete": complete,
        })
        self.parts.append(np.zeros((CHAINS, gap), dtype=complex))
        return self.ppdus[-1]

    def add_event(self, kind, at, length):
        self.events.append((EVENT[kind], at, length))

    def write(self, build, handle):
        stream = np.hstack(self.parts)
        scaled = stream * SCALE
        re = np.clip(np.round(scaled.real), -FULL_SCALE - 1, FULL_SCALE).astype(int)
        im = np.clip(np.round(scaled.imag), -FULL_SCALE - 1, FULL_SCALE).astype(int)
        quantized = re + 1j * im
        file_name = f"sync_{self.name}.txt"
        with open(build / file_name, "w") as samples:
            for position in range(stream.shape[1]):
                samples.write(" ".join(f"{re[c, position]} {im[c, position]}" for c in range(CHAINS))
                              + "\n")
        handle.write(f"case {self.name} {BW_CODE[self.width]} {self.base} {self.jitter} "
                     f"{len(self.ppdus)} {len(self.events)} {file_name}\n")
        for ppdu in self.ppdus:
            coarse = coarse_estimate(quantized, self.width, ppdu["stf_start"], ppdu["stf"])
            coarse += ppdu["coarse_bias"]
            true_units = ppdu["cfo_hz"] / RATES[self.width] * TURN
            bound = max(1, hz_to_units(ppdu["bound"], self.width))
            detect_at = ppdu["detect_at"]
            handle.write(
                f"ppdu {detect_at} {(self.base + ppdu['stf_end']) % INDEX_MOD} {coarse} "
                f"{int(round(true_units))} {bound} {ppdu['sto']} {ppdu['sto_delay']} "
                f"{ppdu['stale_sto']} {ppdu['format']} {ppdu['format_delay']} {ppdu['n_sym']} "
                f"{ppdu['sgi']} {ppdu['sig_delay']} {len(ppdu['windows'])} {ppdu['complete']}\n")
            for sym, index, first in ppdu["windows"]:
                handle.write(f"win {SYM[sym]} {index} {(self.base + first) % INDEX_MOD}\n")
        for kind, at, length in self.events:
            handle.write(f"event {kind} {at} {length}\n")
        print(f"gen: {self.name}: {self.width} MHz, {stream.shape[1]} samples, "
              f"{len(self.ppdus)} PPDUs, {len(self.events)} events", flush=True)


def cases():
    out = []

    # Normal operation
    case = Stream("short_2mhz_on_time", 2, base=INDEX_MOD - 500)
    case.add_ppdu(seed=1)
    out.append(case)

    case = Stream("long_2mhz_late_sto", 2, base=100000)
    case.add_ppdu(fmt="long", seed=2, sto=-2, sto_delay=2200, stale_sto=1)
    out.append(case)

    # Frequency offset, coarse part off by a few kHz
    case = Stream("cfo_plus_50k", 2)
    case.add_ppdu(seed=3, cfo_hz=50e3, coarse_bias_hz=-6e3)
    out.append(case)

    case = Stream("cfo_minus_50k", 2)
    case.add_ppdu(seed=4, cfo_hz=-50e3, coarse_bias_hz=6e3)
    out.append(case)

    # Noise: six PPDUs at 10 dB SNR
    case = Stream("noise_10db", 2)
    for seed in range(6):
        case.add_ppdu(seed=20 + seed, cfo_hz=20e3 - 8e3 * seed, snr_db=10.0)
    out.append(case)

    # Gain still settling in the first four repetitions
    case = Stream("gain_settling", 2)
    case.add_ppdu(seed=5, cfo_hz=15e3, gain_step=(4, 1.8 * np.exp(0.6j)))
    out.append(case)

    # Detector timing errors
    case = Stream("stf_end_early", 2)
    case.add_ppdu(seed=6, stf_error=-3)
    out.append(case)

    case = Stream("stf_end_late", 2)
    case.add_ppdu(seed=7, stf_error=3)
    out.append(case)

    # Short GI from the second data symbol
    case = Stream("short_gi", 2)
    case.add_ppdu(seed=8, psdu_bytes=12, sgi=True)
    out.append(case)

    # SIG result after the second data window is due, short GI at 2 and 8 MHz
    case = Stream("late_sig_2mhz", 2)
    case.add_ppdu(seed=17, psdu_bytes=12, sgi=True, sig_delay=9000)
    out.append(case)

    case = Stream("late_sig_8mhz", 8)
    case.add_ppdu(seed=18, psdu_bytes=40, sgi=True, cfo_hz=20e3, sto_delay=200, format_delay=400,
                  sig_delay=2600)
    out.append(case)

    # Wider channels
    case = Stream("width_4mhz", 4)
    case.add_ppdu(seed=9, psdu_bytes=12, cfo_hz=40e3, coarse_bias_hz=5e3, sto_delay=120,
                  format_delay=300, sig_delay=400)
    out.append(case)

    case = Stream("width_8mhz", 8, base=INDEX_MOD - 2000)
    case.add_ppdu(seed=10, psdu_bytes=20, fmt="long", sgi=True, cfo_hz=-45e3, coarse_bias_hz=5e3,
                  sto=-3, sto_delay=200, format_delay=400, sig_delay=500)
    out.append(case)

    case = Stream("strobe_jitter_8mhz", 8, jitter=1)
    case.add_ppdu(seed=11, psdu_bytes=20, cfo_hz=30e3, sto_delay=200, format_delay=400,
                  sig_delay=500)
    out.append(case)

    # Window ends in every lane of a ring word, where the burst meets the last strobe
    for width in (4, 8):
        case = Stream(f"burst_lanes_{width}mhz", width)
        for sto in range(4):
            case.add_ppdu(seed=30 + sto, psdu_bytes=12, sgi=True, cfo_hz=15e3, sto=sto,
                          sto_delay=200, format_delay=400, sig_delay=500)
        out.append(case)

    # Flush in mid-schedule, then a clean PPDU
    case = Stream("flush_mid_schedule", 2)
    first = case.add_ppdu(seed=12, psdu_bytes=12, complete=0)
    case.add_event("flush", first["stf_end"] + 420, 1)
    case.add_ppdu(seed=13)
    out.append(case)

    # Flush six cycles into the CFO angle, units off until the next PPDU, which has another CFO
    case = Stream("flush_mid_cfo", 2)
    first = case.add_ppdu(seed=17, psdu_bytes=12, cfo_hz=30e3, complete=0)
    case.add_event("flush_cfo", first["stf_end"], 6)
    case.add_ppdu(seed=18, cfo_hz=-25e3)
    out.append(case)

    # Flush while derotated samples fill the rotation CORDIC, then a clean PPDU
    case = Stream("flush_mid_burst", 4)
    first = case.add_ppdu(seed=19, psdu_bytes=12, complete=0)
    case.add_event("flush_burst", first["stf_end"] + 300, 1)
    case.add_ppdu(seed=20, cfo_hz=-12e3)
    out.append(case)

    # Reset in mid-burst, the next PPDU detected in the first cycle after it
    case = Stream("reset_mid_burst", 2)
    case.add_ppdu(seed=14, psdu_bytes=8, claimed_n_sym=20, complete=0, gap=0, trailing=0)
    second = case.add_ppdu(seed=15, detect_at=-1)
    case.add_event("reset", second["stf_end"] + 4, 3)
    out.append(case)

    # Detections that come late. The first STF end has left the 1,024-sample ring when it is
    # reported, so its windows cannot be read. The controller ends such a PPDU at the LTF1 check,
    # which a flush after LTF1B stands in for. The second comes late too, with its CFO pairs and
    # windows still in the ring.
    case = Stream("late_detection", 2)
    first = case.add_ppdu(seed=62, complete=2, sto_delay=3000, detect_after=1100, gap=1300)
    case.add_event("flush", first["detect_at"] + 60, 1)
    case.add_ppdu(seed=63, cfo_hz=-15e3, detect_after=860, gap=1000)
    out.append(case)

    # Enable low while a ring read is in flight
    case = Stream("enable_low", 2)
    first = case.add_ppdu(seed=16, psdu_bytes=12)
    case.add_event("disable", first["stf_end"] + 250, 300)
    out.append(case)

    # 1 MHz: the timing offset comes after LTF1B and moves the windows from LTF1C on
    timing = dict(sto_delay=1100, format_delay=300, sig_delay=400)
    case = Stream("short_1mhz_on_time", 1, base=INDEX_MOD - 300)
    case.add_ppdu(seed=40, sto=1, **timing)
    out.append(case)

    case = Stream("stf_period8_1mhz", 1)
    case.add_ppdu(seed=41, stf="period8", cfo_hz=-20e3, sto=-1, **timing)
    out.append(case)

    case = Stream("cfo_plus_45k_1mhz", 1)
    case.add_ppdu(seed=42, cfo_hz=45e3, coarse_bias_hz=-6e3, **timing)
    out.append(case)

    case = Stream("cfo_minus_45k_1mhz", 1)
    case.add_ppdu(seed=43, stf="period8", cfo_hz=-45e3, coarse_bias_hz=6e3, **timing)
    out.append(case)

    case = Stream("noise_10db_1mhz", 1)
    for seed in range(4):
        case.add_ppdu(seed=44 + seed, stf=("period16", "period8")[seed % 2],
                      cfo_hz=20e3 - 12e3 * seed, coarse_bias_hz=4e3, snr_db=10.0, **timing)
    out.append(case)

    case = Stream("gain_settling_1mhz", 1)
    case.add_ppdu(seed=48, cfo_hz=15e3, coarse_bias_hz=10e3, gain_step=(4, 1.8 * np.exp(0.6j)),
                  **timing)
    out.append(case)

    # Coarse timing 1.5 T_cp early and 4 samples late, with the offset that undoes it
    case = Stream("stf_end_early_1mhz", 1)
    case.add_ppdu(seed=49, stf_error=-12, sto=12, cfo_hz=8e3, coarse_bias_hz=-10e3, **timing)
    out.append(case)

    case = Stream("stf_end_late_1mhz", 1)
    case.add_ppdu(seed=50, stf_error=4, sto=-4, cfo_hz=-8e3, **timing)
    out.append(case)

    # Offset after the LTF1C window is due, preceded by one with the previous PPDU's tag
    case = Stream("late_sto_1mhz", 1)
    case.add_ppdu(seed=51, sto=-2, sto_delay=3000, stale_sto=1, format_delay=300, sig_delay=400)
    out.append(case)

    # Short GI from the second data symbol, the SIG result in time and after data 1 is due
    case = Stream("short_gi_1mhz", 1)
    case.add_ppdu(seed=52, psdu_bytes=12, sgi=True, **timing)
    out.append(case)

    case = Stream("late_sig_1mhz", 1)
    case.add_ppdu(seed=53, psdu_bytes=12, sgi=True, sto_delay=1100, format_delay=300,
                  sig_delay=3000)
    out.append(case)

    case = Stream("burst_lanes_1mhz", 1)
    for sto in range(4):
        case.add_ppdu(seed=54 + sto, psdu_bytes=6, sgi=True, cfo_hz=15e3, sto=sto, **timing)
    out.append(case)

    case = Stream("strobe_jitter_1mhz", 1, jitter=1)
    case.add_ppdu(seed=58, psdu_bytes=8, cfo_hz=30e3, **timing)
    out.append(case)

    case = Stream("flush_mid_schedule_1mhz", 1)
    first = case.add_ppdu(seed=59, psdu_bytes=12, complete=0, **timing)
    case.add_event("flush", first["stf_end"] + 200, 1)
    case.add_ppdu(seed=60, cfo_hz=-5e3, **timing)
    out.append(case)

    # The longest 1 MHz PPDU: 511 bytes at MCS 10 take 684 data symbols
    case = Stream("longest_1mhz", 1, base=INDEX_MOD - 20000)
    case.add_ppdu(seed=61, n_sym_1mhz=684, cfo_hz=5e3, sto=2, **timing)
    out.append(case)
    return out


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    with open(build / "cases.txt", "w") as handle:
        for case in cases():
            case.write(build, handle)
        handle.write("end\n")


if __name__ == "__main__":
    main()
