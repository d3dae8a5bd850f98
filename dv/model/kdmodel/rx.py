# Floating-point receiver

from dataclasses import dataclass, field

import numpy as np

from . import coding, ldpc, mac, phy
from .tables import load as load_tables

UNSETTLED_BITS = 48

# Highest MCS of each build; MCS 10 at 1 MHz is in both
BUILD_MAX_MCS = {"ap": 9, "sta": 7}

# Slope loop gain of the two-pilot tracker at 1 MHz
SLOPE_LOOP_GAIN = 0.125

# Least coherence of adjacent LTF1 tones after wipe-off for a PPDU of the configured width
WIDTH_CHECK_THRESHOLD = 0.6


def width_coherence(estimate, used):
    """Coherence of adjacent tones of a channel estimate, summed over chains."""
    adjacent = np.nonzero(np.diff(used) == 1)[0]
    product = estimate[adjacent + 1] * np.conj(estimate[adjacent])
    return float(np.abs(np.sum(product)) / max(np.sum(np.abs(product)), 1e-12))


@dataclass
class RxConfig:
    width: int = 2
    rx_enable: bool = True
    id_filter: bool = False
    ra_filter: bool = False
    smoothing: bool = False
    id_match: tuple = ()
    mac_address: bytes = bytes(6)
    detect_threshold: float = 0.4
    rise_db: float = 3.0
    carrier_margin_db: float = 2.0
    preamble_backoff: float = 0.5
    data_backoff: float = 0.25
    sig_pilot_phase: bool = True
    phase_gain: float = 1.0
    slope_gain: float = 1.0
    max_mcs: int = 9
    ldpc_enable: bool = False
    ldpc_iterations: int = 50
    width_check: bool = True

    @classmethod
    def from_writes(cls, writes, **overrides):
        regs = dict(writes)
        ctrl = regs.get(0x004, 0)
        chan = regs.get(0x008, 0) & 7
        pairs = []
        for address in (0x00C, 0x010):
            value = regs.get(address, 0)
            if value & (1 << 10):
                pairs.append((value & 0x1FF, (value >> 9) & 1))
        low = regs.get(0x014, 0)
        high = regs.get(0x018, 0)
        address = low.to_bytes(4, "little") + (high & 0xFFFF).to_bytes(2, "little")
        return cls(width=phy.CHAN_WIDTH.get(chan, 2), rx_enable=bool(ctrl & 1),
                   id_filter=bool(ctrl & 2), ra_filter=bool(ctrl & 4),
                   smoothing=bool(ctrl & 8), id_match=tuple(pairs), mac_address=address,
                   ldpc_enable=bool(ctrl & 32), **overrides)


@dataclass
class RxMpdu:
    index: int
    aggregated: bool
    resync: bool
    fcs_ok: bool
    truncated: bool
    data: bytes


@dataclass
class RxPpdu:
    start: int
    reason: str
    fmt: str = "short"
    fields: dict = field(default_factory=dict)
    n_sym: int = 0
    end: int = 0
    cfo_hz: float = 0.0
    sto: int = 0
    sigma2: float = 0.0
    snr_db: float = 0.0
    psdu: bytes = b""
    mpdus: list = field(default_factory=list)
    common_phase: list = field(default_factory=list)
    ldpc_params: object = None
    ldpc_failed: int = 0
    ldpc_llrs: np.ndarray = None
    width_score: float = 1.0


def ldpc_decode(params, llrs, iterations):
    """Decode the complete codewords among llrs; returns (bits, failed count, bits decoded)."""
    used = 0
    for i in range(params.n_cw):
        size = params.sent_bits(i) + params.repeat(i)
        if used + size > len(llrs):
            break
        used += size
    if used == 0:
        return np.zeros(0, dtype=np.uint8), 0, 0
    bits, failed = ldpc.decode(params, llrs[:used], iterations)
    return bits, failed, len(bits)


