#!/usr/bin/env python3
"""Write the detector bench's sample files into the build folder."""

import sys
from pathlib import Path

import numpy as np

FULL_SCALE = 2047
# Width codes of the CHAN register: 0 to 2 are 2, 4 and 8 MHz, 4 is 1 MHz
RATES = {0: 2e6, 1: 4e6, 2: 8e6, 4: 1e6}
LAGS = {0: 16, 1: 32, 2: 64, 4: 8}
FFT_SIZES = {0: 64, 1: 128, 2: 256, 4: 32}
USED_TONES = {0: 26, 1: 52, 2: 104, 4: 13}
STF_PERIODS = {0: 10, 1: 10, 2: 10, 4: 20}
WIDTH_NAMES = {0: "2mhz", 1: "4mhz", 2: "8mhz", 4: "1mhz"}
# Blocks of the detector's power history: one period, two at 1 MHz
BLOCKS = {0: 16, 1: 32, 2: 64, 4: 16}
CYCLES_PER_SAMPLE = {0: 16, 1: 8, 2: 4, 4: 32}
# The RF front end applies a new gain index 32 cycles after it is set
RF_DELAY_CYCLES = 32
# A pilot tone of each width, in cycles per sample
PILOT_TONES = {0: 7 / 64, 1: 11 / 128, 2: 11 / 256, 4: 7 / 32}

# Short training tones of the 20 MHz legacy preamble, subcarriers -26..26
LEGACY_STF = np.zeros(53, dtype=complex)
for offset, sign in zip(range(-24, 25, 4), [1, -1, 1, -1, -1, 1, 0, -1, -1, 1, 1, 1, 1]):
    LEGACY_STF[offset + 26] = sign * (1 + 1j)


# The 1 MHz STF as the model reads it: tones -12, -8, -4, 4, 8 and 12, periodic at 8 samples.
# The second set puts the same values on tones -10, -6, -2, 2, 6 and 10, which makes the STF
# change sign every 8 samples, the other reading that public sources leave open.
STF_1MHZ_TONES = {-12: 1 + 1j, -8: -1 - 1j, -4: 1 + 1j, 4: -1 - 1j, 8: -1 - 1j, 12: 1 + 1j}
STF_1MHZ_ANTIPERIODIC_TONES = {k - 2 * (1 if k > 0 else -1): v for k, v in STF_1MHZ_TONES.items()}


def stf_1mhz(antiperiodic):
    """The 160-sample 1 MHz STF, without its MCS 10 boost."""
    spectrum = np.zeros(32, dtype=complex)
    for tone, value in (STF_1MHZ_ANTIPERIODIC_TONES if antiperiodic else STF_1MHZ_TONES).items():
        spectrum[tone % 32] = value
    symbol = np.fft.ifft(spectrum)
    return np.tile(symbol, 5)


def stf_field(bw, antiperiodic=False):
    """The whole STF at the width's rate, scaled to unit power."""
    if bw == 4:
        return unit_power(stf_1mhz(antiperiodic))
    return np.tile(unit_power(stf_period(bw)), STF_PERIODS[bw])


