# ---------------------------------------------------------------------------
# reference.py  Floating-point equalizer, Viterbi detector and SNR
# ---------------------------------------------------------------------------

import functools
import os
import sys

import numpy as np

import channel

TARGETS = {
    "pr4": (1.0, 0.0, -1.0, 0.0),
    "epr4": (1.0, 1.0, -1.0, -1.0),
}
EQ_TAPS = 10
MAIN_TAP = 4
DECISION_DELAY = MAIN_TAP - 1
STATES = 8
TRAIN_BITS = 40000


# ---------------------------------------------------------------------------
# Front end and interpolation
# ---------------------------------------------------------------------------

def undistort(config, samples):
    """Ideal front end: remove the known offset and asymmetry."""
    wave = samples.astype(np.float64) - config.dc_offset
    c = config.asymmetry / config.amplitude
    if c == 0:
        return wave
    root = np.sqrt(np.maximum(1.0 + 4.0 * c * wave, 0.0))
    return (root - 1.0) / (2.0 * c)


def interpolate_sinc(wave, times, half=32, beta=10.0):
    """Kaiser-windowed sinc interpolation, close to band-limited reconstruction."""
    times = np.asarray(times, dtype=np.float64)
    base = np.floor(times).astype(np.int64)
    offsets = np.arange(-half + 1, half + 1)
    index = np.clip(base[:, None] + offsets[None, :], 0, len(wave) - 1)
    distance = times[:, None] - (base[:, None] + offsets[None, :])
    window = np.kaiser(2 * half + 1, beta)
    weight = np.sinc(distance) * np.interp(distance, np.arange(-half, half + 1), window)
    return np.sum(wave[index] * weight, axis=1)


@functools.lru_cache(maxsize=1)
def farrow_taps():
    """Sub-filter taps h_j[m] of the timing unit, in samples, from their generator."""
    scripts = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts")
    if scripts not in sys.path:
        sys.path.insert(0, scripts)
    import gen_timing_tables as tables
    coef = tables.quantize(tables.design_farrow()).astype(np.float64)
    return coef / (1 << tables.COEF_FRAC), tables.FIRST_TAP


def interpolate_farrow(wave, times):
    """Cubic Farrow interpolation with the timing unit's sub-filters, in floating point.

    The sample at b + mu is ((v_3 mu + v_2) mu + v_1) mu + v_0, with
    v_j = sum h_j[m] x[b + first + m]. The taps roll off towards the ADC
    Nyquist frequency (about -11 dB of error on a tone at 0.45 cycles per
    sample), so a model that uses them follows the instance's interpolator
    rather than an ideal one.
    """
    coef, first = farrow_taps()
    times = np.asarray(times, dtype=np.float64)
    base = np.floor(times).astype(np.int64)
    mu = times - base
    index = np.clip(base[:, None] + first + np.arange(coef.shape[1])[None, :], 0, len(wave) - 1)
    window = np.asarray(wave, dtype=np.float64)[index]
    v = window @ coef.T
    return ((v[:, 3] * mu + v[:, 2]) * mu + v[:, 1]) * mu + v[:, 0]


def fast_length(count):
    """Smallest length from count up with no prime factor above 5."""
    length = count
    while True:
        rest = length
        for prime in (2, 3, 5):
            while rest % prime == 0:
                rest //= prime
        if rest == 1:
            return length
        length += 1


