#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# gen_timing_tables.py  Constant tables of the timing unit
# ---------------------------------------------------------------------------
#
# Writes rtl/timing/wgx_timing_coef_pkg.sv, the zero-phase start's fit tables
# in rtl/timing/wgx_timing_fit_pkg.sv and the averager's sharpening gains in
# rtl/averager/wgx_avg_gain_pkg.sv. Run from the repository root:
#   python3 scripts/gen_timing_tables.py [--check | --study]
# With --check the files are compared with the committed ones instead. With
# --study the error of other sub-filter structures, the share of each
# readback band and the white-noise gain are printed, and nothing is written.

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np

SAMPLE_RATE_GSPS = 3.84
PW50_BITS = 2.0

# Design rates in Gb/s with their weights. The top rate is 3.6 Gb/s with a
# frequency offset of +0.2 %, where the error is largest.
DESIGN_RATES = ((3.6072, 10.0), (2.7, 1.0), (1.92, 1.0))
REPORT_RATES = (3.6072, 3.6, 3.3, 3.0, 2.7, 2.4, 2.3, 2.1, 1.92)

TAPS = 12
FIRST_TAP = -5
ORDER = 4
COEF_W = 13
COEF_FRAC = 10

# Harmonics of the error in mu that are followed to their T-frequency
HARMONICS = 4
FREQ_POINTS = 600
MU_POINTS = 64
FREQ_GRID = (np.arange(FREQ_POINTS) + 0.5) / (2 * FREQ_POINTS)
MU_GRID = (np.arange(MU_POINTS) + 0.5) / MU_POINTS

# Structures of the study as (taps, polynomial order + 1, mu segments), and
# the readback bands, in cycles per sample, that its error is split into
STUDY_SHAPES = ((12, 4, 1), (12, 4, 2), (12, 7, 1), (16, 4, 1), (24, 4, 1), (48, 4, 1))
STUDY_BANDS = ((0.0, 0.3), (0.3, 0.4), (0.4, 0.45), (0.45, 0.5))
STUDY_NOISE_FREQS = (0.30, 0.35, 0.40, 0.45, 0.48, 0.50)
STUDY_NOISE_MUS = (0.0, 0.125, 0.25, 0.375, 0.5)

RECIP_ENTRIES = 256
RECIP_W = 17
BIAS_W = 12
STEP_FRAC = 28
BLEND_STEPS = 4

# Sharpening gain bins: 1/64 T wide from T = 1, the gain in 1/64 at phases = 4
GAIN_FIRST_STEP = 1 << STEP_FRAC
GAIN_BIN_BITS = STEP_FRAC - 6
GAIN_BINS = 16
GAIN_W = 4
GAIN_PHASES = 4
GAIN_SCALE = 64
GAIN_POINTS = 200
GAIN_PERIODS_PER_BIN = 8
GAIN_ZERO_UP_TO = 4.0

# Zero-phase start fit: arctangent table on the normalized phasor and the
# per-n constants of the least-squares line
FIT_IA_BITS = 5
FIT_IB_BITS = 7
FIT_MAG_W = 16
FIT_WINDOWS = 32
FIT_CONST_W = 28
FIT_VALUE_FRAC = 24
FIT_SLOPE_FRAC = 30

OUTPUT = Path("rtl/timing/wgx_timing_coef_pkg.sv")
FIT_OUTPUT = Path("rtl/timing/wgx_timing_fit_pkg.sv")
GAIN_OUTPUT = Path("rtl/averager/wgx_avg_gain_pkg.sv")


# ---------------------------------------------------------------------------
# Farrow sub-filters
# ---------------------------------------------------------------------------
def readback_power(freq, period):
    """Power of random NRZ readback at freq cycles per sample, PW50/T fixed."""
    z = np.exp(-2j * np.pi * freq * period)
    return np.exp(-2 * np.pi * PW50_BITS * period * np.abs(freq)) * np.abs(1 - z) ** 2


def epr4_power(nu):
    z = np.exp(-2j * np.pi * nu)
    return np.abs(1 + z - z ** 2 - z ** 3) ** 2


