# Expected receive quality

from dataclasses import dataclass

import numpy as np

from . import phy
from .cases import ExpectedQuality
from .tables import load as load_tables

# An equalized tone carries the data noise plus half of it again from the two averaged LTF symbols
ESTIMATE_NOISE = 0.5
SMOOTHED_ESTIMATE_NOISE = 3.0 / 16.0
TRAVELING_GAIN = 1.5


@dataclass
class Link:
    snr_db: float
    second_tap_db: float = None
    delay: int = 1
    phase: float = 1.0
    ppm: float = 0.0


def tone_gains(plan, link):
    """Power gain of the channel on every used tone, unit total power as channel.two_tap makes it."""
    used = np.array(plan.used)
    if link.second_tap_db is None:
        return np.ones(len(used))
    second = 10 ** (link.second_tap_db / 20) * np.exp(1j * link.phase)
    response = 1 + second * np.exp(-2j * np.pi * used * link.delay / plan.n_fft)
    return np.abs(response) ** 2 / (1 + abs(second) ** 2)


def tone_snr(width, link):
    """Per-tone SNR of the data tones after equalization, linear, one value per used tone."""
    plan = phy.PLANS[width]
    snr = 10 ** (link.snr_db / 10) * plan.n_fft / plan.n_used
    return tone_gains(plan, link) * snr / (1 + ESTIMATE_NOISE)


def expected(width, link, n_sym, sgi=False, traveling=False, tables=None):
    """rxv_snr and rxv_sfo of a PPDU that reached its end, with four-sigma tolerances."""
    plan = phy.PLANS[width]
    snr = float(np.mean(tone_snr(width, link)))

    # Spread of the noise estimate: pilot residuals after the two-parameter fit, and the LTF
    pilot_dof = n_sym * (len(plan.pilots) - 2)
    relative = np.sqrt(1.0 / (2.0 * pilot_dof) + 1.0 / plan.n_used)
    snr_tolerance = 4 * 10 * np.log10(1.0 + relative) + 0.5

    # Slope noise of the first and the last data symbol, differenced over the PPDU
    if traveling:
        tables = tables or load_tables()
        pilot_sets = tables.tp_patterns[phy.WIDTH_CODE[width]]
    else:
        pilot_sets = [plan.pilots]
    amplitude = TRAVELING_GAIN if traveling else 1.0
    phase_variance = 1.0 / (2.0 * snr * amplitude ** 2)
    spread = np.mean([np.sum((np.array(p) - np.mean(p)) ** 2) for p in pilot_sets])
    slope_sigma = np.sqrt(phase_variance / spread) * np.sqrt(2.0) / max(n_sym - 1, 1)
    guard = plan.n_fft // 8 if sgi else plan.guard
    ppm_per_radian = 1e6 * plan.n_fft / (2 * np.pi * (plan.n_fft + guard))
    sfo = link.ppm if n_sym > 1 else 0.0
    return ExpectedQuality(10 * np.log10(snr), snr_tolerance, sfo,
                           4 * slope_sigma * ppm_per_radian + 2.0)


def pilot_tones(width, n_sym, traveling, tables=None):
    """Distinct pilot tones that the data symbols of a PPDU visit."""
    if not traveling:
        return set(phy.PLANS[width].pilots)
    tables = tables or load_tables()
    patterns = tables.tp_patterns[phy.WIDTH_CODE[width]]
    return {tone for n in range(min(n_sym, len(patterns))) for tone in patterns[n]}


def interface_expected(width, link, n_sym, sgi=False, traveling=False, smoothed=False,
                       tables=None):
    """rxv_snr with the tolerance rule of the interface specification, and rxv_sfo as above."""
    plan = phy.PLANS[width]
    share = SMOOTHED_ESTIMATE_NOISE if smoothed else ESTIMATE_NOISE
    snr = 10 ** (link.snr_db / 10) * plan.n_fft / plan.n_used
    snr = float(np.mean(tone_gains(plan, link) * snr / (1 + share)))

    # Sum the variance terms of the pilot noise, the estimate error and the tone spread
    amplitude = TRAVELING_GAIN if traveling else 1.0
    excess = (amplitude ** 2 - 1) * share
    pilots = len(plan.pilots)
    symbols = n_sym * (pilots - 1)
    tones = len(pilot_tones(width, n_sym, traveling, tables))
    variance = ((1 + excess) ** 2 / symbols + (amplitude ** 2 * share) ** 2 / tones
                + excess ** 2 / plan.n_used)
    snr_tolerance = 0.5 + 4 * 10 * np.log10(1 + np.sqrt(variance))

    sfo = expected(width, link, n_sym, sgi, traveling, tables)
    return ExpectedQuality(10 * np.log10(snr), float(snr_tolerance), sfo.sfo_ppm,
                           sfo.sfo_tolerance_ppm)


def unmeasured():
    """Quality of a PPDU that ends before the equalizer has measured it."""
    return ExpectedQuality(0.0, 0.0, 0.0, 0.0)
