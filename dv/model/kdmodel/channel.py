# Channel impairments

import numpy as np
from scipy.interpolate import CubicSpline
from scipy.signal import resample_poly


def noise(rng, count, power):
    return np.sqrt(power / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def awgn(rng, x, snr_db, signal_power=1.0):
    return x + noise(rng, len(x), signal_power / 10 ** (snr_db / 10))


def multipath(x, taps):
    """Apply an FIR channel given as (delay in samples, complex gain) pairs, unit total power."""
    taps = list(taps)
    total = np.sqrt(sum(abs(g) ** 2 for _, g in taps))
    length = max(d for d, _ in taps) + 1
    h = np.zeros(length, dtype=complex)
    for delay, gain in taps:
        h[delay] += gain / total
    return np.convolve(x, h)[: len(x)]


def two_tap(x, second_db=-10.0, delay=1, phase=1.0):
    return multipath(x, ((0, 1.0), (delay, 10 ** (second_db / 20) * np.exp(1j * phase))))


def frequency_offset(x, hz, fs, start_phase=0.0):
    n = np.arange(len(x))
    return x * np.exp(1j * (2 * np.pi * hz * n / fs + start_phase))


def frequency_ramp(x, start_hz, end_hz, fs, start_phase=0.0):
    """Carrier offset that moves linearly from start_hz to end_hz over x (oscillator drift)."""
    n = np.arange(len(x))
    rate = (end_hz - start_hz) / max(len(x) - 1, 1)
    return x * np.exp(1j * (2 * np.pi * (start_hz * n + 0.5 * rate * n * n) / fs + start_phase))


def sample_offset(x, ppm, oversample=8):
    """Resample as seen by a receiver clock that runs ppm fast; sample n sits at n / (1 + ppm) of the sender."""
    if ppm == 0:
        return x.copy()
    dense = resample_poly(x, oversample, 1)
    grid = np.arange(len(dense)) / oversample
    count = int(np.floor((len(x) - 1) * (1 + ppm * 1e-6))) + 1
    times = np.arange(count) / (1 + ppm * 1e-6)
    real = CubicSpline(grid, dense.real)(times)
    imag = CubicSpline(grid, dense.imag)(times)
    return real + 1j * imag


def tone(count, power, tone_index, n_fft, phase=0.0):
    n = np.arange(count)
    return np.sqrt(power) * np.exp(1j * (2 * np.pi * tone_index * n / n_fft + phase))


def quantize(x, scale):
    """File units (1/16 LSB at gain index 64) of a unit-power baseband signal."""
    return np.round(x.real * scale), np.round(x.imag * scale)


def adc(i_values, q_values, gain_index=64):
    """Testbench gain model: ADC codes for file values."""
    factor = 10 ** ((gain_index - 64) / 20) / 16
    i_code = np.clip(np.round(np.asarray(i_values) * factor), -2048, 2047)
    q_code = np.clip(np.round(np.asarray(q_values) * factor), -2048, 2047)
    return i_code + 1j * q_code