def equalizer_power(nu, period):
    """EPR4 over the T-sampled readback, every image of the sample band folded in."""
    folded = np.abs(nu - np.round(nu))
    sampled = np.zeros_like(folded)
    for image in range(-4, 5):
        freq = (folded + image) / period
        sampled += np.where(np.abs(freq) <= 0.5, readback_power(freq, period), 0.0)
    return epr4_power(folded) / np.maximum(sampled, 1e-12)


def error_terms(period, taps=TAPS, first_tap=FIRST_TAP, order=ORDER, segments=1):
    """Rows, wanted values, weights and tone frequencies of the EPR4-weighted error.

    The T-instants sweep mu, so the error of a tone at f is a periodic
    function of mu. Its harmonic n lands at T-frequency (f + n) * T, where
    the equalizer weights it, so every harmonic is a row of its own. The
    weights are normalized to the equalized signal power. With segments
    above one, each equal part of the mu range has its own polynomial in
    the local fraction.
    """
    freq = FREQ_GRID
    mus = MU_GRID
    phasor = np.exp(2j * np.pi * np.outer(freq, np.arange(taps) + first_tap))
    power = readback_power(freq, period)
    signal = np.sum(power * equalizer_power(freq * period, period))
    rows, wanted, weights = [], [], []
    for n in range(-HARMONICS, HARMONICS + 1):
        tone = np.exp(-2j * np.pi * np.outer(freq + n, mus))
        moments = []
        for segment in range(segments):
            inside = np.floor(mus * segments) == segment
            local = mus * segments - segment
            moments += [(inside * local ** j * tone).mean(axis=1) for j in range(order)]
        moments = np.stack(moments, axis=1)
        rows.append((moments[:, :, None] * phasor[:, None, :]).reshape(FREQ_POINTS, -1))
        wanted.append(np.full(FREQ_POINTS, 1.0 if n == 0 else 0.0))
        weights.append(power * equalizer_power((freq + n) * period, period) / signal)
    tones = np.tile(freq, 2 * HARMONICS + 1)
    return np.vstack(rows), np.concatenate(wanted), np.concatenate(weights), tones


def fit_farrow(rates, taps=TAPS, first_tap=FIRST_TAP, order=ORDER, segments=1):
    """Weighted least-squares fit of x(b + mu) = sum_j mu^j sum_m h[j][m] x[b + m].

    The fit is held exact at DC: the taps of h[0] sum to one and those of
    the higher orders to zero, so a constant input comes out unchanged at
    every mu.
    """
    gram = 0.0
    right = 0.0
    for rate, share in rates:
        a, b, w, _ = error_terms(SAMPLE_RATE_GSPS / rate, taps, first_tap, order, segments)
        root = np.sqrt(share * w)
        a = a * root[:, None]
        b = b * root
        a = np.vstack([a.real, a.imag])
        b = np.concatenate([b.real, b.imag])
        gram = gram + a.T @ a
        right = right + a.T @ b
    ridge = 1e-12 * np.trace(gram) / gram.shape[0]
    size = segments * order * taps
    blocks = segments * order
    sums = np.kron(np.eye(blocks), np.ones(taps))
    wanted = np.tile(np.eye(order)[0], segments)
    system = np.block([[gram + ridge * np.eye(size), sums.T],
                       [sums, np.zeros((blocks, blocks))]])
    return np.linalg.solve(system, np.concatenate([right, wanted]))[:size]


def design_farrow():
    """The sub-filters of the unit, fitted at the design rates."""
    return fit_farrow(DESIGN_RATES).reshape(ORDER, TAPS)


def band_errors(h, period, taps=TAPS, first_tap=FIRST_TAP, order=ORDER, segments=1):
    """Error in dB over the equalized signal power, in total and per band."""
    a, b, w, tones = error_terms(period, taps, first_tap, order, segments)
    error = w * np.abs(a @ h.reshape(-1) - b) ** 2
    shares = [error[(tones >= low) & (tones < high)].sum() for low, high in STUDY_BANDS]
    return 10 * np.log10(error.sum()), [10 * np.log10(max(e, 1e-30)) for e in shares]


