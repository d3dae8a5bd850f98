# Expected RSSI and CFO of the receive vector

import numpy as np
from scipy import stats

from . import phy
from .cases import ExpectedVector

STF_PERIODS = 10
SETTLED_PERIODS = 4
MEASURE_DB = 0.3
ROUNDING_DB = 0.5
SIGMAS = 4.0
CFO_MARGIN_HZ = 150.0
FINE_LAG_PERIODS = 5
TAIL = stats.norm.sf(SIGMAS)


def window_bounds(power, noise, half):
    """Lowest and highest power of each half-period window, noise included.

    The sum of M samples of a signal in complex Gaussian noise of power N is N / 2 times a
    noncentral chi-square variable with 2 M degrees of freedom, so its bounds are the quantiles
    that leave the two-sided probability of four standard deviations outside.
    """
    sums = np.convolve(power, np.ones(half), mode="valid") / half
    centrality = 2.0 * half * sums / noise
    low = stats.ncx2.ppf(TAIL, 2 * half, centrality) * noise / (2.0 * half)
    high = stats.ncx2.isf(TAIL, 2 * half, centrality) * noise / (2.0 * half)
    return low, high


def rssi_expected(chains, noise_powers, start, width):
    """RSSI of a PPDU from the noise-free antenna signal of each chain and its noise power.

    The expected value is the mean power of STF periods 5 to 10 plus the noise, on the stronger
    chain, in dB re 1 LSB squared at gain index 64. The receiver reports a half-period window
    that ends near the detection, so the tolerance spans every half-period window that ends from
    3 periods before the STF end to 1.5 periods after it, each within the quantiles of its noise
    at four standard deviations, plus the measurement error and the rounding to whole dB.
    """
    period = phy.PLANS[width].n_fft // 4
    half = period // 2
    stf_end = start + STF_PERIODS * period
    level = -np.inf
    tolerance = 0.0
    for signal, noise in zip(chains, noise_powers):
        power = np.abs(signal) ** 2
        settled = power[start + SETTLED_PERIODS * period:stf_end].mean() + noise
        first = stf_end - 3 * period - half
        last = stf_end + 3 * period // 2
        low, high = window_bounds(power[first:last], noise, half)
        deviation = max(10 * np.log10(settled / low.min()), 10 * np.log10(high.max() / settled))
        level = max(level, 10 * np.log10(settled))
        tolerance = max(tolerance, deviation)
    return float(level), float(tolerance + MEASURE_DB + ROUNDING_DB)


def cfo_tolerance(stf_snr, width):
    """Four standard deviations of the fine CFO estimate plus the clean-signal bound, in Hz.

    The estimate correlates 3L/4 sample pairs 5L apart. With a per-sample SNR r of the STF the
    phase of the sum has the variance (1 + 1 / (2 r)) / (N r) for N pairs.
    """
    period = phy.PLANS[width].n_fft // 4
    pairs = 3 * period // 4
    fs = width * 1e6
    variance = (1.0 + 1.0 / (2.0 * stf_snr)) / (pairs * stf_snr)
    sigma_hz = np.sqrt(variance) * fs / (2 * np.pi * FINE_LAG_PERIODS * period)
    return float(SIGMAS * sigma_hz + CFO_MARGIN_HZ)


def expected(chains, noise_powers, start, width, cfo_hz):
    """Receive-vector RSSI and CFO with their tolerances."""
    period = phy.PLANS[width].n_fft // 4
    stf = slice(start, start + STF_PERIODS * period)
    snr = max(np.mean(np.abs(signal[stf]) ** 2) / noise for signal, noise in zip(chains, noise_powers))
    rssi, rssi_tolerance = rssi_expected(chains, noise_powers, start, width)
    return ExpectedVector(rssi, rssi_tolerance, float(cfo_hz), cfo_tolerance(snr, width))