def interpolate_ideal(wave, times, factor=64, margin=4096):
    """Band-limited interpolation of the samples, flat up to the Nyquist frequency.

    The samples around the instants are upsampled by factor with a zero-padded
    FFT and the instants are read off the fine grid by cubic Lagrange
    interpolation. The piece is mirrored before the FFT so that its periodic
    extension has no step at the ends, and it reaches margin samples past the
    first and last instant so that the ends do not show. At instants margin
    samples or more inside the record, the error on a tone at 0.45 cycles per
    sample is below -120 dB.
    """
    wave = np.asarray(wave, dtype=np.float64)
    times = np.asarray(times, dtype=np.float64)
    if len(times) == 0:
        return np.zeros(0)

    # Piece of a length the FFT handles fast
    first = max(int(np.floor(times.min())) - margin, 0)
    last = min(int(np.ceil(times.max())) + margin + 1, len(wave))
    length = min(fast_length(last - first), len(wave))
    first = max(min(first, len(wave) - length), 0)
    piece = wave[first:first + length]

    # Fine grid
    mirrored = np.concatenate([piece, piece[::-1]])
    spectrum = np.fft.rfft(mirrored)
    spectrum[length] *= 0.5
    fine = np.fft.irfft(spectrum, n=factor * len(mirrored)) * factor

    # Cubic Lagrange between fine points
    position = (times - first) * factor
    base = np.floor(position).astype(np.int64)
    d = position - base
    weights = np.stack([-d * (d - 1.0) * (d - 2.0) / 6.0,
                        (d + 1.0) * (d - 1.0) * (d - 2.0) / 2.0,
                        -(d + 1.0) * d * (d - 2.0) / 2.0,
                        (d + 1.0) * d * (d - 1.0) / 6.0], axis=1)
    index = (base[:, None] + np.arange(-1, 3)[None, :]) % len(fine)
    return np.sum(fine[index] * weights, axis=1)


def t_samples(wave, times):
    """T-samples at the true instants, by band-limited interpolation.

    The receiver keeps its own interpolator rather than the instance's
    polynomial one, so a comparison with the instance shows that one's loss.
    """
    return interpolate_sinc(wave, np.asarray(times, dtype=np.float64))


# ---------------------------------------------------------------------------
# Partial-response target
# ---------------------------------------------------------------------------

def target_taps(target):
    if isinstance(target, str):
        return np.array(TARGETS[target], dtype=np.float64)
    return np.asarray(target, dtype=np.float64)


def ideal_output(bits, target):
    """Noiseless target output y(k) = sum g(i) * b(k - i) with bits mapped to +-1."""
    taps = target_taps(target)
    nrz = 2.0 * np.asarray(bits, dtype=np.float64) - 1.0
    out = np.zeros_like(nrz)
    for i, tap in enumerate(taps):
        out[i:] += tap * nrz[:len(nrz) - i]
    return out


# ---------------------------------------------------------------------------
# Equalizer
# ---------------------------------------------------------------------------

def _tap_matrix(x, delay, taps=EQ_TAPS):
    """Row k holds x(k + delay - i) for i = 0 to taps - 1, zero outside."""
    count = len(x)
    padded = np.concatenate([np.zeros(taps), x, np.zeros(taps)])
    rows = np.arange(count)[:, None] + delay - np.arange(taps)[None, :] + taps
    return padded[rows]


def train_equalizer(x, bits, target, delays=range(2, 9), skip=16):
    """Least-squares (converged LMS) taps and the best decision delay."""
    desired = ideal_output(bits, target)
    best = None
    for delay in delays:
        matrix = _tap_matrix(x, delay)
        taps, *_ = np.linalg.lstsq(matrix[skip:-skip], desired[skip:-skip], rcond=None)
        error = matrix[skip:-skip] @ taps - desired[skip:-skip]
        mse = float(np.mean(error ** 2))
        if best is None or mse < best[0]:
            best = (mse, delay, taps)
    return best[2], best[1]


def equalize(x, taps, delay):
    return _tap_matrix(x, delay, len(taps)) @ taps


def lms_equalize(x, bits, target, taps, delay, step=0.01, block=channel.LANES):
    """Block LMS from the given taps, as a check of the converged solution.

    The step is normalized by the input power, the taps and the block size.
    """
    desired = ideal_output(bits, target)
    matrix = _tap_matrix(x, delay, len(taps))
    taps = np.array(taps, dtype=np.float64)
    step = step / (float(np.mean(np.asarray(x) ** 2)) * len(taps) * block)
    out = np.zeros(len(x))
    for start in range(0, len(x) - block + 1, block):
        rows = matrix[start:start + block]
        out[start:start + block] = rows @ taps
        error = out[start:start + block] - desired[start:start + block]
        taps -= step * rows.T @ error
    return out, taps


# ---------------------------------------------------------------------------
# Viterbi detector
# ---------------------------------------------------------------------------

