# ---------------------------------------------------------------------------
# timing_fit.py  Least-squares zero-phase start in floating point
# ---------------------------------------------------------------------------

from dataclasses import dataclass, field

import numpy as np

# ---------------------------------------------------------------------------
# Fit parameters
# ---------------------------------------------------------------------------
WINDOW = 16
MAX_WINDOWS = 32
FIRST_CORRECTION = 2
SLOPE_LIMIT = 2.0 ** -9 + 2.0 ** -12
SPAN_CYCLES = 10
STEP_DELAY = 3

# Reset value of TR_FIT
FIT_START = 8
FIT_LEN = 240

# Larger folded tone sum of a usable window
WEAK_TONE = 128

# Harmonic bias share in quarters, with the T in samples from which each applies
SHARE_FROM = (1.41, 1.51, 1.61, 1.74)
SHARE_PW50 = 2.0


# ---------------------------------------------------------------------------
# Window phase
# ---------------------------------------------------------------------------
def wrap(value):
    """Wrap to [-0.5, 0.5)."""
    return (np.asarray(value, dtype=np.float64) + 0.5) % 1.0 - 0.5


def tone(values, tones):
    """I + jQ of a window: I from tone indices 0 and 2, Q from 1 and 3, the second negated."""
    values = np.asarray(values, dtype=np.float64)
    tones = np.asarray(tones, dtype=np.int64) % 4
    return complex(np.sum(values * (1j ** tones)))


def tone_phase(z):
    """Sampling error in T of a window's phasor, folded to one quadrant, late positive."""
    angle = np.degrees(np.angle(z)) % 90.0
    return (45.0 - angle) / 90.0


_BIAS = {}