def error_db(h, period):
    """EPR4-weighted interpolation error over the equalized signal power."""
    return band_errors(h, period)[0]


def study(coef):
    """Prints the error of other structures, and the band shares and noise gain of the unit's."""
    rates = "".join(f"{rate:7.2f}" for rate in REPORT_RATES)
    print("EPR4-weighted interpolation error in dB at each rate in Gb/s, fitted with")
    print("every rate weighted alike (the unit's row: its quantized taps)")
    print()
    print(f"{'Taps':>4} {'Order':>5} {'Parts':>5}  {rates}")
    print(f"{TAPS:4d} {ORDER - 1:5d} {1:5d}  "
          + "".join(f"{error_db(coef, SAMPLE_RATE_GSPS / rate):7.1f}" for rate in REPORT_RATES)
          + "  unit")
    same = tuple((rate, 1.0) for rate in REPORT_RATES)
    for taps, order, segments in STUDY_SHAPES:
        first_tap = 1 - taps // 2
        h = fit_farrow(same, taps, first_tap, order, segments)
        errors = [band_errors(h, SAMPLE_RATE_GSPS / rate, taps, first_tap, order, segments)[0]
                  for rate in REPORT_RATES]
        print(f"{taps:4d} {order - 1:5d} {segments:5d}  " + "".join(f"{e:7.1f}" for e in errors),
              flush=True)
    print()
    print("Error of the unit's taps in dB, split by the readback band, in cycles per")
    print("sample, of the tone it comes from")
    print()
    print(f"{'Rate':>6} {'Total':>7}" + "".join(f"  {low:4.2f}-{high:4.2f}" for low, high in STUDY_BANDS))
    for rate in REPORT_RATES:
        total, shares = band_errors(coef, SAMPLE_RATE_GSPS / rate)
        print(f"{rate:6.2f} {total:7.1f}" + "".join(f"{e:11.1f}" for e in shares))
    print()
    print("Power gain of the unit's taps on white noise, |H|^2 at each frequency in")
    print("cycles per sample and its mean over the band (the sum of the squared taps),")
    print("at fixed mu and averaged over mu")
    print()
    freqs = np.asarray(STUDY_NOISE_FREQS)
    print(f"{'mu':>6}" + "".join(f"{f:7.2f}" for f in freqs) + f"{'Band':>7}")
    rows = [(f"{mu:6.3f}", [mu]) for mu in STUDY_NOISE_MUS] + [(f"{'mean':>6}", None)]
    for label, mus in rows:
        gains = np.append(noise_gain(coef, freqs, mus), noise_gain(coef, FREQ_GRID, mus).mean())
        print(label + "".join(f"{g:7.3f}" for g in gains))


def quantize(h):
    """Rounded taps whose sums stay exact, 2^COEF_FRAC for h[0] and 0 else.

    Where rounding moves a sum, the taps that rounding moved furthest the
    other way take the difference, one LSB each.
    """
    scale = 1 << COEF_FRAC
    q = np.rint(h * scale).astype(int)
    for j in range(ORDER):
        miss = (scale if j == 0 else 0) - int(q[j].sum())
        step = 1 if miss > 0 else -1
        while miss != 0:
            lost = (h[j] * scale - q[j]) * step
            m = int(np.argmax(lost))
            q[j][m] += step
            miss -= step
    limit = 1 << (COEF_W - 1)
    if np.any(q >= limit) or np.any(q < -limit):
        raise ValueError("Farrow coefficient out of range")
    return q


# ---------------------------------------------------------------------------
# Phase tables
# ---------------------------------------------------------------------------
def recip_table():
    """2^17 / (1 + f) at the centre of each of 256 mantissa bins."""
    index = np.arange(RECIP_ENTRIES)
    return np.rint((1 << 17) / (1.0 + (index + 0.5) / RECIP_ENTRIES)).astype(int)