class Receiver:
    def __init__(self, config=None, tables=None):
        self.config = config or RxConfig()
        self.tables = tables or load_tables()
        self.plan = phy.PLANS[self.config.width]
        self.fs = 1e6 * self.config.width
        self.tone_row = {k: i for i, k in enumerate(self.plan.used)}
        self.chain_weight = np.ones(1)

    def _guard(self, index, guard, short_guard):
        """Guard interval of data symbol index; the first one keeps the normal guard."""
        return guard if index == 0 else short_guard

    def _chain_weights(self, first, second):
        """Inverse noise of each chain from two estimates, relative to the quietest chain."""
        energy = np.sum(np.abs(first - second) ** 2, axis=0)
        energy = np.where(energy > 0, energy, 1.0)
        return energy.min() / energy

    def _spectrum(self, y, start, n_tone):
        """FFT of one window on every chain, shape (n_fft, chains), or None past the end."""
        n = self.plan.n_fft
        if start < 0 or start + n > len(y):
            return None
        return np.fft.fft(y[start:start + n], axis=0) / n * np.sqrt(n_tone)

    def _metrics(self, x):
        plan = self.plan
        lag = plan.n_fft // 4
        span = plan.stf_symbols * (plan.n_fft + plan.guard) - lag
        product = np.sum(x[lag:] * np.conj(x[:-lag]), axis=1)
        power = np.sum(np.abs(x[lag:]) ** 2, axis=1)
        cumulative = np.concatenate(([0], np.cumsum(product)))
        cumulative_power = np.concatenate(([0], np.cumsum(power)))
        count = len(product) - span + 1
        correlation = cumulative[span:span + count] - cumulative[:count]
        window_power = (cumulative_power[span:span + count] - cumulative_power[:count]).real
        all_power = np.concatenate(([0], np.cumsum(np.sum(np.abs(x) ** 2, axis=1))))
        return correlation, window_power, all_power, span

    def detect(self, position, metrics):
        """Return (STF start, coarse CFO in Hz) of the next qualified STF, or None."""
        correlation, window_power, all_power, span = metrics
        plan = self.plan
        symbol = plan.n_fft + plan.guard
        lag = plan.n_fft // 4
        magnitude = np.abs(correlation)
        ratio = magnitude / np.maximum(window_power, 1e-12)
        threshold = self.config.detect_threshold
        rise = 10 ** (self.config.rise_db / 10)
        hold = span // 4
        t = max(position, symbol)
        limit = len(ratio)
        while t < limit:
            above = np.nonzero(ratio[t:] > threshold)[0]
            if len(above) == 0:
                return None
            first = t + above[0]

            # Track the largest correlation until it has stood for a quarter span
            last = min(first + span, limit)
            peak = first + int(np.argmax(magnitude[first:last]))
            while peak >= last - hold and last < limit:
                last = min(last + hold, limit)
                peak = first + int(np.argmax(magnitude[first:last]))

            # Require a power rise over the quiet interval one symbol earlier
            before = (all_power[peak - symbol // 2] - all_power[peak - symbol]) / (symbol / 2)
            now = window_power[peak] / span
            if peak - symbol >= 0 and now > rise * max(before, 1e-12):
                coarse = np.angle(correlation[peak]) / (2 * np.pi * lag) * self.fs
                return peak, coarse
            t = last + 1
        return None

    def receive(self, x):
        """Decode every PPDU in x, shape (samples,) or (samples, chains)."""
        x = np.asarray(x, dtype=complex)
        if x.ndim == 1:
            x = x[:, None]
        if not self.config.rx_enable:
            return []
        metrics = self._metrics(x)
        results = []
        position = 0
        while True:
            found = self.detect(position, metrics)
            if found is None:
                break
            result, resume = self.decode(x, *found, quiet_from=position)
            results.append(result)
            position = max(resume, found[0] + 1)
        return results

    def _combine(self, spectrum, tones, channel):
        """Maximal-ratio combined tones and their CSI weights."""
        rows = [self.tone_row[k] for k in tones]
        h = channel[rows] * np.sqrt(self.chain_weight)
        y = spectrum[np.asarray(tones) % self.plan.n_fft] * np.sqrt(self.chain_weight)
        weight = np.sum(np.abs(h) ** 2, axis=1)
        return np.sum(np.conj(h) * y, axis=1) / np.maximum(weight, 1e-12), weight

    def decode(self, x, t0, coarse, quiet_from=0):
        plan = self.plan
        n = plan.n_fft
        guard = plan.guard
        symbol = n + guard
        backoff = int(round(self.config.preamble_backoff * guard))
        indices = np.arange(len(x))

        # Estimate the fine CFO over the STF symbols, each paired with the next
        y = x * np.exp(-2j * np.pi * coarse * indices / self.fs)[:, None]
        margin = n // 8
        stf_length = plan.stf_symbols * symbol
        first = y[t0 + margin:t0 + stf_length - symbol - margin]
        second = y[t0 + symbol + margin:t0 + stf_length - margin]
        fine = np.angle(np.sum(second * np.conj(first))) / (2 * np.pi * symbol) * self.fs
        cfo = coarse + fine
        y = x * np.exp(-2j * np.pi * cfo * indices / self.fs)[:, None]
        quiet = x[max(quiet_from, t0 - 4 * symbol, 0):t0 - symbol // 2]
        floor_power = np.mean(np.abs(quiet) ** 2) if len(quiet) else 0.0
        result = RxPpdu(t0, "carrier_lost", cfo_hz=cfo)
        if plan.width == 1:
            return self._decode_1mhz(x, y, result, t0, backoff, floor_power)

        # Estimate the channel from LTF1 with its double guard
        ltf_useful = t0 + 2 * symbol + 2 * guard
        used = np.array(plan.used)
        ltf_values = np.array([plan.ltf[k] for k in plan.used])[:, None]
        spectra = []
        for offset in (0, n):
            spectrum = self._spectrum(y, ltf_useful + offset - backoff, plan.n_used)
            if spectrum is None:
                return result, len(x)
            spectra.append(spectrum[used % n])
        estimate = 0.5 * (spectra[0] + spectra[1]) / ltf_values
        self.chain_weight = self._chain_weights(spectra[0], spectra[1])
        result.width_score = width_coherence(estimate, used)
        if self.config.width_check and result.width_score < WIDTH_CHECK_THRESHOLD:
            result.reason = "unsupported"
            return result, ltf_useful + 2 * n

        # Measure the timing from the adjacent-tone phase and move later windows
        adjacent = np.nonzero(np.diff(used) == 1)[0]
        slope = np.angle(np.sum(estimate[adjacent + 1] * np.conj(estimate[adjacent])))
        sto = int(np.round(slope * n / (2 * np.pi) + backoff))
        channel = estimate * np.exp(-2j * np.pi * used * sto / n)[:, None]
        result.sto = sto

        # Decode SIG or SIG-A and tell the formats apart by the SIG2 rotation
        sig_start = ltf_useful + 2 * n
        sig_symbols = []
        for index in range(2):
            start = sig_start + index * symbol + guard - backoff - sto
            spectrum = self._spectrum(y, start, 52 * len(plan.sig_offsets))
            if spectrum is None:
                return result, len(x)
            sig_symbols.append(self._sig_equalize(spectrum, channel, index))
        rotated = np.sum(sig_symbols[1][0].imag ** 2) > np.sum(sig_symbols[1][0].real ** 2)
        fmt = "short" if rotated else "long"
        llrs = []
        for index, (values, weights) in enumerate(sig_symbols):
            if index == 0 or rotated:
                values = values * -1j
            llrs.append((-values.real * weights)[phy.sig_interleave_map()])
        sig_bits = coding.viterbi(np.concatenate(llrs), terminated=True)
        fields, crc_ok = self.tables.unpack_sig(fmt, sig_bits)
        sig_end = sig_start + 2 * symbol
        result.fmt = fmt
        result.fields = fields
        result.reason = "sig_crc"
        if not crc_ok:
            return result, sig_end

        # Work out the PPDU end from the SIG
        width = phy.CODE_WIDTH.get(fields["BW"])
        data_start = sig_end + (3 * symbol if fmt == "long" else 0)
        n_sym = None
        if width == self.config.width and fields["CODING"]:
            params = ldpc.codeword_params(width, fields["MCS"], fields["AGGREGATION"],
                                          fields["LENGTH"], fields["LDPC_EXTRA"])
            result.ldpc_params = params
            if params is not None:
                n_sym = params.n_sym
            elif fields["AGGREGATION"] and phy.mcs_params(width, fields["MCS"]) is not None:
                n_sym = fields["LENGTH"]
        elif width == self.config.width:
            n_sym = phy.n_sym_for(width, fields["MCS"], fields["AGGREGATION"], fields["LENGTH"])
        result.reason = "unsupported"
        if not n_sym:
            return result, sig_end
        short_guard = n // 8 if fields["SGI"] else guard
        result.n_sym = n_sym
        result.end = data_start + guard + n + (n_sym - 1) * (n + short_guard)
        coding_ok = fields["CODING"] == 0 or (self.config.ldpc_enable
                                              and result.ldpc_params is not None)
        supported = (fields["STBC"] == 0 and fields["NSTS"] == 0 and coding_ok
                     and fields.get("MU_SU", 0) == 0 and fields.get("NDP", 0) == 0
                     and fields["MCS"] <= self.config.max_mcs)
        if not supported:
            return result, result.end
        if self.config.id_filter and not any(
                fields["ID"] == match_id and fields["UPLINK"] == match_uplink
                for match_id, match_uplink in self.config.id_match):
            result.reason = "filtered"
            return result, result.end

        # Re-estimate the channel from D-LTF and SIG-B
        if fmt == "long":
            spectra = []
            for index in (1, 2):
                start = sig_end + index * symbol + guard - backoff - sto
                spectrum = self._spectrum(y, start, plan.n_used)
                if spectrum is None:
                    result.reason = "carrier_lost"
                    return result, len(x)
                spectra.append(spectrum[used % n])
            channel = 0.5 * (spectra[0] + spectra[1]) / ltf_values
            self.chain_weight = self._chain_weights(spectra[0], spectra[1])

        return self._decode_data(y, x, result, channel, data_start, sto, backoff, floor_power)

    def _decode_1mhz(self, x, y, result, t0, backoff, floor_power):
        """S1G_1M: LTF1A to LTF1D, six SIG symbols at MCS 10, then data."""
        plan = self.plan
        n = plan.n_fft
        guard = plan.guard
        symbol = n + guard
        used = np.array(plan.used)
        ltf_values = np.array([plan.ltf[k] for k in plan.used])[:, None]
        ltf_start = t0 + plan.stf_symbols * symbol
        result.fmt = "1m"

        # Take the timing from LTF1A and LTF1B, which sit behind the double guard
        spectra = []
        for offset in (2 * guard, 2 * guard + n):
            spectrum = self._spectrum(y, ltf_start + offset - backoff, plan.n_used)
            if spectrum is None:
                return result, len(x)
            spectra.append(spectrum[used % n])
        estimate = 0.5 * (spectra[0] + spectra[1]) / ltf_values
        adjacent = np.nonzero(np.diff(used) == 1)[0]
        slope = np.angle(np.sum(estimate[adjacent + 1] * np.conj(estimate[adjacent])))

        # Read the slope as a window up to 3 N/4 early and N/4 late, because coarse timing up
        # to 1.5 T_cp early puts the A/B windows 16 samples early, where the slope wraps
        early = -slope * n / (2 * np.pi)
        if early < -n / 4:
            early += n
        sto = int(np.round(backoff - early))
        result.sto = sto

        # Place LTF1C and LTF1D with that timing and rotate the A/B pair to match
        rotation = np.exp(-2j * np.pi * used * sto / n)[:, None]
        spectra = [s * rotation for s in spectra]
        for offset in (2 * guard + 2 * n + guard, 2 * guard + 3 * n + 2 * guard):
            spectrum = self._spectrum(y, ltf_start + offset - backoff - sto, plan.n_used)
            if spectrum is None:
                return result, len(x)
            spectra.append(spectrum[used % n])
        stack = np.array(spectra)
        mean = stack.mean(axis=0)
        channel = mean / ltf_values
        result.width_score = width_coherence(channel, used)
        if self.config.width_check and result.width_score < WIDTH_CHECK_THRESHOLD:
            result.reason = "unsupported"
            return result, ltf_start + 2 * guard + 4 * n + 2 * guard
        spread = np.sum(np.abs(stack - mean) ** 2, axis=0) / (len(spectra) - 1)
        energy = np.sum(spread, axis=0)
        energy = np.where(energy > 0, energy, 1.0)
        self.chain_weight = energy.min() / energy
        ltf_noise = float(np.mean(spread * self.chain_weight[None, :]))

        # Decode the six SIG symbols: BPSK at MCS 10, pilots for the common phase
        sig_start = ltf_start + 2 * guard + 2 * n + 2 * symbol
        data_tones = [k for k in plan.used if k not in plan.pilots]
        order = phy.interleave_map(24, 1, plan.n_columns)
        llrs = []
        for index in range(6):
            start = sig_start + index * symbol + guard - backoff - sto
            spectrum = self._spectrum(y, start, plan.n_used)
            if spectrum is None:
                return result, len(x)
            values, weights = self._combine(spectrum, data_tones, channel)
            if self.config.sig_pilot_phase:
                pilots, pilot_weights = self._combine(spectrum, list(plan.pilots), channel)
                reference = phy.sig_1mhz_pilots(index)
                values = values * np.exp(-1j * np.angle(np.sum(pilots * pilot_weights * reference)))
            llrs.append((-values.real * weights)[order])
        combined = phy.combine_repetition(np.concatenate(llrs))
        sig_bits = coding.viterbi(combined, terminated=True)
        fields, crc_ok = self.tables.unpack_sig("1m", sig_bits)
        sig_end = sig_start + 6 * symbol
        result.fields = fields
        result.reason = "sig_crc"
        if not crc_ok:
            return result, sig_end

        # Work out the PPDU end; the width is the configured one, with no BW field
        width = 1
        n_sym = None
        if fields["CODING"]:
            params = ldpc.codeword_params(width, fields["MCS"], fields["AGGREGATION"],
                                          fields["LENGTH"], fields["LDPC_EXTRA"])
            result.ldpc_params = params
            if params is not None:
                n_sym = params.n_sym
            elif fields["AGGREGATION"] and phy.mcs_params(width, fields["MCS"]) is not None:
                n_sym = fields["LENGTH"]
        else:
            n_sym = phy.n_sym_for(width, fields["MCS"], fields["AGGREGATION"], fields["LENGTH"])
        result.reason = "unsupported"
        if not n_sym:
            return result, sig_end
        short_guard = n // 8 if fields["SGI"] else guard
        result.n_sym = n_sym
        result.end = sig_end + guard + n + (n_sym - 1) * (n + short_guard)
        coding_ok = fields["CODING"] == 0 or (self.config.ldpc_enable
                                              and result.ldpc_params is not None)
        supported = (fields["STBC"] == 0 and fields["NSTS"] == 0 and coding_ok
                     and fields["NDP"] == 0
                     and (fields["MCS"] <= self.config.max_mcs or fields["MCS"] == 10))
        if not supported:
            return result, result.end
        return self._decode_data(y, x, result, channel, sig_end, sto, backoff, floor_power,
                                 ltf_noise)

    def _sig_equalize(self, spectrum, channel, index):
        numerator = 0
        denominator = 0
        pilot_sum = 0j
        polarity = phy.POLARITY[index]
        for offset in self.plan.sig_offsets:
            values, weights = self._combine(spectrum, [offset + k for k in phy.SIG_DATA_TONES],
                                            channel)
            numerator = numerator + values * weights
            denominator = denominator + weights
            pilots, pilot_weights = self._combine(spectrum, [offset + k for k in phy.SIG_PILOTS],
                                                  channel)
            pilot_sum += np.sum(pilots * pilot_weights * np.array(phy.SIG_PILOT_VALUES) * polarity)
        values = numerator / np.maximum(denominator, 1e-12)
        if self.config.sig_pilot_phase:
            values = values * np.exp(-1j * np.angle(pilot_sum))
        return values, denominator

    def _decode_data(self, y, x, result, channel, data_start, sto, backoff, floor_power,
                     ltf_noise=None):
        plan = self.plan
        n = plan.n_fft
        guard = plan.guard
        fields = result.fields
        width_code = phy.TABLE_INDEX[plan.width]
        bits_per_tone, n_cbps, n_dbps, rate = phy.mcs_params(plan.width, fields["MCS"])
        copies = phy.repetition(plan.width, fields["MCS"])
        traveling = bool(fields["TRAVELING"])
        short_guard = n // 8 if fields["SGI"] else guard
        data_backoff = int(round(self.config.data_backoff * guard))

        # Data windows sit later than the preamble ones, so add the matching phase slope
        used = np.array(plan.used)
        channel = channel * np.exp(2j * np.pi * used * (backoff - data_backoff) / n)[:, None]
        points, labels = phy.constellation(bits_per_tone)
        order = phy.interleave_map(n_cbps * copies, bits_per_tone, plan.n_columns)
        two_pilots = len(plan.pilots) == 2
        margin = 10 ** (self.config.carrier_margin_db / 10)

        # Track the pilot phase with q_{n+1} = q_n + r_{n+1}
        q = np.zeros(2)
        equalized = []
        residual = []
        low_run = 0
        lost_at = None
        position = data_start
        for index in range(result.n_sym):
            this_guard = self._guard(index, guard, short_guard)
            useful = position + this_guard
            position = useful + n
            spectrum = self._spectrum(y, useful - data_backoff - sto, plan.n_used)
            power = np.mean(np.abs(x[useful - this_guard:useful + n]) ** 2) if useful < len(x) else 0
            low_run = low_run + 1 if power < floor_power * margin else 0
            if spectrum is None or low_run >= 2:
                lost_at = max(0, min(index - low_run + (spectrum is not None), len(equalized)))
                del equalized[lost_at:]
                break
            pilots = np.array(self.tables.pilots(width_code, index) if traveling else plan.pilots)
            reference = phy.pilot_values(plan, index, traveling)
            observed, weights = self._combine(spectrum, pilots, channel)
            phases = np.angle(observed / reference * np.exp(-1j * (q[0] + q[1] * pilots)))
            design = np.stack((np.ones(len(pilots)), pilots), axis=1) * np.sqrt(weights)[:, None]
            fit = np.linalg.lstsq(design, phases * np.sqrt(weights), rcond=None)[0]
            if two_pilots:
                # Two pilots fit an affine phase exactly, so take the common phase in full
                # and move the slope by a loop filter across symbols
                common = np.sum(phases * weights) / np.sum(weights)
                centroid = np.sum(pilots * weights) / np.sum(weights)
                fit = np.array([common - fit[1] * SLOPE_LOOP_GAIN * centroid,
                                fit[1] * SLOPE_LOOP_GAIN])
            q = q + fit * (self.config.phase_gain, self.config.slope_gain)
            result.common_phase.append(float(q[0]))
            rows = [self.tone_row[k] for k in pilots]
            model = channel[rows] * (reference * np.exp(1j * (q[0] + q[1] * pilots)))[:, None]
            residual.append((spectrum[pilots % n] - model) * np.sqrt(self.chain_weight))
            pilot_set = set(pilots.tolist())
            data_tones = np.array([k for k in plan.used if k not in pilot_set])
            values, weights = self._combine(spectrum, data_tones, channel)
            equalized.append((values * np.exp(-1j * (q[0] + q[1] * data_tones)), weights))

        # Scale the LLRs by the noise seen on the pilots
        if not equalized:
            return result, position
        if two_pilots:
            # The reduced fit leaves about one real degree of freedom of four; start from
            # the LTF1 noise so that a short PPDU still has an estimate
            pilot_noise = np.mean(np.abs(np.concatenate(residual)) ** 2) * 2.0
            count = 2 * len(residual)
            sigma2 = max((pilot_noise * count + ltf_noise * 8) / (count + 8), 1e-12)
        else:
            dof = len(plan.pilots) / (len(plan.pilots) - 2)
            sigma2 = max(np.mean(np.abs(np.concatenate(residual)) ** 2) * dof, 1e-12)
        result.sigma2 = sigma2

        # Report the SNR of the data tones. The fit takes two of the 2 N_p real degrees of freedom
        # of a symbol's residuals, and a traveling pilot of 1.5 carries more estimate noise than a
        # data point of unit power, so refer the pilot noise back to a data tone.
        count = len(plan.pilots)
        pilot_power = phy.pilot_values(plan, 0, traveling)[0] ** 2
        residual_power = np.mean(np.abs(np.concatenate(residual)) ** 2) * count / (count - 1)
        data_noise = residual_power * 1.5 / (1 + 0.5 * pilot_power)
        if two_pilots:
            data_noise = sigma2 * 1.5 / (1 + 0.5 * pilot_power)
        mean_weight = np.mean(np.concatenate([w for _, w in equalized]))
        result.snr_db = float(10 * np.log10(max(mean_weight / data_noise, 1e-12)))
        params = result.ldpc_params if fields["CODING"] else None
        if params is not None:
            # LDPC: no interleaver; point k of a symbol sits on data tone t(k)
            order = np.arange(n_cbps * copies)
            tone_order = ldpc.tone_map(plan.n_data, ldpc.D_TM[plan.width])
            equalized = [(values[tone_order], weights[tone_order])
                         for values, weights in equalized]
        llrs = []
        for values, weights in equalized:
            distance = np.abs(values[:, None] - points[None, :]) ** 2
            tone_llrs = np.zeros((len(values), bits_per_tone))
            for b in range(bits_per_tone):
                one = labels[:, b] == 1
                tone_llrs[:, b] = distance[:, one].min(axis=1) - distance[:, ~one].min(axis=1)
            tone_llrs *= (weights / sigma2)[:, None]
            symbol_llrs = tone_llrs.reshape(-1)[order]
            if copies > 1:
                symbol_llrs = phy.combine_repetition(symbol_llrs)
            llrs.append(symbol_llrs)
        decoded = len(equalized)
        if params is not None:
            result.ldpc_llrs = np.concatenate(llrs)
            coded, failed, complete = ldpc_decode(params, np.concatenate(llrs),
                                                  self.config.ldpc_iterations)
            result.ldpc_failed = failed
            bits = coding.descramble(coded)
        else:
            full = coding.depuncture(np.concatenate(llrs), rate, decoded * n_dbps)
            terminated = bool(fields["AGGREGATION"]) and lost_at is None
            bits = coding.descramble(coding.viterbi(full, terminated=terminated))

        # Cut the PSDU out and hand it to the MAC side
        if fields["AGGREGATION"]:
            if params is not None:
                psdu_length = (params.n_sym_init * n_dbps - phy.SERVICE_BITS) // 8
            else:
                psdu_length = (result.n_sym * n_dbps - phy.SERVICE_BITS - phy.TAIL_BITS) // 8
        else:
            psdu_length = fields["LENGTH"]
        # Drop the last decisions of a cut PPDU, because no tail settled them; an LDPC PPDU
        # keeps the information bits of its complete codewords
        if lost_at is not None:
            if params is not None:
                settled = complete - phy.SERVICE_BITS
            else:
                settled = decoded * n_dbps - phy.SERVICE_BITS - UNSETTLED_BITS
            psdu_length = min(psdu_length, max(0, settled) // 8)
        psdu = coding.bits_to_bytes(bits[phy.SERVICE_BITS:phy.SERVICE_BITS + 8 * psdu_length])
        result.psdu = psdu
        truncated = lost_at is not None
        if fields["AGGREGATION"]:
            # Every MPDU of an A-MPDU has one receiver address. Decide on the first MPDU when
            # the first delimiter has EOF set, as for an unaggregated PPDU. Otherwise decide on
            # the first MPDU of 10 bytes or more with a good FCS, which is delivered before its
            # FCS is known, so a foreign one goes out and ends the PPDU.
            decided = not self.config.ra_filter
            single = mac.first_delimiter_eof(psdu)
            for index, resync, ok, cut, mpdu in mac.parse_ampdu(psdu):
                if not decided and single and index == 0 and not resync and len(mpdu) >= 10:
                    decided = True
                    if not mac.receiver_address_check(mpdu, self.config.mac_address):
                        result.reason = "filtered"
                        return result, result.end
                result.mpdus.append(RxMpdu(index, True, resync, ok, cut, mpdu))
                if not decided and ok and len(mpdu) >= 10:
                    decided = True
                    if not mac.receiver_address_check(mpdu, self.config.mac_address):
                        result.reason = "filtered"
                        return result, result.end
        else:
            if self.config.ra_filter and len(psdu) >= 10 and not mac.receiver_address_check(
                    psdu, self.config.mac_address):
                result.reason = "filtered"
                return result, result.end
            if psdu:
                ok = coding.fcs_ok(psdu) and not truncated
                result.mpdus.append(RxMpdu(0, False, False, ok, truncated, psdu))
        if truncated:
            result.reason = "carrier_lost"
            return result, position
        result.reason = "good"
        return result, result.end
