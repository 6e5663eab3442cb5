# ---------------------------------------------------------------------------
# calibrate.py  Front-end gain and equalizer taps from the channel
# ---------------------------------------------------------------------------

from dataclasses import dataclass, replace

import numpy as np

import channel
import reference

FE_UNITY = 256
FE_SCALE = 4.0
TAP_UNITY = 256
TAP_MIN = -512
TAP_MAX = 511
MAIN_TAP = reference.MAIN_TAP
TAPS = 10


@dataclass
class Calibration:
    fe_gain: int
    agc_target: int
    taps: list
    delay: int
    preamble_mean: float
    snr_db: float


def causal_matrix(x, delay, taps=TAPS):
    """Row k holds x(k + delay - i) for tap i, so y(k + delay) = sum c(i) x(k + delay - i).

    This is the filter y(n) = sum c(i) * x(n - i), with output n deciding the
    bit written at T-sample n - delay.
    """
    return reference._tap_matrix(x, delay, taps)


def sampling_instant(levels):
    """T-instant of a target in bits from the cell centre: 0 or -0.5.

    The preamble 1100 through the target has the phasor I = g0 - g1 - g2 + g3,
    Q = g0 + g1 - g2 - g3. The instants sit at the cell centres when the
    smaller magnitude is at least 53/128 of the larger, else on the leading
    transitions.
    """
    g0, g1, g2, g3 = levels
    i_part = abs(g0 - g1 - g2 + g3)
    q_part = abs(g0 + g1 - g2 - g3)
    if max(i_part, q_part) == 0 or 128 * min(i_part, q_part) >= 53 * max(i_part, q_part):
        return 0.0
    return -0.5


def calibrate(config, levels, preamble=256, bits=12000, seed=5):
    """FE_GAIN, AGC target, EQ taps and decision delay for the channel and target.

    The front-end output is FE_SCALE * gain * ADC sample. Taps are fitted by
    least squares for the decision delay main_tap - 1 that the interface
    gives for taps centred on the main tap. The gain then makes the main tap
    exactly one, the value the equalizer holds fixed.
    """
    base = replace(config, noise_rms=0.0, jitter_rms=0.0, asymmetry=0.0, dc_offset=0.0,
                   freq_offset=0.0, seed=seed)
    track = channel.Track(base)
    cycles = int(bits * base.bit_period / channel.LANES)
    info = track.gate("prbs15", cycles=cycles, preamble=preamble)
    total = track.total_cycles(64)
    clean = channel.readback(base, track.bits(), track.bit_times(), total * channel.LANES)

    span = slice(info.data_bit, info.data_end_bit)
    times = track.bit_times()[span] + sampling_instant(levels) * base.bit_period
    x = FE_SCALE * reference.interpolate_sinc(clean, times)
    desired = reference.ideal_output(track.bits()[span], np.asarray(levels, dtype=np.float64))
    delay = MAIN_TAP - 1
    matrix = causal_matrix(x, delay)[32:-32]
    taps, *_ = np.linalg.lstsq(matrix, desired[32:-32], rcond=None)
    gain = taps[MAIN_TAP]
    taps = taps / gain

    pre_first = int(np.ceil(track.bit_times()[info.first_sample_bit]))
    pre_last = int(np.floor(track.bit_times()[info.sync_bit - 16]))
    preamble_mean = float(np.mean(np.abs(clean[pre_first:pre_last])))

    fe_gain = int(round(FE_UNITY * gain))
    agc_target = int(round(FE_SCALE * preamble_mean * fe_gain / FE_UNITY))
    codes = [int(np.clip(round(TAP_UNITY * t), TAP_MIN, TAP_MAX)) for t in taps]

    matrix = causal_matrix(x * fe_gain / FE_UNITY, delay)
    y = matrix @ (np.asarray(codes) / TAP_UNITY)
    error = (y - desired)[64:-64]
    snr = 10.0 * np.log10(np.sum(desired[64:-64] ** 2) / np.sum(error ** 2))
    return Calibration(fe_gain=fe_gain, agc_target=agc_target, taps=codes, delay=delay,
                       preamble_mean=preamble_mean, snr_db=float(snr))