def _trellis(target):
    """Predecessors and branch levels per next state.

    State s holds b(k-1) in bit 0, b(k-2) in bit 1 and b(k-3) in bit 2.
    """
    taps = target_taps(target)
    sign = lambda bit: 2.0 * bit - 1.0
    next_state = np.arange(STATES)
    pred = [(next_state >> 1) | (choice << 2) for choice in (0, 1)]
    levels = []
    for p in pred:
        bit = next_state & 1
        level = (taps[0] * sign(bit) + taps[1] * sign(p & 1)
                 + taps[2] * sign((p >> 1) & 1) + taps[3] * sign((p >> 2) & 1))
        levels.append(level)
    return pred, levels


def viterbi(y, target, block=1024, margin=128):
    """Decisions for every sample of y, in batched overlapping windows.

    Windows are far longer than the survivor depth the target needs, so the
    result equals a whole-sequence Viterbi for practical purposes.
    """
    y = np.asarray(y, dtype=np.float64)
    count = len(y)
    if count == 0:
        return np.zeros(0, dtype=np.uint8)
    (pred0, pred1), (level0, level1) = _trellis(target)
    windows = (count + block - 1) // block
    length = block + 2 * margin
    padded = np.zeros(windows * block + 2 * margin)
    valid = np.zeros_like(padded, dtype=bool)
    padded[margin:margin + count] = y
    valid[margin:margin + count] = True
    starts = np.arange(windows) * block
    frame = padded[starts[:, None] + np.arange(length)[None, :]]
    frame_valid = valid[starts[:, None] + np.arange(length)[None, :]]

    metric = np.zeros((windows, STATES))
    survivors = np.zeros((length, windows, STATES), dtype=bool)
    for k in range(length):
        sample = frame[:, k:k + 1]
        live = frame_valid[:, k:k + 1]
        cost0 = metric[:, pred0] + np.where(live, (sample - level0) ** 2, 0.0)
        cost1 = metric[:, pred1] + np.where(live, (sample - level1) ** 2, 0.0)
        choose = cost1 < cost0
        metric = np.where(choose, cost1, cost0)
        metric -= metric.min(axis=1, keepdims=True)
        survivors[k] = choose

    state = metric.argmin(axis=1)
    decided = np.zeros((windows, length), dtype=np.uint8)
    rows = np.arange(windows)
    for k in range(length - 1, -1, -1):
        decided[:, k] = state & 1
        choice = survivors[k, rows, state]
        state = (state >> 1) | (choice.astype(np.int64) << 2)
    return decided[:, margin:margin + block].reshape(-1)[:count]


# ---------------------------------------------------------------------------
# Measurements
# ---------------------------------------------------------------------------

def snr_db(y, bits, target):
    desired = ideal_output(bits, target)
    energy = float(np.sum(desired ** 2))
    error = float(np.sum((y - desired) ** 2))
    return 10.0 * np.log10(energy / error), energy, error


class Reference:
    """Floating-point receiver with ideal timing and a converged equalizer."""

    def __init__(self, config, wave_samples, target):
        self.config = config
        self.wave = undistort(config, wave_samples)
        self.target = target

    def receive(self, bits, times, phase=None):
        """Equalized samples, decisions and errors for bits at the given centres.

        The equalizer is trained by least squares on the first TRAIN_BITS
        bits, which is where LMS converges, at the decision delay main_tap - 1
        of the instance. With phase None the best of eight sampling phases in
        [-0.5 T, 0.5 T) is taken.
        """
        span = np.asarray(bits, dtype=np.uint8)
        period_samples = self.config.bit_period
        phases = np.arange(-4, 4) / 8.0 if phase is None else [phase]
        best = None
        for trial in phases:
            x = t_samples(self.wave, np.asarray(times) + trial * period_samples)
            taps, delay = train_equalizer(x[:TRAIN_BITS], span[:TRAIN_BITS], self.target,
                                          delays=(DECISION_DELAY,))
            y = equalize(x, taps, delay)
            error = y - ideal_output(span, self.target)
            mse = float(np.mean(error[16:-16] ** 2))
            if best is None or mse < best[0]:
                best = (mse, trial, taps, delay, y, x)
        _, phase, taps, delay, y, x = best
        decided = viterbi(y, self.target)
        return {
            "phase": phase,
            "taps": taps,
            "delay": delay,
            "x": x,
            "y": y,
            "decided": decided,
            "errors": (decided != span).astype(np.uint8),
            "bits": span,
        }