def preamble_phase_bias():
    """Phase read by the 1/(4T) sums against the true sampling phase.

    The 2T preamble is not a pure tone. Its third harmonic aliases onto the
    fundamental at T-spaced sampling and bends the measured phase by up to
    0.026 T at PW50/T = 2. Returns (true, measured) over -0.5 .. 0.5 T.
    """
    period = 1.0
    pw50 = PW50_BITS * period
    bits = np.array([1, 1, 0, 0] * 64, dtype=float)
    nrz = 2.0 * bits - 1.0
    step = np.zeros_like(nrz)
    step[1:] = (nrz[1:] - nrz[:-1]) / 2.0
    where = np.nonzero(step)[0]
    edges = (where - 0.5) * period
    true = np.linspace(-0.5, 0.5, 2001)
    measured = []
    k = np.arange(4)
    for tau in true:
        t = (128 + k + tau) * period
        y = (step[where][None, :] / (1.0 + (2.0 * (t[:, None] - edges[None, :]) / pw50) ** 2)).sum(axis=1)
        z = (y * np.exp(0.5j * np.pi * k)).sum()
        angle = np.degrees(np.angle(z)) % 90.0
        measured.append((45.0 - angle) / 90.0)
    measured = np.unwrap(np.array(measured) * 2 * np.pi) / (2 * np.pi)
    measured -= np.round(measured[len(true) // 2])
    return true, measured


def fit_angle_table():
    """Magnitude and harmonic bias of the sampling error for each table cell.

    The cell of (ia, ib) holds a and b of the normalized phasor at its centre,
    a = (2^17 + (ia + 0.5) 2^12) / 2^18 and b = (ib + 0.5) 2^11 / 2^18, b at
    most a. The magnitude is 0.5 - atan(b / a) / (pi / 2) in T, and the bias
    is the corrected less the plain phase for that magnitude. Both are 2^16
    per T, magnitude in the high bits of the entry.
    """
    ia = np.arange(1 << FIT_IA_BITS)
    ib = np.arange(1 << FIT_IB_BITS)
    a = ((1 << 17) + (ia + 0.5) * (1 << (17 - FIT_IA_BITS))) / (1 << 18)
    b = (ib + 0.5) * (1 << (18 - FIT_IB_BITS)) / (1 << 18)
    a, b = np.meshgrid(a, b, indexing="ij")
    b = np.minimum(a, b)
    magnitude = 0.5 - np.arctan(b / a) / (np.pi / 2)
    true, measured = preamble_phase_bias()
    bias = np.interp(magnitude, measured, true) - magnitude
    magnitude = np.rint(magnitude * (1 << 16)).astype(int).ravel()
    bias = np.rint(bias * (1 << 16)).astype(int).ravel()
    if np.any(np.abs(bias) >= 1 << (BIAS_W - 1)) or np.any(magnitude >= 1 << FIT_MAG_W):
        raise ValueError("fit table out of range")
    return magnitude, bias


def fit_constants():
    """Per-n constants of the line through phi(0) .. phi(n - 1), n = 1 .. 32.

    At distance r T-samples past the centre of window n - 1 the line is
    (A0 + r C) S0 + (B0 + r E) S1, its slope per T-sample is C S0 + E S1, and
    W0 = A0 + (n - 1) B0, WB = C + (n - 1) E weight the window's own phase.
    The value constants are Q3.24 and the slope constants Q-2.30. Below n = 3
    no correction is made and the constants are zero.
    """
    rows = []
    for n in range(1, FIT_WINDOWS + 1):
        if n < 3:
            rows.append((0, 0, 0, 0, 0, 0))
            continue
        sj = n * (n - 1) / 2
        den = n * n * (n * n - 1) / 12
        u = (n - 1) / 2
        a0 = 1 / n - u * sj / den
        b0 = u * n / den
        c = -sj / (16 * den)
        e = n / (16 * den)
        values = (a0, b0, a0 + (n - 1) * b0, c, e, c + (n - 1) * e)
        fracs = (FIT_VALUE_FRAC,) * 3 + (FIT_SLOPE_FRAC,) * 3
        row = tuple(int(np.rint(v * (1 << f))) for v, f in zip(values, fracs))
        if any(abs(v) >= 1 << (FIT_CONST_W - 1) for v in row):
            raise ValueError("fit constant out of range")
        rows.append(row)
    return rows


def render_fit():
    out = []
    out.append("// " + "-" * 75)
    out.append("// wgx_timing_fit_pkg.sv  Generated zero-phase start fit tables")
    out.append("// " + "-" * 75)
    out.append("")
    out.append("// Generated by scripts/gen_timing_tables.py. Edit the script, not this file.")
    out.append("")
    out.append("package wgx_timing_fit_pkg;")
    out.append("")
    out.append("  // " + "-" * 73)
    out.append("  // Sampling error magnitude and harmonic bias, 2^16 per T")
    out.append("  // " + "-" * 73)
    out.append(f"  localparam int FIT_IA_BITS = {FIT_IA_BITS};")
    out.append(f"  localparam int FIT_IB_BITS = {FIT_IB_BITS};")
    out.append(f"  localparam int FIT_MAG_W   = {FIT_MAG_W};")
    out.append(f"  localparam int FIT_BIAS_W  = {BIAS_W};")
    out.append("  localparam int FIT_ANGLE_ENTRIES = 1 << (FIT_IA_BITS + FIT_IB_BITS);")
    out.append("")
    out.append("  localparam logic [FIT_MAG_W+FIT_BIAS_W-1:0] FIT_ANGLE[FIT_ANGLE_ENTRIES] = '{")
    magnitude, bias = fit_angle_table()
    words = [(int(m) << BIAS_W) | (int(v) & ((1 << BIAS_W) - 1)) for m, v in zip(magnitude, bias)]
    width = FIT_MAG_W + BIAS_W
    out.append(",\n".join(
        "    " + ", ".join(f"{width}'h{w:07X}" for w in words[i:i + 8])
        for i in range(0, len(words), 8)))
    out.append("  };")
    out.append("")
    out.append("  // " + "-" * 73)
    out.append("  // Line constants by window count n, A0 B0 W0 in Q3.24, C E WB in Q-2.30")
    out.append("  // " + "-" * 73)
    out.append(f"  localparam int FIT_WINDOWS    = {FIT_WINDOWS};")
    out.append(f"  localparam int FIT_CONST_W    = {FIT_CONST_W};")
    out.append(f"  localparam int FIT_VALUE_FRAC = {FIT_VALUE_FRAC};")
    out.append(f"  localparam int FIT_SLOPE_FRAC = {FIT_SLOPE_FRAC};")
    out.append("")
    out.append("  typedef struct packed {")
    for name in ("a0", "b0", "w0", "c", "e", "wb"):
        out.append(f"    logic signed [FIT_CONST_W-1:0] {name};")
    out.append("  } fit_const_t;")
    out.append("")
    out.append("  localparam fit_const_t FIT_CONST[FIT_WINDOWS] = '{")
    rows = []
    for row in fit_constants():
        rows.append("    '{" + ", ".join(
            f"{'-' if v < 0 else ''}{FIT_CONST_W}'sd{abs(v)}" for v in row) + "}")
    out.append(",\n".join(rows))
    out.append("  };")
    out.append("")
    out.append("endpackage")
    return "\n".join(out) + "\n"


def preamble_phase_read(coef, period, start, tau):
    """Phase the 1/(4T) sums read from Farrow T-samples of the 2T preamble.

    The readback is sampled on the ADC grid and interpolated with the
    quantized sub-filters at the bit centres plus tau T, so the third
    harmonic reaches the sums the way the unit sees it.
    """
    pw50 = PW50_BITS * period
    bits = np.array([1, 1, 0, 0] * 64, dtype=float)
    nrz = 2.0 * bits - 1.0
    step = np.zeros_like(nrz)
    step[1:] = (nrz[1:] - nrz[:-1]) / 2.0
    where = np.nonzero(step)[0]
    edges = start + (where - 0.5) * period
    grid = np.arange(int(len(bits) * period))
    x = (step[where][None, :] / (1.0 + (2.0 * (grid[:, None] - edges[None, :]) / pw50) ** 2)).sum(axis=1)
    k = np.arange(96, 144)
    t = start + (k + tau) * period
    base = np.floor(t).astype(int)
    mu = t - base
    v = [sum(x[base + FIRST_TAP + m] * coef[j][m] for m in range(TAPS)) for j in range(ORDER)]
    y = ((v[3] * mu + v[2]) * mu + v[1]) * mu + v[0]
    z = (y * np.exp(0.5j * np.pi * (k - k[0]))).sum()
    return (45.0 - np.degrees(np.angle(z)) % 90.0) / 90.0


def blend_steps(coef):
    """Steps from which the bias correction is taken at 1/4, 2/4, 3/4 and 4/4.

    The Farrow passes the harmonic only in part near the ADC Nyquist
    frequency, so the share of the bias that the T-samples carry grows with
    T. For each T of a grid from the top rate up, the share in quarters with
    the smallest worst error over start phases and sampling phases is found,
    and a quarter starts at the first T that wants it.
    """
    true, measured = preamble_phase_bias()
    fastest = SAMPLE_RATE_GSPS / DESIGN_RATES[0][0]
    periods = np.round(np.arange(np.ceil(fastest * 100) / 100, 3.0001, 0.01), 2)
    best = []
    worst = []
    for period in periods:
        reads = [(preamble_phase_read(coef, period, start, tau), tau)
                 for start in np.linspace(0.0, 1.0, 6, endpoint=False)
                 for tau in (-0.4, -0.2, 0.0, 0.2, 0.4)]
        errors = []
        for q in range(BLEND_STEPS + 1):
            share = q / BLEND_STEPS
            error = [abs((m + share * (np.interp(m, measured, true) - m) - tau + 0.5) % 1.0 - 0.5)
                     for m, tau in reads]
            errors.append(max(error))
        best.append(int(np.argmin(errors)))
        worst.append(min(errors))
    steps = []
    for q in range(1, BLEND_STEPS + 1):
        first = next(i for i, b in enumerate(best) if b >= q)
        steps.append(int(round(periods[first] * (1 << STEP_FRAC))))
    return steps, float(max(worst))


# ---------------------------------------------------------------------------
# Sharpening gain of the averager
# ---------------------------------------------------------------------------
def response(coef, freq, mus=None):
    """Interpolator response at freq cycles per sample, one column per mu.

    Without mus the columns are the centres of MU_POINTS equal parts of the
    mu range.
    """
    if mus is None:
        mus = MU_GRID
    mus = np.asarray(mus, dtype=np.float64)
    taps = np.arange(TAPS) + FIRST_TAP
    phasor = np.exp(2j * np.pi * freq[:, None, None] * (taps[None, None, :] - mus[None, :, None]))
    powers = mus[None, :] ** np.arange(ORDER)[:, None]
    return np.einsum("fum,jm,ju->fu", phasor, coef, powers)


def mean_response(coef, freq):
    """Interpolator response at freq cycles per sample, averaged over mu."""
    return response(coef, freq).mean(axis=1).real


def noise_gain(coef, freq, mus=None):
    """Interpolator power gain at freq cycles per sample, averaged over mu."""
    return (np.abs(response(coef, freq, mus)) ** 2).mean(axis=1)


def gain_terms(coef, period):
    """Normal-equation terms of the 3-tap gain fit at one bit period.

    The sharpened response 1 + 2 g (1 - cos(2 pi f T / 4)) is fitted to the
    inverse of the mean interpolator response from DC to 1 / (2T), weighted
    by the spectrum of a Lorentzian pulse of PW50 = PW50_BITS T.
    """
    freq = (np.arange(GAIN_POINTS) + 0.5) / (GAIN_POINTS * 2 * period)
    wanted = 1.0 / mean_response(coef, freq) - 1.0
    weight = np.exp(-np.pi * PW50_BITS * period * freq)
    basis = 2.0 * (1.0 - np.cos(2 * np.pi * freq * period / GAIN_PHASES))
    return np.sum(weight * basis * wanted), np.sum(weight * basis * basis)


def gain_of(coef, periods):
    """Least-squares gain over the given periods, rounded and limited."""
    right = 0.0
    gram = 0.0
    for period in periods:
        r, g = gain_terms(coef, period)
        right += r
        gram += g
    fitted = GAIN_SCALE * right / gram
    return int(np.clip(np.rint(fitted), 0, (1 << GAIN_W) - 1)), fitted


def gain_table(coef):
    """Gain of each 1/64 T bin, fitted over eight periods spread across it.

    Every period from the end of the table up to GAIN_ZERO_UP_TO must round
    to a gain of zero, which the averager applies there.
    """
    width = (1 << GAIN_BIN_BITS) / (1 << STEP_FRAC)
    first = GAIN_FIRST_STEP / (1 << STEP_FRAC)
    table = []
    for index in range(GAIN_BINS):
        low = first + index * width
        periods = low + (np.arange(GAIN_PERIODS_PER_BIN) + 0.5) * width / GAIN_PERIODS_PER_BIN
        table.append(gain_of(coef, periods))
    beyond = np.arange(first + GAIN_BINS * width, GAIN_ZERO_UP_TO + width / 2, width)
    for period in beyond:
        if gain_of(coef, [period])[0] != 0:
            raise ValueError(f"sharpening gain at T = {period:.4f} is not zero")
    return table


def render_gain(table):
    out = []
    out.append("// " + "-" * 75)
    out.append("// wgx_avg_gain_pkg.sv  Generated sharpening gains, see gen_timing_tables.py")
    out.append("// " + "-" * 75)
    out.append("")
    out.append("// Generated by scripts/gen_timing_tables.py. Edit the script, not this file.")
    out.append("")
    out.append("package wgx_avg_gain_pkg;")
    out.append("")
    out.append("  // " + "-" * 73)
    out.append("  // Gain in 1/64 per bin of nco_step, 1/64 T wide from T = 1")
    out.append("  // " + "-" * 73)
    out.append(f"  localparam int GAIN_BINS     = {GAIN_BINS};")
    out.append(f"  localparam int GAIN_W        = {GAIN_W};")
    out.append(f"  localparam int GAIN_BIN_LSB  = {GAIN_BIN_BITS};")
    out.append(f"  localparam logic [31:0] GAIN_FIRST_STEP = 32'h{GAIN_FIRST_STEP:08X};")
    out.append("")
    out.append("  localparam logic [GAIN_W-1:0] GAIN_TABLE[GAIN_BINS] = '{")
    out.append(",\n".join(
        "    " + ", ".join(f"{GAIN_W}'d{v}" for v, _ in table[i:i + 8])
        for i in range(0, GAIN_BINS, 8)))
    out.append("  };")
    out.append("")
    out.append("endpackage")
    return "\n".join(out) + "\n"


# ---------------------------------------------------------------------------
# Output
# ---------------------------------------------------------------------------
def sv_list(values, width, per_line=8, indent="    "):
    items = [f"{'-' if v < 0 else ''}{width}'sd{abs(v)}" for v in values]
    lines = []
    for i in range(0, len(items), per_line):
        lines.append(indent + ", ".join(items[i:i + per_line]))
    return ",\n".join(lines)


def render(coef, steps):
    out = []
    out.append("// " + "-" * 75)
    out.append("// wgx_timing_coef_pkg.sv  Generated timing tables, see gen_timing_tables.py")
    out.append("// " + "-" * 75)
    out.append("")
    out.append("// Generated by scripts/gen_timing_tables.py. Edit the script, not this file.")
    out.append("")
    out.append("package wgx_timing_coef_pkg;")
    out.append("")
    out.append("  // " + "-" * 73)
    out.append(f"  // Farrow sub-filters, tap m weights x[b - {-FIRST_TAP} + m], "
               f"Q{COEF_W - COEF_FRAC - 1}.{COEF_FRAC}")
    out.append("  // " + "-" * 73)
    out.append(f"  localparam int FARROW_ORDER = {ORDER};")
    out.append(f"  localparam int FARROW_TAPS  = {TAPS};")
    out.append(f"  localparam int FARROW_LEAD  = {-FIRST_TAP};")
    out.append(f"  localparam int COEF_W       = {COEF_W};")
    out.append(f"  localparam int COEF_FRAC    = {COEF_FRAC};")
    out.append("")
    out.append("  localparam logic signed [COEF_W-1:0] FARROW_COEF[FARROW_ORDER][FARROW_TAPS] = '{")
    rows = []
    for j in range(ORDER):
        rows.append("    '{" + ", ".join(
            f"{'-' if v < 0 else ''}{COEF_W}'sd{abs(v)}" for v in coef[j]) + "}")
    out.append(",\n".join(rows))
    out.append("  };")
    out.append("")
    out.append("  // " + "-" * 73)
    out.append("  // Reciprocal of a normalized value 1.f, 2^17 / (1 + f)")
    out.append("  // " + "-" * 73)
    out.append(f"  localparam int RECIP_ENTRIES = {RECIP_ENTRIES};")
    out.append(f"  localparam int RECIP_W       = {RECIP_W};")
    out.append("")
    out.append("  localparam logic [RECIP_W-1:0] RECIP_TABLE[RECIP_ENTRIES] = '{")
    out.append(",\n".join(
        "    " + ", ".join(f"{RECIP_W}'d{v}" for v in recip_table()[i:i + 8])
        for i in range(0, RECIP_ENTRIES, 8)))
    out.append("  };")
    out.append("")
    out.append("  // " + "-" * 73)
    out.append("  // Steps from which 1/4 to 4/4 of the bias is removed, Q4.28")
    out.append("  // " + "-" * 73)
    out.append(f"  localparam int BLEND_STEPS = {BLEND_STEPS};")
    out.append("")
    out.append("  localparam logic [31:0] BLEND_STEP[BLEND_STEPS] = '{")
    out.append(",\n".join(f"    32'h{v:08X}" for v in steps))
    out.append("  };")
    out.append("")
    out.append("endpackage")
    return "\n".join(out) + "\n"


def house_format(text):
    """The committed file is in Verible's default format."""
    tool = shutil.which("verible-verilog-format")
    if tool is None:
        raise SystemExit("verible-verilog-format is needed to format the tables")
    return subprocess.run([tool, "-"], input=text, capture_output=True, text=True,
                          check=True).stdout


def main():
    parser = argparse.ArgumentParser()
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--check", action="store_true")
    mode.add_argument("--study", action="store_true")
    args = parser.parse_args()

    coef = quantize(design_farrow())
    quantized = coef / (1 << COEF_FRAC)
    if args.study:
        study(quantized)
        return 0

    for rate in REPORT_RATES:
        print(f"{rate:6.4f} Gb/s EPR4-weighted interpolation error "
              f"{error_db(quantized, SAMPLE_RATE_GSPS / rate):6.1f} dB")

    steps, worst = blend_steps(quantized)
    print("bias blend from T = " + ", ".join(f"{v / (1 << STEP_FRAC):.2f}" for v in steps)
          + f" samples, worst preamble phase error {worst:.4f} T")

    gains = gain_table(quantized)
    width = 1 << GAIN_BIN_BITS
    for index, (gain, fitted) in enumerate(gains):
        low = (GAIN_FIRST_STEP + index * width) / (1 << STEP_FRAC)
        print(f"sharpening gain from T = {low:.5f}: {gain:2d}/64 (fit {fitted:6.2f})")

    outputs = ((OUTPUT, house_format(render(coef, steps))),
               (FIT_OUTPUT, house_format(render_fit())),
               (GAIN_OUTPUT, house_format(render_gain(gains))))
    if args.check:
        failed = 0
        for path, text in outputs:
            if path.read_text() != text:
                print(f"{path} differs from the generator output")
                failed = 1
            else:
                print(f"{path} matches")
        return failed
    for path, text in outputs:
        path.write_text(text)
        print(f"wrote {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