def stf_period(bw):
    """One T_u/4 period of the short training field at the width's rate."""
    n_fft = 64 << bw
    spectrum = np.zeros(n_fft, dtype=complex)
    copies = 1 << bw
    for copy in range(copies):
        shift = (copy - (copies - 1) / 2) * 64
        rotation = 1 if copy % 2 == 0 else 1j
        for index, value in enumerate(LEGACY_STF):
            if value != 0:
                spectrum[int(index - 26 + shift) % n_fft] = value * rotation
    symbol = np.fft.ifft(spectrum)
    return symbol[: n_fft // 4]


def ofdm_noise_like(rng, bw, n_symbols):
    """Random QPSK OFDM symbols with a quarter guard, as payload filler."""
    n_fft = FFT_SIZES[bw]
    used = USED_TONES[bw]
    out = []
    for _ in range(n_symbols):
        spectrum = np.zeros(n_fft, dtype=complex)
        tones = rng.choice([1, -1], size=(2 * used, 2)) @ np.array([1, 1j])
        spectrum[1 : used + 1] = tones[:used]
        spectrum[-used:] = tones[used:]
        body = np.fft.ifft(spectrum)
        out.append(np.concatenate([body[-n_fft // 4 :], body]))
    return np.concatenate(out)


def unit_power(signal):
    return signal / np.sqrt(np.mean(np.abs(signal) ** 2))


def complex_noise(rng, n, chains):
    return (rng.standard_normal((chains, n)) + 1j * rng.standard_normal((chains, n))) / np.sqrt(2)


def quantize(samples):
    re = np.clip(np.round(samples.real), -2048, 2047).astype(int)
    im = np.clip(np.round(samples.imag), -2048, 2047).astype(int)
    return re, im


def write_case(path, bw, chains, samples, expect, rise_db=3, gains=None):
    """Write a case; gains, when given, holds the lowest and highest index of every sample."""
    re, im = quantize(samples)
    with open(path, "w") as handle:
        handle.write(
            f"{bw} {samples.shape[1]} {expect['detections']} {expect['stf_end']} "
            f"{expect['cfo']} {expect['enable_at']} {rise_db} "
            f"{expect.get('reset_at', -1)} {expect.get('flush_at', -1)} "
            f"{expect.get('second_stf_end', -1)} {expect.get('off_at', -1)} "
            f"{expect.get('on_at', -1)} {expect.get('angle_restart', 0)} "
            f"{expect.get('antiperiodic', 0)} {0 if gains is None else 1}\n"
        )
        for n in range(samples.shape[1]):
            line = " ".join(f"{re[c, n]} {im[c, n]}" for c in range(chains))
            if gains is not None:
                line += " " + " ".join(f"{gains[c, n, 0]} {gains[c, n, 1]}" for c in range(chains))
            handle.write(line + "\n")


def burst_case(rng, bw, chains, cfo_hz, snr_db, level_dbfs, dstf, lead, antiperiodic=False,
               boost_db=0):
    """Noise, an STF and OFDM filler; with dstf, periods of the STF follow four symbols later.

    The SNR is that of the fields after the STF, and boost_db raises the STF above them, as the
    MCS 10 STF at 1 MHz is raised by 3 dB.
    """
    lag = LAGS[bw]
    rate = RATES[bw]
    stf = stf_field(bw, antiperiodic) * 10 ** (boost_db / 20)
    period = stf[:lag]
    parts = [stf, unit_power(ofdm_noise_like(rng, bw, 4))]
    if dstf:
        parts += [np.tile(period, dstf), unit_power(ofdm_noise_like(rng, bw, 6))]
    else:
        parts += [unit_power(ofdm_noise_like(rng, bw, 2))]
    burst = np.concatenate(parts)
    tail = 6 * lag * 5
    n = lead + burst.size + tail
    amplitude = FULL_SCALE * 10 ** (level_dbfs / 20)
    noise_amplitude = amplitude * 10 ** (-snr_db / 20)
    samples = noise_amplitude * complex_noise(rng, n, chains)
    time = np.arange(n)
    rotation = np.exp(2j * np.pi * cfo_hz * time / rate)
    for chain in range(chains):
        phase = np.exp(2j * np.pi * rng.random())
        gain = 1.0 if chain == 0 else 0.7
        signal = np.zeros(n, dtype=complex)
        signal[lead : lead + burst.size] = burst * amplitude * gain * phase
        samples[chain] += signal * rotation
    expect = {
        "detections": 1,
        "stf_end": lead + stf.size,
        "cfo": int(round(cfo_hz / rate * 2**24)),
        "enable_at": -1,
        "antiperiodic": int(antiperiodic),
    }
    if dstf:
        # Come back to listen two symbols after the STF, ahead of the D-STF
        expect["enable_at"] = lead + 20 * lag
    return samples, expect


def gain_schedule(n, chains, base, changes):
    """Index set by the gain loop for every sample; changes holds (sample, chain or None, step)."""
    index = np.full((chains, n), base, dtype=int)
    for sample, chain, step in changes:
        for c in range(chains) if chain is None else [chain]:
            index[c, sample:] += step
    return index


def through_front_end(antenna, index, bw):
    """ADC samples of the antenna signal, and the index range of each sample as the loop reports it.

    The ADC sees a new index RF_DELAY_CYCLES after it is set. The loop reports the old and the new
    index as the range of the L/4 samples that follow a change, then the new one alone.
    """
    delay = max(1, RF_DELAY_CYCLES // CYCLES_PER_SAMPLE[bw])
    settle = LAGS[bw] // 4
    applied = np.concatenate([np.repeat(index[:, :1], delay, axis=1), index[:, :-delay]], axis=1)
    samples = antenna * 10 ** ((applied - 64) / 20)
    padded = np.concatenate([np.repeat(index[:, :1], settle, axis=1), index], axis=1)
    windows = np.lib.stride_tricks.sliding_window_view(padded, settle + 1, axis=1)
    gains = np.stack([windows.min(axis=2), windows.max(axis=2)], axis=2)
    return samples, gains


def tone_and_noise(rng, bw, chains, n, noise_db, tone_db):
    """Antenna noise and a tone on a pilot tone, in dB relative to 1 LSB squared at index 64."""
    antenna = 10 ** (noise_db / 20) * complex_noise(rng, n, chains)
    for chain in range(chains):
        antenna[chain] += 10 ** (tone_db / 20) * np.exp(
            2j * np.pi * (PILOT_TONES[bw] * np.arange(n) + rng.random()))
    return antenna


def no_detection():
    return {"detections": 0, "stf_end": 0, "cfo": 0, "enable_at": -1}


def decay_tone_case(rng, bw, chains):
    """A tone 3 dB over the noise while the loop's index steps by 1 to 6 dB in listen.

    The power at the antenna never rises, so nothing may be detected. Each step up raises the
    power at the ADC by its size for the 13 blocks in which the early blocks still hold samples
    at the old index.
    """
    block = BLOCKS[bw]
    n = 170 * block
    antenna = tone_and_noise(rng, bw, chains, n, 12, 15)
    steps = [(30, None, 2), (50, 0, 3), (70, None, 1), (90, None, 6), (100, 0, -1), (110, None, 4),
             (130, None, 5), (131, 1, 3)]
    changes = [(at * block + int(rng.integers(block)), chain, step) for at, chain, step in steps]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 76, changes), bw)
    return samples, no_detection(), gains


def gain_start_last_case(rng, bw, chains):
    """The loop's start under a tone, its last step 5 dB up and later than the usual bound.

    The start's first steps fall in the blocks that the detector skips after the start. The last
    one comes at block 11, as when a freeze holds the start, and reads as a power rise at the ADC.
    """
    block = BLOCKS[bw]
    lag = LAGS[bw]
    n = 70 * block
    antenna = tone_and_noise(rng, bw, chains, n, 12, 15)
    first = 16 + lag // 2
    second = first + lag // 4 + lag // 2
    eighth = second + lag // 4 + 6 * (lag // 2)
    last = 11 * block + int(rng.integers(block))
    changes = [(first, None, 17), (first, 1, 1), (second, None, -1), (eighth, None, 1),
               (last, 0, 5), (last, 1, 4)]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, changes), bw)
    return samples, no_detection(), gains


def listen_end_case(rng, bw, chains):
    """A signal heard in listen, attacked by 6 dB, and the loop's return two blocks after its end.

    The signal has random phases at a constant power 30 dB over the tone, so its first sample
    already fails the correlation test and its onset is not reported. The loop returns by 4 and
    2 dB. The tone lies 15 dB over the noise, so that the case holds a rise margin of 1 dB, and
    the samples at the lower index in the early blocks read as a rise of up to 3 dB at the ADC.
    """
    block = BLOCKS[bw]
    lag = LAGS[bw]
    n = 90 * block
    antenna = tone_and_noise(rng, bw, chains, n, 12, 27)
    start = 30 * block + int(rng.integers(block))
    length = 25 * block + int(rng.integers(block))
    for chain in range(chains):
        antenna[chain, start:start + length] += 10 ** (57 / 20) * np.exp(
            2j * np.pi * rng.random(length))
    back = start + length + 2 * block
    changes = [(start + lag // 2, None, -6), (back, None, 4), (back + 3 * lag // 4, None, 2)]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 70, changes), bw)
    return samples, no_detection(), gains


def stf_attack_changes(lead, lag):
    """The gain loop's attack on an STF that starts at lead: both chains step down half a period
    in, and two common steps follow."""
    first = lead + lag // 2
    return [(first, 0, -14), (first, 1, -11), (first + 3 * lag // 4, None, -6),
            (first + 3 * lag // 2, None, 4)]


def stf_gain_case(rng, bw, chains, snr_db, changes_before, attack):
    """Noise, index steps before an STF, and with attack the steps of the loop inside the STF.

    changes_before holds (samples before the STF, step). An attacked STF lies 33 dB over the
    noise and clips at the listen index. The loop turns it down by 14 dB after its first window
    and by 6 dB more after the next, and up by 4 dB after the third.
    """
    lag = LAGS[bw]
    rate = RATES[bw]
    block = BLOCKS[bw]
    lead = 50 * block + int(rng.integers(block))
    stf = stf_field(bw)
    burst = np.concatenate([stf, unit_power(ofdm_noise_like(rng, bw, 2))])
    n = lead + burst.size + 20 * block
    antenna = 10 ** (12 / 20) * complex_noise(rng, n, chains)
    cfo_hz = 10e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / rate)
    for chain in range(chains):
        level = 10 ** ((12 + snr_db - 3 * chain) / 20)
        signal = np.zeros(n, dtype=complex)
        signal[lead:lead + burst.size] = burst * level * np.exp(2j * np.pi * rng.random())
        antenna[chain] += signal * rotation
    changes = [(lead - before, None, step) for before, step in changes_before]
    if attack:
        changes += stf_attack_changes(lead, lag)
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 81, changes), bw)
    expect = {
        "detections": 1,
        "stf_end": lead + stf.size,
        "cfo": int(round(cfo_hz / rate * 2**24)),
        "enable_at": -1,
    }
    return samples, expect, gains


def tail_stf_case(rng, bw, chains, gap_us, tone):
    """A strong signal at a low index, the loop's return and listen steps, then an STF.

    The signal lies 40 dB over the noise at 16 dB below the listen index. At its end the loop
    returns to the listen index in one step, its first window steps 5 dB down, and two steps of
    +2 dB follow in listen, the second 146 us after the end, as the loop settled under a tone
    in the top-level tone cases at 1 MHz. The STF starts gap_us after the end and is attacked
    as in stf_gain_case, so the steps form four runs within the reach of the history.
    """
    lag = LAGS[bw]
    rate = RATES[bw]
    block = BLOCKS[bw]
    listen = 81
    start = 24 * block + int(rng.integers(block))
    end = start + 40 * block + int(rng.integers(block))
    lead = end + int(round(gap_us * 1e-6 * rate))
    stf = stf_field(bw)
    burst = np.concatenate([stf, unit_power(ofdm_noise_like(rng, bw, 2))])
    n = lead + burst.size + 20 * block
    if tone:
        antenna = tone_and_noise(rng, bw, chains, n, 12, 21)
    else:
        antenna = 10 ** (12 / 20) * complex_noise(rng, n, chains)
    filler = unit_power(ofdm_noise_like(rng, bw, (end - start) // (FFT_SIZES[bw] * 5 // 4) + 1))
    cfo_hz = 10e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / rate)
    for chain in range(chains):
        level = 10 ** ((52 - 3 * chain) / 20)
        signal = np.zeros(n, dtype=complex)
        signal[start:end] = filler[:end - start] * level * np.exp(2j * np.pi * rng.random())
        signal[lead:lead + burst.size] = burst * level * np.exp(2j * np.pi * rng.random())
        antenna[chain] += signal * rotation
    window = lag // 4 + lag // 2
    microsecond = int(rate // 1e6)
    changes = [(start + lag // 2, None, -16), (end, None, 16), (end + window, 0, -5),
               (end + 24 * microsecond, 0, 2), (end + 146 * microsecond, 0, 2)]
    changes += stf_attack_changes(lead, lag)
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, listen, changes), bw)
    expect = {
        "detections": 1,
        "stf_end": lead + stf.size,
        "cfo": int(round(cfo_hz / rate * 2**24)),
        "enable_at": -1,
    }
    return samples, expect, gains


def start_bound_case(rng, bw, chains):
    """The loop's start, its last step at the first bound, and an STF 4 dB over the noise from
    the second bound (doc/agc.rst, Start), which must be detected."""
    lag = LAGS[bw]
    block = BLOCKS[bw]
    rate = RATES[bw]
    first_bound = {4: 76, 0: 136, 1: 264, 2: 528}[bw]
    lead = {4: 140, 0: 200, 1: 400, 2: 800}[bw]
    stf = stf_field(bw)
    burst = np.concatenate([stf, unit_power(ofdm_noise_like(rng, bw, 2))])
    n = lead + burst.size + 20 * block
    antenna = 10 ** (12 / 20) * complex_noise(rng, n, chains)
    cfo_hz = -20e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / rate)
    for chain in range(chains):
        signal = np.zeros(n, dtype=complex)
        signal[lead:lead + burst.size] = 10 ** (16 / 20) * burst * np.exp(2j * np.pi * rng.random())
        antenna[chain] += signal * rotation
    start = 16 + lag // 2
    changes = [(start, None, 17), (start + 3 * lag // 4, None, -1),
               (first_bound - lag // 4, 0, 2), (first_bound - lag // 4, 1, -2)]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, changes), bw)
    expect = {
        "detections": 1,
        "stf_end": lead + stf.size,
        "cfo": int(round(cfo_hz / rate * 2**24)),
        "enable_at": -1,
    }
    return samples, expect, gains


def stf_burst(rng, bw):
    """An STF and two OFDM-like symbols after it."""
    stf = stf_field(bw)
    return stf, np.concatenate([stf, unit_power(ofdm_noise_like(rng, bw, 2))])


def stf_expect(lead, stf, bw, cfo_hz):
    return {
        "detections": 1,
        "stf_end": lead + stf.size,
        "cfo": int(round(cfo_hz / RATES[bw] * 2**24)),
        "enable_at": -1,
    }


def add_signal(rng, antenna, start, signal, level_db, rotation):
    """Add a signal at level_db on chain 0 and 3 dB lower on chain 1, each with a random phase."""
    for chain in range(antenna.shape[0]):
        level = 10 ** ((level_db - 3 * chain) / 20)
        part = signal * level * np.exp(2j * np.pi * rng.random())
        antenna[chain, start:start + signal.size] += part * rotation[start:start + signal.size]


def ppdu_filler(rng, bw, length):
    symbol = FFT_SIZES[bw] * 5 // 4
    return unit_power(ofdm_noise_like(rng, bw, length // symbol + 1))[:length]


def return_case(rng, bw, chains, end_in_block, return_delay, gap, ppdu_db, stf_db, cfo_hz):
    """Noise at 12 dB, a PPDU at ppdu_db that the loop attacks from the listen index 83 to 64,
    the loop's return in one step return_delay samples after its end, and an STF at stf_db gap
    samples after the end. The PPDU ends end_in_block samples into a block."""
    lag = LAGS[bw]
    block = BLOCKS[bw]
    listen = 83
    start = 24 * block + int(rng.integers(block))
    end = (start // block + 40) * block + end_in_block
    lead = end + gap
    stf, burst = stf_burst(rng, bw)
    n = lead + burst.size + 20 * block
    antenna = 10 ** (12 / 20) * complex_noise(rng, n, chains)
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / RATES[bw])
    add_signal(rng, antenna, start, ppdu_filler(rng, bw, end - start), ppdu_db, rotation)
    add_signal(rng, antenna, lead, burst, stf_db, rotation)
    changes = [(start + lag // 2, None, 64 - listen), (end + return_delay, None, listen - 64)]
    changes += stf_attack_changes(lead, lag)
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, listen, changes), bw)
    return samples, stf_expect(lead, stf, bw, cfo_hz), gains


def return_stf_case(rng, bw, chains):
    """A PPDU at 55 dB, its return at its end, and an STF at 45 dB four blocks later (32 us,
    64 us at 1 MHz). The PPDU ends 1/8 block before a block boundary, so the samples that the
    return leaves uncertain lie at the oldest edge of the early blocks at the end of the STF."""
    block = BLOCKS[bw]
    return return_case(rng, bw, chains, block - block // 8, 0, 4 * block, 55, 45, 10e3)


def return_edge_case(rng, bw, chains):
    """A PPDU at 51 dB, its return set one block after its end, and an STF at 40 dB that starts
    4 blocks and one sample after the end. The PPDU ends at 45/64 of a block, so that the oldest
    early block at the end of the STF holds only a few samples at the listen index and the other
    two hold it throughout."""
    block = BLOCKS[bw]
    return return_case(rng, bw, chains, 45 * block // 64, block, 4 * block + 1, 51, 40, -10e3)


def backoff_edge_case(rng, chains):
    """2 MHz, noise at 12 dB at index 75, the loop's back-off of 1 dB set 4 samples before an STF
    1.5 dB over the noise that starts at sample 2 of its block.

    The samples that the back-off leaves uncertain lie in the oldest block that the window of
    the STF's last sample does not reach."""
    bw = 0
    block = BLOCKS[bw]
    lead = 50 * block + 2
    stf, burst = stf_burst(rng, bw)
    n = lead + burst.size + 20 * block
    antenna = 10 ** (12 / 20) * complex_noise(rng, n, chains)
    cfo_hz = 5e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / RATES[bw])
    for chain in range(chains):
        part = burst * 10 ** (13.5 / 20) * np.exp(2j * np.pi * rng.random())
        antenna[chain, lead:lead + burst.size] += part * rotation[lead:lead + burst.size]
    changes = [(lead - 4, None, -1)]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 75, changes), bw)
    return samples, stf_expect(lead, stf, bw, cfo_hz), gains


def start_climb_case(rng, bw, chains, tone):
    """Noise at 20 dB from reset, the loop's start, a fall of the noise to 12 dB 160 us after the
    start begins, the loop's climb of 2 to 3 dB per window and one more step of 2 dB on a dip
    at the start of the third block after the climb, then an STF at 45 dB within L/4 of that
    step, or with tone a tone at 15 dB throughout and no STF.

    The STF starts about 40 us after the fall at 2, 4 and 8 MHz and about 80 us after it at
    1 MHz, whose blocks are twice as long. Its early blocks then reach back to the climb.
    """
    lag = LAGS[bw]
    block = BLOCKS[bw]
    rate = RATES[bw]
    window = lag // 4 + lag // 2
    fall = int(round(160e-6 * rate))
    dip = ((fall + 3 * window) // block + 3) * block
    lead = dip + 1 + int(rng.integers(lag // 4))
    stf, burst = stf_burst(rng, bw)
    n = (fall + 60 * block) if tone else (lead + burst.size + 20 * block)
    antenna = complex_noise(rng, n, chains)
    antenna[:, :fall] *= 10 ** (20 / 20)
    antenna[:, fall:] *= 10 ** (12 / 20)
    cfo_hz = -15e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / rate)
    if tone:
        for chain in range(chains):
            antenna[chain] += 10 ** (15 / 20) * np.exp(
                2j * np.pi * (PILOT_TONES[bw] * np.arange(n) + rng.random()))
    else:
        add_signal(rng, antenna, lead, burst, 45, rotation)
    first = 16 + lag // 2
    changes = [(first, 0, 11), (first, 1, 12), (first + window, 0, 1), (first + window, 1, -1),
               (first + 3 * window, None, 1), (first + 7 * window, 0, -1),
               (first + 7 * window, 1, 1)]
    changes += [(fall + window, 0, 3), (fall + window, 1, 2), (fall + 2 * window, 0, 3),
                (fall + 3 * window, 0, 2), (dip, 0, 2)]
    if not tone:
        changes += stf_attack_changes(lead, lag)
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, changes), bw)
    if tone:
        return samples, no_detection(), gains
    return samples, stf_expect(lead, stf, bw, cfo_hz), gains


def backoff_stf_case(rng, bw, chains):
    """Noise at 25 dB at the listen index 75, the loop's back-off of 1 dB two blocks before an STF
    at 55 dB, and the loop's attack of 19 dB on that STF."""
    lag = LAGS[bw]
    block = BLOCKS[bw]
    lead = 50 * block + int(rng.integers(block))
    stf, burst = stf_burst(rng, bw)
    n = lead + burst.size + 20 * block
    antenna = 10 ** (25 / 20) * complex_noise(rng, n, chains)
    cfo_hz = 8e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / RATES[bw])
    add_signal(rng, antenna, lead, burst, 55, rotation)
    attack = lead + lag // 2
    changes = [(lead - 2 * block + lag // 4, None, -1), (attack, 0, -19), (attack, 1, -16),
               (attack + 3 * lag // 4, None, -1), (attack + 3 * lag // 2, None, 1)]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 75, changes), bw)
    return samples, stf_expect(lead, stf, bw, cfo_hz), gains


def chain_return_case(rng, bw, chains):
    """A PPDU at 55 dB attacked from 83 to 61 on both chains. At its end chain 0 returns in one
    step and chain 1 climbs by 3 dB per window, and an STF at 45 dB starts 62 us after the end."""
    lag = LAGS[bw]
    block = BLOCKS[bw]
    rate = RATES[bw]
    window = lag // 4 + lag // 2
    listen = 83
    start = 24 * block + int(rng.integers(block))
    end = start + 40 * block + int(rng.integers(block))
    lead = end + int(round(62e-6 * rate))
    stf, burst = stf_burst(rng, bw)
    n = lead + burst.size + 20 * block
    antenna = 10 ** (12 / 20) * complex_noise(rng, n, chains)
    cfo_hz = 20e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / rate)
    add_signal(rng, antenna, start, ppdu_filler(rng, bw, end - start), 55, rotation)
    add_signal(rng, antenna, lead, burst, 45, rotation)
    changes = [(start + lag // 2, None, 61 - listen), (end, 0, listen - 61)]
    if chains > 1:
        changes += [(end + (k + 1) * window, 1, 3) for k in range(7)]
        changes += [(end + 8 * window, 1, 1)]
    changes += stf_attack_changes(lead, lag)
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, listen, changes), bw)
    return samples, stf_expect(lead, stf, bw, cfo_hz), gains


def tone_step_edge_case(rng, bw, chains):
    """A tone at 15 dB and steps of +19, -19 and +19 dB at 7/8, 1/8 and 1/2 of a block, so that
    the blocks that hold them carry few samples at one of the two indices."""
    block = BLOCKS[bw]
    n = 130 * block
    antenna = tone_and_noise(rng, bw, chains, n, 12, 15)
    changes = [(30 * block + block - block // 8, None, 19), (60 * block + block // 8, None, -19),
               (90 * block + block // 2, None, 19)]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, changes), bw)
    return samples, no_detection(), gains


def tone_chain_step_case(rng, bw, chains):
    """A tone at 15 dB on chain 0 only, and a step of +20 dB on that chain alone."""
    block = BLOCKS[bw]
    n = 90 * block
    antenna = 10 ** (12 / 20) * complex_noise(rng, n, chains)
    antenna[0] += 10 ** (15 / 20) * np.exp(2j * np.pi * (PILOT_TONES[bw] * np.arange(n)
                                                         + rng.random()))
    changes = [(40 * block + int(rng.integers(block)), 0, 20)]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, changes), bw)
    return samples, no_detection(), gains


def floor_case(rng, bw, chains, kind):
    """Noise at 0 dB and steps down that leave the ADC at zero, with kind one of:

    manual    both chains stepped by 40 to 55 dB, as a write of the manual index does, and an
              STF 15 dB over one LSB at the ADC 30 blocks later, which must be the only detection
    attack    steps of -24 and -21 dB on the two chains, -10 and -4 dB in the next windows, and
              a back-off of 1 dB six blocks later
    one_chain chain 0 alone stepped by 40 to 55 dB
    chains    chain 0 stepped by 40 to 55 dB and chain 1 by its own draw two blocks later
    stf       both chains stepped by 40 to 55 dB and an STF at 15 dB over one LSB at the ADC
              three to four blocks later, so that no window of zeros comes before it
    quiet_stf both chains stepped by 40 to 55 dB and an STF at -3 dB at the ADC 12 to 13 blocks
              later, which must be detected

    Until the early blocks reach the step they hold noise at the old index, which the gain change
    refers to far below one LSB.
    """
    lag = LAGS[bw]
    block = BLOCKS[bw]
    window = lag // 4 + lag // 2
    step_at = 40 * block + int(rng.integers(block))
    drop = int(rng.integers(40, 56))
    if kind == "manual":
        lead = step_at + 30 * block + int(rng.integers(block))
    elif kind == "stf":
        lead = step_at + 3 * block + int(rng.integers(block))
    elif kind == "quiet_stf":
        lead = step_at + 12 * block + int(rng.integers(block))
    else:
        lead = None
    stf, burst = stf_burst(rng, bw)
    n = (lead + burst.size + 20 * block) if lead is not None else (step_at + 40 * block)
    antenna = complex_noise(rng, n, chains)
    cfo_hz = -12e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / RATES[bw])
    if lead is not None:
        add_signal(rng, antenna, lead, burst, drop + (-3 if kind == "quiet_stf" else 15), rotation)
    if kind == "attack":
        changes = [(step_at, 0, -24), (step_at, 1, -21), (step_at + window, None, -10),
                   (step_at + 2 * window, None, -4), (step_at + 6 * block, None, -1)]
    elif kind == "one_chain":
        changes = [(step_at, 0, -drop)]
    elif kind == "chains":
        changes = [(step_at, 0, -drop), (step_at + 2 * block, 1, -int(rng.integers(40, 56)))]
    else:
        changes = [(step_at, None, -drop)]
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, changes), bw)
    if lead is None:
        return samples, no_detection(), gains
    return samples, stf_expect(lead, stf, bw, cfo_hz), gains


def floor_rise_case(rng, bw, chains, tone):
    """A step up of 20 dB on both chains from an ADC that gives zeros, or nearly so.

    With tone, a tone at -10 dB and noise at -30 dB, so that no component reaches half an LSB
    before the step. Without it, noise at -12 dB, which gives a code other than zero in about one
    sample of a hundred. The power at the antenna never rises, so nothing may be detected.
    """
    block = BLOCKS[bw]
    step_at = 40 * block + int(rng.integers(block))
    n = step_at + 40 * block
    if tone:
        antenna = tone_and_noise(rng, bw, chains, n, -30, -10)
    else:
        antenna = 10 ** (-12 / 20) * complex_noise(rng, n, chains)
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, [(step_at, None, 20)]),
                                       bw)
    return samples, no_detection(), gains


def sparse_noise_case(rng, n, chains):
    """2 MHz noise at -10.5 dB at the ADC, which leaves most codes at zero, and no step."""
    antenna = 10 ** (-10.5 / 20) * complex_noise(rng, n, chains)
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, []), 0)
    return samples, no_detection(), gains


def sparse_pattern_case(bw, chains):
    """ADC codes of zero but for sparse patterns 40 blocks apart, each a few codes of one or two
    LSB with products at the lag.

    At 2 MHz: a pair at L and five single codes 8 to 14 samples after it, two pairs of 1 at L and
    a pair of 1 + j, and a pair on chain 0 with three codes of 2 LSB on chain 1. At 1 MHz: a pair
    at L and six single codes 2 to 7 samples after it.
    """
    block = BLOCKS[bw]
    lag = LAGS[bw]
    if bw == 4:
        patterns = [[(0, 0, 1), (0, lag, 1)] + [(0, lag + k, 1) for k in range(2, 8)]]
    else:
        patterns = [
            [(0, 0, 1), (0, lag, 1)] + [(0, k, 1) for k in (24, 26, 28, 29, 30)],
            [(0, 0, 1), (0, lag, 1), (0, 40, 1), (0, 40 + lag, 1), (0, 90, 1 + 1j),
             (0, 90 + lag, 1 + 1j)],
            [(0, 0, 1), (0, lag, 1)] + [(1, k, 2) for k in (20, 23, 27)],
        ]
    samples = np.zeros((chains, (40 * len(patterns) + 20) * block), dtype=complex)
    for number, pattern in enumerate(patterns):
        first = 40 * (number + 1) * block
        for chain, offset, code in pattern:
            if chain < chains:
                samples[chain, first + offset] = code
    return samples, no_detection()


def tone_step_down_case(rng, bw, chains, quarter=False):
    """Noise at 0 dB and a tone at 35.6 dB (60 LSB), and a step down of 40 dB on both chains,
    which leaves the tone at 0.6 LSB with no noise to dither its rounding.

    With quarter, the tone lies at a quarter of the sample rate with no phase offset and 52 LSB
    (34.3 dB), so that after the step every sample holds one component of 0.52 LSB, which rounds
    to one LSB.
    """
    block = BLOCKS[bw]
    step_at = 40 * block + int(rng.integers(block))
    n = step_at + 40 * block
    if quarter:
        antenna = complex_noise(rng, n, chains) + 52 * np.exp(0.5j * np.pi * np.arange(n))
    else:
        antenna = tone_and_noise(rng, bw, chains, n, 0, 35.6)
    samples, gains = through_front_end(antenna, gain_schedule(n, chains, 64, [(step_at, None, -40)]),
                                       bw)
    return samples, no_detection(), gains


def replay_case(rng, bw, chains, lead, ppdu_symbols, gap):
    """A PPDU, noise, then a second STF: the detector rebuilds its history from the ring."""
    lag = LAGS[bw]
    rate = RATES[bw]
    stf = stf_field(bw)
    # The PPDU carries a second periodic field, so that a stale tap read leaves a large residue
    first = np.concatenate([
        stf,
        unit_power(ofdm_noise_like(rng, bw, ppdu_symbols)),
        stf,
        unit_power(ofdm_noise_like(rng, bw, 2)),
    ])
    second = np.concatenate([stf, unit_power(ofdm_noise_like(rng, bw, 2))])
    second_start = lead + first.size + gap
    n = second_start + second.size + 6 * lag * 5
    amplitude = FULL_SCALE * 10 ** (-15 / 20)
    samples = amplitude * 10 ** (-20 / 20) * complex_noise(rng, n, chains)
    cfo_hz = 15e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / rate)
    for chain in range(chains):
        gain = (1.0 if chain == 0 else 0.7) * np.exp(2j * np.pi * rng.random())
        signal = np.zeros(n, dtype=complex)
        signal[lead : lead + first.size] = first * amplitude * gain
        signal[second_start : second_start + second.size] = second * amplitude * gain
        samples[chain] += signal * rotation
    expect = {
        "detections": 2,
        "stf_end": lead + stf.size,
        "cfo": int(round(cfo_hz / rate * 2**24)),
        # Back to listen at the end of the PPDU, as the receiver's control does
        "enable_at": lead + first.size,
        "second_stf_end": second_start + stf.size,
    }
    return samples, expect


def tone_reset_case(rng, chains):
    """Quiet input, then a reset with a constant tone from the first sample after it.

    Every window and early block read after the reset holds the tone, so the power never rises
    and nothing may be detected. A power history left from before the reset holds quiet blocks,
    and any of them in the early power would show a rise of 1.8 dB, above the 1 dB margin.
    """
    quiet = 600
    n = quiet + 1200
    amplitude = FULL_SCALE * 10 ** (-20 / 20)
    samples = FULL_SCALE * 10 ** (-60 / 20) * complex_noise(rng, n, chains)
    samples[:, quiet:] *= 10 ** (10 / 20)
    tone = amplitude * np.exp(2j * np.pi * (-12 / 64) * np.arange(n - quiet))
    for chain in range(chains):
        samples[chain, quiet:] += tone * np.exp(2j * np.pi * rng.random())
    expect = {"detections": 0, "stf_end": 0, "cfo": 0, "enable_at": -1, "reset_at": quiet}
    return samples, expect


def gain_start_tone_case(rng, chains):
    """A tone on a pilot tone 3 dB over the noise, on the air from reset, at 2 MHz.

    The gain loop's start raises the index by 18 dB after its first window and by 1 dB more at
    its eighth. The detector's first block after the reset starts at sample 16, and the first
    step reaches the ADC 26 samples later, the latest that a start after the enable gives (16
    skipped samples, one window of 8 and the RF delay). The power at the antenna never rises, so
    nothing may be detected, although the steps raise the power at the ADC.
    """
    n = 2000
    antenna = 10 ** (12 / 20) * complex_noise(rng, n, chains)
    for chain in range(chains):
        antenna[chain] += 10 ** (15 / 20) * np.exp(2j * np.pi * (7 / 64 * np.arange(n) + rng.random()))
    gain_db = np.zeros(n)
    gain_db[42:] = 18
    gain_db[100:] = 19
    samples = antenna * 10 ** (gain_db / 20)
    expect = {"detections": 0, "stf_end": 0, "cfo": 0, "enable_at": -1}
    return samples, expect


def receiver_off_case(rng, bw, chains, stf_delay):
    """Strong OFDM with the receiver on, the receiver off, then an STF soon after it is back on.

    The ring still holds the strong OFDM from before the off period. The STF starts stf_delay
    samples after the enable, and four periods is the earliest start that must be detected.
    """
    lag = LAGS[bw]
    rate = RATES[bw]
    amplitude = FULL_SCALE * 10 ** (-15 / 20)
    off_at = 60 * lag
    on_at = off_at + 50 * lag + 5
    stf_start = on_at + stf_delay
    stf = np.concatenate([stf_field(bw), unit_power(ofdm_noise_like(rng, bw, 2))])
    n = stf_start + stf.size + 30 * lag
    samples = amplitude * 10 ** (-35 / 20) * complex_noise(rng, n, chains)
    strong = unit_power(ofdm_noise_like(rng, bw, 12))[:off_at + 20 * lag]
    cfo_hz = -20e3
    rotation = np.exp(2j * np.pi * cfo_hz * np.arange(n) / rate)
    for chain in range(chains):
        gain = (1.0 if chain == 0 else 0.7) * np.exp(2j * np.pi * rng.random())
        signal = np.zeros(n, dtype=complex)
        signal[:strong.size] = strong * amplitude * gain
        signal[stf_start : stf_start + stf.size] = stf * amplitude * 10 ** (-15 / 20) * gain
        samples[chain] += signal * rotation
    expect = {
        "detections": 1,
        "stf_end": stf_start + STF_PERIODS[bw] * lag,
        "cfo": int(round(cfo_hz / rate * 2**24)),
        "enable_at": -1,
        "off_at": off_at,
        "on_at": on_at,
    }
    return samples, expect


def receiver_off_tone_case(rng, chains):
    """Quiet input, the receiver off, and a tone that starts while it is off.

    The tone is present in every sample written after the receiver is back on, so its power
    never rises and nothing may be detected. Quiet blocks left in the ring from before the off
    period would show a rise of more than 30 dB.
    """
    lag = LAGS[0]
    off_at = 60 * lag
    on_at = off_at + 50 * lag + 5
    n = on_at + 80 * lag
    samples = FULL_SCALE * 10 ** (-60 / 20) * complex_noise(rng, n, chains)
    tone_start = off_at + 10 * lag
    tone = FULL_SCALE * 10 ** (-20 / 20) * np.exp(2j * np.pi * (-12 / 64) * np.arange(n - tone_start))
    for chain in range(chains):
        samples[chain, tone_start:] += tone * np.exp(2j * np.pi * rng.random())
    expect = {"detections": 0, "stf_end": 0, "cfo": 0, "enable_at": -1, "off_at": off_at,
              "on_at": on_at}
    return samples, expect


def angle_restart_case(rng, bw, chains, restart):
    """Two STFs with different CFOs, the detector restarted while the first one's angle is computed.

    The bench flushes the detector, or switches the receiver off, a few cycles after the first
    STF's arctangent has started, so the first STF is never reported. Only the second STF may be
    reported, with its own CFO, because an angle left in the CORDIC would carry the first CFO.
    """
    lag = LAGS[bw]
    rate = RATES[bw]
    lead = 40 * lag
    amplitude = FULL_SCALE * 10 ** (-15 / 20)
    period = unit_power(stf_period(bw))
    first = np.concatenate([np.tile(period, 10), unit_power(ofdm_noise_like(rng, bw, 4))])
    second = np.concatenate([np.tile(period, 10), unit_power(ofdm_noise_like(rng, bw, 2))])
    first_end = lead + 10 * lag
    second_start = first_end + 60 * lag
    n = second_start + second.size + 30 * lag
    samples = amplitude * 10 ** (-20 / 20) * complex_noise(rng, n, chains)
    first_cfo_hz = 40e3
    second_cfo_hz = -35e3
    time = np.arange(n)
    for chain in range(chains):
        gain = (1.0 if chain == 0 else 0.7) * np.exp(2j * np.pi * rng.random())
        signal = np.zeros(n, dtype=complex)
        signal[lead : lead + first.size] = first * amplitude * gain
        signal[lead : lead + first.size] *= np.exp(2j * np.pi * first_cfo_hz
                                                   * time[lead : lead + first.size] / rate)
        signal[second_start : second_start + second.size] = second * amplitude * gain
        signal[second_start : second_start + second.size] *= np.exp(
            2j * np.pi * second_cfo_hz * time[second_start : second_start + second.size] / rate)
        samples[chain] += signal
    expect = {
        "detections": 1,
        "stf_end": second_start + 10 * lag,
        "cfo": int(round(second_cfo_hz / rate * 2**24)),
        "enable_at": -1,
        "angle_restart": restart,
    }
    if restart == 1:
        # The detector stays off after the flush and comes back once the first PPDU has passed
        expect["enable_at"] = first_end + 30 * lag
    return samples, expect


def tone_burst_case(rng, bw, chains, tone_snr_db, burst_db, n=0, tone=None):
    """A tone that passes the correlation test from the first sample, and with burst_db a PPDU.

    The tone lies tone_snr_db over the noise, so that |C| / P is about S / (1 + S) with S its
    SNR, above the reset threshold of 0.5 for any SNR over 0 dB. It sits on a pilot tone unless
    tone gives its frequency in cycles per sample. The PPDU, when given, starts burst_db over the
    tone after 60 blocks. Its STF must be reported within the bench's limits, and without it
    nothing may be reported in the n samples.
    """
    if tone is None:
        tone = PILOT_TONES[bw]
    rate = RATES[bw]
    block = BLOCKS[bw]
    lead = 60 * block + int(rng.integers(block))
    stf = stf_field(bw)
    burst = np.concatenate([stf, unit_power(ofdm_noise_like(rng, bw, 6))])
    if burst_db is not None:
        n = lead + burst.size + 20 * block
    amplitude = FULL_SCALE * 10 ** (-35 / 20)
    samples = amplitude * 10 ** (-tone_snr_db / 20) * complex_noise(rng, n, chains)
    time = np.arange(n)
    for chain in range(chains):
        samples[chain] += amplitude * np.exp(2j * np.pi * (tone * time + rng.random()))
    if burst_db is None:
        return samples, no_detection()
    cfo_hz = 12e3
    rotation = np.exp(2j * np.pi * cfo_hz * time / rate)
    for chain in range(chains):
        gain = (1.0 if chain == 0 else 0.7) * np.exp(2j * np.pi * rng.random())
        signal = np.zeros(n, dtype=complex)
        signal[lead:lead + burst.size] = burst * amplitude * 10 ** (burst_db / 20) * gain
        samples[chain] += signal * rotation
    expect = {
        "detections": 1,
        "stf_end": lead + stf.size,
        "cfo": int(round(cfo_hz / rate * 2**24)),
        "enable_at": -1,
    }
    return samples, expect


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20261220)
    chains = 2
    cases = [
        ("stf_2mhz", 0, 40e3, 10, -20, 0, 700),
        ("stf_2mhz_low_snr", 0, -30e3, 3, -20, 0, 500),
        ("stf_4mhz", 1, -55e3, 8, -25, 0, 1100),
        ("stf_8mhz", 2, 20e3, 20, -15, 0, 1500),
        ("stf_8mhz_edge_cfo", 2, -60e3, 15, -20, 0, 1300),
        ("dstf_2mhz", 0, 10e3, 20, -15, 5, 600),
        ("dstf_8mhz", 2, -10e3, 20, -15, 5, 1400),
        ("periodic_2mhz", 0, 25e3, 20, -15, 10, 600),
        ("periodic_4mhz", 1, -5e3, 20, -15, 10, 900),
    ]
    names = []
    for name, bw, cfo, snr, level, dstf, lead in cases:
        samples, expect = burst_case(rng, bw, chains, cfo, snr, level, dstf, lead)
        if name == "stf_8mhz":
            # Reset in mid-stream: the detector starts without history
            expect["reset_at"] = 300
        if name == "stf_4mhz":
            # Flush three periods into the STF: the rebuild must pick the STF up from the ring
            expect["flush_at"] = lead + 3 * LAGS[bw]
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    # 1 MHz: the STF as the model reads it, the MCS 10 boost, and the anti-periodic reading
    cases_1mhz = [
        ("stf_1mhz", 40e3, 10, -20, 0, 400, False, 0),
        ("stf_1mhz_low_snr", -30e3, 3, -20, 0, 300, False, 0),
        ("stf_1mhz_edge_cfo", -60e3, 15, -20, 0, 350, False, 0),
        ("stf_1mhz_mcs10", 25e3, 0, -20, 0, 320, False, 3),
        ("dstf_1mhz", 10e3, 20, -15, 5, 300, False, 0),
        ("stf_1mhz_antiperiodic", 35e3, 10, -20, 0, 380, True, 0),
        ("stf_1mhz_antiperiodic_low_snr", -45e3, 3, -20, 0, 330, True, 3),
    ]
    rng_1mhz = np.random.default_rng(20261230)
    for name, cfo, snr, level, dstf, lead, antiperiodic, boost in cases_1mhz:
        samples, expect = burst_case(rng_1mhz, 4, chains, cfo, snr, level, dstf, lead, antiperiodic,
                                     boost)
        if name == "stf_1mhz":
            # Flush three periods into the STF
            expect["flush_at"] = lead + 3 * LAGS[4]
        write_case(build / f"det_{name}.txt", 4, chains, samples, expect)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    # A second PPDU after the detector came back to listen at the end of the first
    for name, bw, symbols in (("replay_8mhz", 2, 4), ("replay_4mhz", 1, 4), ("replay_2mhz", 0, 4)):
        samples, expect = replay_case(rng, bw, chains, 1200, symbols, 1600)
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    # A tone present from reset, after quiet blocks left in the power history
    samples, expect = tone_reset_case(np.random.default_rng(20261221), chains)
    write_case(build / "det_tone_reset_2mhz.txt", 0, chains, samples, expect, rise_db=1)
    names.append("tone_reset_2mhz")
    print(f"gen: det_tone_reset_2mhz.txt, {samples.shape[1]} samples")

    # The receiver switched off and on, then an STF four periods after the enable
    for name, bw in (("receiver_off_2mhz", 0), ("receiver_off_4mhz", 1), ("receiver_off_8mhz", 2)):
        samples, expect = receiver_off_case(rng, bw, chains, 4 * LAGS[bw])
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    # A tone that started while the receiver was off
    samples, expect = receiver_off_tone_case(np.random.default_rng(20261222), chains)
    write_case(build / "det_receiver_off_tone_2mhz.txt", 0, chains, samples, expect)
    names.append("receiver_off_tone_2mhz")
    print(f"gen: det_receiver_off_tone_2mhz.txt, {samples.shape[1]} samples")

    # A second STF shortly after the end of the first PPDU, so that the early blocks at the end of
    # the STF still hold the PPDU's last samples
    for name, bw, gap, seed in (("close_8mhz", 2, 124, 20261223), ("close_4mhz", 1, 62, 20261224)):
        samples, expect = replay_case(np.random.default_rng(seed), bw, chains, 1200, 4, gap)
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    # A flush, and the receiver switched off, while the first STF's angle is in the CORDIC
    for name, bw, restart, seed in (("angle_flush_4mhz", 1, 1, 20261225),
                                    ("angle_off_2mhz", 0, 2, 20261226)):
        samples, expect = angle_restart_case(np.random.default_rng(seed), bw, chains, restart)
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    # Tone and noise from reset, stepped by the gain loop's start as the ADC sees it
    samples, expect = gain_start_tone_case(np.random.default_rng(20261228), chains)
    write_case(build / "det_gain_start_tone_2mhz.txt", 0, chains, samples, expect)
    names.append("gain_start_tone_2mhz")
    print(f"gen: det_gain_start_tone_2mhz.txt, {samples.shape[1]} samples")

    # Tone and noise while the loop's index steps in listen, after its start and after a signal
    # that ends in listen, and STFs right after a step and with the loop's attack
    for bw in (4, 0, 1, 2):
        width = WIDTH_NAMES[bw]
        seed = 20261240 + 8 * bw
        gain_cases = [
            (f"decay_tone_{width}", decay_tone_case(np.random.default_rng(seed), bw, chains), 3),
            (f"gain_start_last_{width}",
             gain_start_last_case(np.random.default_rng(seed + 1), bw, chains), 3),
            (f"listen_end_tone_{width}",
             listen_end_case(np.random.default_rng(seed + 2), bw, chains), 1),
            (f"stf_after_step_{width}",
             stf_gain_case(np.random.default_rng(seed + 3), bw, chains, 5, [(2 * BLOCKS[bw], 3)],
                           False), 3),
            (f"stf_attack_{width}",
             stf_gain_case(np.random.default_rng(seed + 4), bw, chains, 33,
                           [((1 if bw == 0 else 4) * BLOCKS[bw], 3)], True), 3),
            (f"gain_start_stf_{width}",
             start_bound_case(np.random.default_rng(seed + 5), bw, chains), 3),
            (f"stf_after_steps_{width}",
             stf_gain_case(np.random.default_rng(seed + 6), bw, chains, 5,
                           [(12 * BLOCKS[bw], 2), (2 * BLOCKS[bw], 2)], False), 3),
        ]
        for name, (samples, expect, gains), rise_db in gain_cases:
            write_case(build / f"det_{name}.txt", bw, chains, samples, expect, rise_db, gains)
            names.append(name)
            print(f"gen: det_{name}.txt, {samples.shape[1]} samples, rise margin {rise_db} dB")

    # STFs after a return, after the start and a climb, next to a back-off and after a return of
    # one chain, and tones across steps at the edges of the rule
    for bw in (4, 0, 1, 2):
        width = WIDTH_NAMES[bw]
        seed = 20261400 + 8 * bw
        step_cases = [
            (f"return_stf_{width}", return_stf_case(np.random.default_rng(seed), bw, chains)),
            (f"return_edge_{width}", return_edge_case(np.random.default_rng(seed + 7), bw, chains)),
            (f"gain_start_climb_{width}",
             start_climb_case(np.random.default_rng(seed + 1), bw, chains, False)),
            (f"backoff_stf_{width}", backoff_stf_case(np.random.default_rng(seed + 2), bw, chains)),
            (f"chain_return_stf_{width}",
             chain_return_case(np.random.default_rng(seed + 3), bw, chains)),
            (f"tone_step_edge_{width}",
             tone_step_edge_case(np.random.default_rng(seed + 4), bw, chains)),
            (f"tone_chain_step_{width}",
             tone_chain_step_case(np.random.default_rng(seed + 5), bw, chains)),
            (f"gain_start_climb_tone_{width}",
             start_climb_case(np.random.default_rng(seed + 6), bw, chains, True)),
        ]
        for name, (samples, expect, gains) in step_cases:
            write_case(build / f"det_{name}.txt", bw, chains, samples, expect, 3, gains)
            names.append(name)
            print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    # Steps down that leave the ADC at zero, and STFs at the lowered index
    for bw in (4, 0, 1, 2):
        width = WIDTH_NAMES[bw]
        seed = 20261500 + 8 * bw
        for offset, kind in enumerate(("manual", "attack", "one_chain", "chains", "stf")):
            name = f"floor_{kind}_{width}"
            samples, expect, gains = floor_case(np.random.default_rng(seed + offset), bw, chains,
                                                kind)
            write_case(build / f"det_{name}.txt", bw, chains, samples, expect, 3, gains)
            names.append(name)
            print(f"gen: det_{name}.txt, {samples.shape[1]} samples")
        name = f"floor_quiet_stf_{width}"
        samples, expect, gains = floor_case(np.random.default_rng(20261600 + 8 * bw), bw, chains,
                                            "quiet_stf")
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect, 3, gains)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")
        for offset, (kind, tone) in enumerate((("tone", True), ("noise", False))):
            name = f"floor_rise_{kind}_{width}"
            samples, expect, gains = floor_rise_case(np.random.default_rng(seed + 5 + offset), bw,
                                                     chains, tone)
            write_case(build / f"det_{name}.txt", bw, chains, samples, expect, 3, gains)
            names.append(name)
            print(f"gen: det_{name}.txt, {samples.shape[1]} samples")
        name = f"floor_tone_step_{width}"
        samples, expect, gains = tone_step_down_case(np.random.default_rng(seed + 7), bw, chains)
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect, 3, gains)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")
        name = f"floor_tone_quarter_{width}"
        samples, expect, gains = tone_step_down_case(np.random.default_rng(20261610 + 8 * bw), bw,
                                                     chains, True)
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect, 3, gains)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    for bw in (4, 0):
        name = f"floor_pattern_{WIDTH_NAMES[bw]}"
        samples, expect = sparse_pattern_case(bw, chains)
        write_case(build / f"det_{name}.txt", bw, chains, samples, expect)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples")

    # 100 ms of noise that leaves most ADC codes at zero, at two rise margins
    for rise_db, seed in ((1, 20261551), (3, 20261543)):
        name = f"floor_noise_2mhz_margin{rise_db}"
        samples, expect, gains = sparse_noise_case(np.random.default_rng(seed), 200_000, chains)
        write_case(build / f"det_{name}.txt", 0, chains, samples, expect, rise_db, gains)
        names.append(name)
        print(f"gen: det_{name}.txt, {samples.shape[1]} samples, rise margin {rise_db} dB")

    samples, expect, gains = backoff_edge_case(np.random.default_rng(20261460), chains)
    write_case(build / "det_backoff_edge_2mhz.txt", 0, chains, samples, expect, 3, gains)
    names.append("backoff_edge_2mhz")
    print(f"gen: det_backoff_edge_2mhz.txt, {samples.shape[1]} samples")

    # An STF 150 us (1 MHz) or 160 us after the end of a strong signal, with the loop's return
    # and listen steps between them, on noise and under a tone
    for bw, gap_us in ((4, 150), (0, 160), (1, 160), (2, 160)):
        width = WIDTH_NAMES[bw]
        for tone, label in ((False, "stf"), (True, "tone")):
            name = f"tail_{label}_{width}"
            seed = 20261300 + 8 * bw + int(tone)
            samples, expect, gains = tail_stf_case(np.random.default_rng(seed), bw, chains, gap_us,
                                                   tone)
            write_case(build / f"det_{name}.txt", bw, chains, samples, expect, 3, gains)
            names.append(name)
            print(f"gen: det_{name}.txt, {samples.shape[1]} samples, {gap_us} us after a signal")

    # Noise with the detector's enable dropped for a few cycles again and again by the bench
    rng_toggle = np.random.default_rng(20261227)
    for name, bw in (("toggle_2mhz", 0), ("toggle_8mhz", 2)):
        amplitude = FULL_SCALE * 10 ** (-15 / 20)
        n = 3000 if bw == 0 else 12000
        samples = amplitude * complex_noise(rng_toggle, n, chains)
        write_case(build / f"det_{name}.txt", bw, chains, samples,
                   {"detections": 0, "stf_end": 0, "cfo": 0, "enable_at": -1})
        names.append(name)
        print(f"gen: det_{name}.txt, {n} samples")

    # Noise at -15 dBFS: 100 ms at 2 MHz
    amplitude = FULL_SCALE * 10 ** (-15 / 20)
    n = 200_000
    samples = amplitude * complex_noise(rng, n, chains)
    write_case(
        build / "det_noise_2mhz.txt",
        0,
        chains,
        samples,
        {"detections": 0, "stf_end": 0, "cfo": 0, "enable_at": -1},
    )
    names.append("noise_2mhz")
    print(f"gen: det_noise_2mhz.txt, {n} samples")

    # 1 MHz: a second PPDU after a return to listen, the receiver switched off and on, and
    # 100 ms of noise at -15 dBFS
    samples, expect = replay_case(rng_1mhz, 4, chains, 600, 4, 800)
    write_case(build / "det_replay_1mhz.txt", 4, chains, samples, expect)
    names.append("replay_1mhz")
    print(f"gen: det_replay_1mhz.txt, {samples.shape[1]} samples")
    samples, expect = receiver_off_case(rng_1mhz, 4, chains, 64)
    write_case(build / "det_receiver_off_1mhz.txt", 4, chains, samples, expect)
    names.append("receiver_off_1mhz")
    print(f"gen: det_receiver_off_1mhz.txt, {samples.shape[1]} samples")
    n = 100_000
    samples = amplitude * complex_noise(rng_1mhz, n, chains)
    write_case(
        build / "det_noise_1mhz.txt",
        4,
        chains,
        samples,
        {"detections": 0, "stf_end": 0, "cfo": 0, "enable_at": -1},
    )
    names.append("noise_1mhz")
    print(f"gen: det_noise_1mhz.txt, {n} samples")

    # A tone that passes the correlation test on its own, with a PPDU over it and alone near the
    # noise, at every small rise margin
    for bw in (0, 2):
        width = WIDTH_NAMES[bw]
        seed = 20261300 + 16 * bw
        for rise_db in (1, 2, 3):
            for burst_db in (12, 24):
                rng_tone = np.random.default_rng(seed + rise_db * 2 + (burst_db == 24))
                samples, expect = tone_burst_case(rng_tone, bw, chains, 10, burst_db)
                name = f"tone_ppdu{burst_db}_{width}_margin{rise_db}"
                write_case(build / f"det_{name}.txt", bw, chains, samples, expect, rise_db)
                names.append(name)
                print(f"gen: det_{name}.txt, {samples.shape[1]} samples, rise margin {rise_db} dB")
            # Put the tone's correlation against that of the STF, so that |C| first falls when the
            # STF's own products come in
            rng_tone = np.random.default_rng(seed + 10 + rise_db)
            samples, expect = tone_burst_case(rng_tone, bw, chains, 10, 12,
                                              tone=2.5 / LAGS[bw])
            name = f"tone_against_{width}_margin{rise_db}"
            write_case(build / f"det_{name}.txt", bw, chains, samples, expect, rise_db)
            names.append(name)
            print(f"gen: det_{name}.txt, {samples.shape[1]} samples, rise margin {rise_db} dB")
        for rise_db in (1, 2):
            rng_tone = np.random.default_rng(seed + 7 + rise_db)
            samples, expect = tone_burst_case(rng_tone, bw, chains, 3, None, 40_000)
            name = f"tone_noise_{width}_margin{rise_db}"
            write_case(build / f"det_{name}.txt", bw, chains, samples, expect, rise_db)
            names.append(name)
            print(f"gen: det_{name}.txt, {samples.shape[1]} samples, rise margin {rise_db} dB")

    # Leave out the cases named after --skip
    skip = {sys.argv[index + 1] for index, word in enumerate(sys.argv[:-1]) if word == "--skip"}
    if skip - set(names):
        sys.exit(f"gen: no case named {' '.join(sorted(skip - set(names)))}")
    for name in sorted(skip):
        print(f"gen: leaving out {name}")
    (build / "det_cases.txt").write_text("\n".join(n for n in names if n not in skip) + "\n")


if __name__ == "__main__":
    main()