def dc_loop(samples, shift=12, lag=2):
    """Offset estimate of the front end for every sample, in quarter ADC steps.

    Each cycle the estimate adds 2^-shift of the sum of the eight corrected
    samples of `lag` cycles before, as the Sample Path Arithmetic document
    gives it. The loop starts from zero at the first line of the stimulus.
    """
    cycles = len(samples) // channel.LANES
    quarter = FE_SCALE * samples[:cycles * channel.LANES].reshape(cycles, channel.LANES)
    estimate = 0.0
    applied = np.zeros(cycles)
    sums = np.zeros(cycles)
    for c in range(cycles):
        applied[c] = np.floor(estimate)
        sums[c] = np.sum(np.clip(quarter[c] - applied[c], -512, 511))
        if c >= lag:
            estimate += sums[c - lag] * 2.0 ** -shift
    return np.repeat(applied, channel.LANES)


def frontend(samples, gain, dc=0.0, asym=0):
    """Front-end output of the Sample Path Arithmetic document, in integers.

    dc is the offset estimate in quarter ADC steps, asym the FE_ASYM code and
    gain the FE_GAIN code.
    """
    x = np.clip(FE_SCALE * samples.astype(np.float64) - np.rint(dc), -512, 511)
    y = np.clip(x + np.floor(asym * x * x / 2.0 ** 18 + 0.5), -1024, 1023)
    return np.clip(np.floor(y * gain / FE_UNITY + 0.5), -512, 511)


def fit_gate(samples, bit_times, bits, levels, delay, skip=200, dc=0.0, asym=0,
             interpolate=reference.interpolate_farrow):
    """Least-squares taps for one gate of ADC samples, and the SNR they give.

    interpolate(wave, times) takes the T-samples of the front-end output at
    bit_times. reference.interpolate_ideal gives a band-limited reference, and
    the default follows the timing unit's sub-filters. The taps are fitted on
    those T-samples, and the SNR is the one snr_with gives for them.
    """
    levels = np.asarray(levels, dtype=np.float64)
    desired = reference.ideal_output(bits, levels)
    unity = frontend(samples, FE_UNITY, dc, asym)
    x = interpolate(unity, bit_times)
    matrix = causal_matrix(x, delay)[skip:-skip]
    taps, *_ = np.linalg.lstsq(matrix, desired[skip:-skip], rcond=None)
    gain = taps[MAIN_TAP]
    fe_gain = int(round(FE_UNITY * gain))
    codes = [int(np.clip(round(TAP_UNITY * t / gain), TAP_MIN, TAP_MAX)) for t in taps]
    return fe_gain, codes, snr_with(samples, bit_times, bits, levels, delay, fe_gain, codes,
                                    skip, dc, asym, interpolate)


def equalized(samples, bit_times, delay, fe_gain, codes, dc=0.0, asym=0,
              interpolate=reference.interpolate_farrow):
    """Equalizer output of the instance's words at bit_times.

    The front-end output, the T-samples that interpolate takes and y are
    rounded to integers and saturated to the ranges of the instance's words.
    """
    fe = frontend(samples, fe_gain, dc, asym)
    t_samples = np.clip(np.rint(interpolate(fe, bit_times)), -512, 511)
    return np.clip(np.rint(causal_matrix(t_samples, delay) @ (np.asarray(codes) / TAP_UNITY)),
                   -512, 511)


def snr_with(samples, bit_times, bits, levels, delay, fe_gain, codes, skip=200, dc=0.0,
             asym=0, interpolate=reference.interpolate_farrow):
    """SNR of a gate equalized with the given gain and taps.

    The front-end output, the T-samples and the equalizer output are rounded
    to integers and saturated to the ranges of the instance's words, and the
    T-samples are interpolate's. ENERGY sums yhat^2 and MSE sums
    e^2 = (y - yhat)^2 over the data bits from skip to the eighth last.
    """
    desired = reference.ideal_output(bits, np.asarray(levels, dtype=np.float64))
    y = equalized(samples, bit_times, delay, fe_gain, codes, dc, asym, interpolate)
    error = (y - desired)[skip:-8]
    return float(10.0 * np.log10(np.sum(desired[skip:-8] ** 2) / np.sum(error ** 2)))