def bias_curve():
    """Measured against true sampling phase of the 2T preamble at PW50 = 2 T.

    The third harmonic of the 1100 preamble aliases onto the tone at
    T-spaced sampling and bends the measured phase.
    """
    if "curve" not in _BIAS:
        bits = np.array([1, 1, 0, 0] * 64, dtype=float)
        nrz = 2.0 * bits - 1.0
        step = np.zeros_like(nrz)
        step[1:] = (nrz[1:] - nrz[:-1]) / 2.0
        where = np.nonzero(step)[0]
        edges = where - 0.5
        true = np.linspace(-0.5, 0.5, 2001)
        index = np.arange(4)
        measured = []
        for tau in true:
            t = 128 + index + tau
            y = (step[where][None, :]
                 / (1.0 + (2.0 * (t[:, None] - edges[None, :]) / SHARE_PW50) ** 2)).sum(axis=1)
            measured.append(tone_phase(tone(y, index)))
        measured = np.unwrap(np.array(measured) * 2 * np.pi) / (2 * np.pi)
        measured -= np.round(measured[len(true) // 2])
        _BIAS["curve"] = (measured, true)
    return _BIAS["curve"]


def bias_share(step):
    """Share of the harmonic bias removed at a step of `step` samples a T."""
    if step is None:
        return 0.0
    return sum(step >= t for t in SHARE_FROM) / 4.0


def folded(z):
    """(x, y) of a phasor turned into the first quadrant, negations as one's complements."""
    i, q = z.real, z.imag
    if i >= 0 and q >= 0:
        return i, q
    if i < 0 and q >= 0:
        return q, -i - 1
    if i < 0:
        return -i - 1, -q - 1
    return -q - 1, i


def window_phase(values, tones, goal, step=None):
    """Sampling error of one window in T against the goal, or None for a weak tone."""
    z = tone(values, tones)
    if max(folded(z)) < WEAK_TONE:
        return None
    measured = tone_phase(z)
    share = bias_share(step)
    if share:
        curve, true = bias_curve()
        measured = measured + share * (np.interp(measured, curve, true) - measured)
    return float(wrap(measured - goal))


def window_phis(samples, corrections, goal, step=None, skips=None):
    """phi(j) in T of every window of the fit, unwrapped, NaN for a weak window.

    samples holds the T-sample values of the windows in order, and
    corrections c(x) = x + k(x) - t(x) / nco_step at each of them, in T,
    where k(x) counts the T-instants skipped up to and including the block
    of x. The NCO placed the T-instant that much earlier than the
    free-running one, and a skip leaves c(x) on the same turn. skips gives
    k(x) per T-sample, which also advances its tone index, none if left
    out. step (nco_step in samples) sets the harmonic bias share, none if
    left out. The arctangent table and the reciprocal of nco_step are
    taken exact.
    """
    samples = np.asarray(samples, dtype=np.float64)
    corrections = np.asarray(corrections, dtype=np.float64)
    if skips is None:
        skips = np.zeros(len(samples), dtype=np.int64)
    tones = np.arange(len(samples)) + np.asarray(skips, dtype=np.int64)
    count = len(samples) // WINDOW
    phis = np.full(count, np.nan)
    previous = None
    for j in range(count):
        part = slice(WINDOW * j, WINDOW * (j + 1))
        measured = window_phase(samples[part], tones[part], goal, step)
        if measured is None:
            continue
        phi = measured + float(np.mean(corrections[part]))
        base = 0.0 if previous is None else previous
        phis[j] = base + float(wrap(phi - base))
        previous = phis[j]
    return phis


# ---------------------------------------------------------------------------
# Line
# ---------------------------------------------------------------------------
def line(phis):
    """Least-squares line through the usable phi(j): (value at the first, slope a window).

    Usable windows are numbered in their order and taken as 16 T-samples
    apart, weak windows between them left out.
    """
    phis = np.asarray(phis, dtype=np.float64)
    usable = phis[~np.isnan(phis)]
    if len(usable) < FIRST_CORRECTION + 1:
        return None
    slope, value = np.polyfit(np.arange(len(usable), dtype=np.float64), usable, 1)
    return float(value), float(slope)


def sums_line(phis):
    """The same line from S0 and S1 with the constants of N windows, j = 0 to N - 1."""
    phis = np.asarray(phis, dtype=np.float64)
    n = len(phis)
    j = np.arange(n)
    s0 = float(np.sum(phis))
    s1 = float(np.sum(j * phis))
    slope = (12.0 * s1 - 6.0 * (n - 1) * s0) / (n * (n * n - 1.0))
    value = s0 / n - slope * (n - 1) / 2.0
    return value, slope


# ---------------------------------------------------------------------------
# T-instants of a gate
# ---------------------------------------------------------------------------
@dataclass
class Correction:
    window: int
    sample: int
    cycle: int
    value: float
    applied: float
    slope: float
    skipped: bool
    clamped: bool = False
    lands: bool = True


@dataclass
class Instants:
    """T-instants of a gate as the instance takes them, in ADC sample periods."""

    times: np.ndarray
    phis: np.ndarray
    corrections: list = field(default_factory=list)
    fit_end: int = 0
    shift: int = 0
    margin: float = 0.5


def true_error(times, true):
    """Error of each instant against the nearest true T-instant, in T, late positive."""
    times = np.asarray(times, dtype=np.float64)
    index = np.clip(np.searchsorted(true, times) - 1, 0, len(true) - 2)
    period = true[index + 1] - true[index]
    return wrap((times - true[index]) / period)


def ideal_measure(true):
    """Window phase read without noise or harmonic bias.

    T-sample k of tone index i is taken against true T-instant i plus a
    fixed offset (`ticks`), and its error turns the 1/(4T) tone by a
    quarter turn a T, so the window reads the angle of the mean phasor
    folded to one quadrant, as the tone sums do.
    """
    def measure(times, ticks):
        errors = (np.asarray(times) - true[ticks]) / (true[ticks + 1] - true[ticks])
        z = np.mean(np.exp(0.5j * np.pi * errors))
        return float(wrap(np.angle(z) / (0.5 * np.pi)))
    return measure


def gate_instants(start, end, step, true, fit_start=FIT_START, fit_len=FIT_LEN,
                  span=SPAN_CYCLES, weak=(), measure=None, enable=True):
    """T-instants from a gate's first sample `start` to its end `end` (both in samples).

    The NCO runs at `step` samples a T-sample from the gate's first sample
    and the fit corrects its phase after every usable window from the
    third, in the cycle `span` cycles after the one holding the window's
    last T-sample, and its step STEP_DELAY cycles later. `true` holds the
    channel's T-instants, from which the windows read their phase unless
    `measure` (window times and true indices to phase in T) is given.
    Windows listed in `weak` have no usable tone. The correction in force
    is c(x) = x + k(x) - t(x) / nco_step, with k(x) the T-instants skipped
    up to and including the block of x.

    A move that would leave P + D below zero skips one T-instant while it
    lands on the windows, that is while the T-sample index of the cycle
    before it, plus eight, lies below fit_start + 16 N. A later move clamps
    the first T-instant of its block to the block start instead, and the
    later T-instants keep the full move. A skip advances the tone index of
    the later T-samples by one.

    After the last correction the T-samples sit on the true T-instants
    nearest the corrected NCO, which gives `shift`, the true index less the
    T-sample index. `margin` is the smallest distance in T of a decision
    from the point where it would change the count: a skip, the branch of
    the first phase, the nearest true T-instant and the T-instant nearest
    the gate end. The loop, which runs from 12 cycles after the last
    correction, is taken to hold the T-samples on the true T-instants.
    """
    true = np.asarray(true, dtype=np.float64)
    measure = measure or ideal_measure(true)
    count = min(fit_len // WINDOW, MAX_WINDOWS) if enable else 0
    last_window = fit_start + WINDOW * count
    origin = int(np.argmin(np.abs(true - start)))
    times = []
    ticks = []
    phis = []
    corrections = []
    pending = []
    steps = []
    margin = 0.5
    t = float(start)
    rate = float(step)
    skips = 0
    k = 0
    cycle_first = {}
    clamp_next = None

    def in_force(index, at, skipped):
        return (start + (index + skipped) * step - at) / step

    while True:
        cycle = int(np.floor(t / 8.0))

        # Step of a correction three cycles on
        while steps and cycle >= steps[0][0]:
            rate = steps.pop(0)[1]

        # Correction landing in this T-sample's cycle
        if pending and cycle >= pending[0][0]:
            landing, window, fit = pending.pop(0)
            centre = fit_start + WINDOW * window + 7.5
            value = fit[0] + fit[1] * (fit[2] - 1 + (k - centre) / WINDOW)
            slope = float(np.clip(fit[1] / WINDOW, -SLOPE_LIMIT, SLOPE_LIMIT))
            difference = float(wrap(value - in_force(k, t, skips)))
            phase = t - 8.0 * cycle
            moved = phase - difference * step
            lands = cycle_first.get(cycle - 1, k) + 8 < last_window
            skipped = lands and moved < 0
            clamped = not lands and moved < 0
            if lands:
                margin = min(margin, abs(moved) / step)
            if skipped:
                moved += rate
                skips += 1
            if clamped:
                t = 8.0 * cycle
                clamp_next = t + moved + rate
            else:
                t = 8.0 * cycle + moved
            steps.append((cycle + STEP_DELAY, step * (1.0 - slope)))
            corrections.append(Correction(window, k, cycle, value, in_force(k, t, skips), slope,
                                          skipped, clamped, lands))
        if t >= end:
            break
        times.append(t)
        ticks.append(origin + k + skips)
        cycle_first.setdefault(cycle, k)

        # Window end
        if fit_start <= k < last_window and (k - fit_start) % WINDOW == WINDOW - 1:
            window = (k - fit_start) // WINDOW
            first = k - WINDOW + 1
            if window not in weak:
                held = np.asarray(times[first:])
                index = np.arange(first, k + 1)
                measured = measure(held, np.asarray(ticks[first:]))
                advance = np.asarray(ticks[first:]) - origin - index
                phi = measured + float(np.mean(in_force(index, held, advance)))
                if phis:
                    phi = phis[-1] + float(wrap(phi - phis[-1]))
                else:
                    margin = min(margin, 0.5 - abs(measured))
                    phi = float(wrap(phi))
                phis.append(phi)
                if len(phis) > FIRST_CORRECTION:
                    fit = line(phis)
                    pending.append((cycle + span, window, (fit[0], fit[1], len(phis))))
        k += 1
        t = t + rate if clamp_next is None else clamp_next
        clamp_next = None

    # Loop tracking after the fit
    times = np.asarray(times)
    fit_end = corrections[-1].sample if corrections else len(times)
    shift = 0
    if corrections and fit_end < len(times):
        error = (times[fit_end] - true) / np.median(np.diff(true))
        nearest = int(np.argmin(np.abs(error)))
        margin = min(margin, 0.5 - abs(float(error[nearest])))
        shift = nearest - fit_end
        tail = true[fit_end + shift:]
        tail = tail[tail < end]
        times = np.concatenate([times[:fit_end], tail])
    if len(times):
        margin = min(margin, (end - times[-1]) / step, (times[-1] + step - end) / step)
    return Instants(times=times, phis=np.asarray(phis), corrections=corrections,
                    fit_end=fit_end, shift=shift, margin=float(margin))
