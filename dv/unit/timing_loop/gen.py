#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# gen.py  Readback stimulus and stand-in equalizer for timing_loop
# ---------------------------------------------------------------------------
#
# python3 dv/unit/timing_loop/gen.py BUILD_DIR [--long] [--seeds=A,B]
#                                   [--slips=SNR_DB,GATES[,SEED[,RATE]]]
#                                   [--scurve=SNR_DB]
#                                   [--sweep=FIRST_SEED,SEEDS]
#                                   [--slip-sweep=SNR_DB,GATES,SEED,RATE,OFFSET,BITS[,DRIFT]]
#
# --sweep writes residual phase gates only, at 1.92, 2.7 and 3.6 Gb/s and
# -0.2 %, 0 and +0.2 % for each seed, odd seeds with cycles without samples.
# --slip-sweep writes gates judged on slips alone, at PW50/T 2.5 and EPR4,
# with the offset's sign alternating from gate to gate. DRIFT is written to
# options.txt as the testbench's drift error.
#
# --slips writes only gates for a count of loop slips at low SNR: 2.7 Gb/s
# unless RATE is given, PW50/T 2.5, EPR4 and 16,000 data bits each. The SNR
# is that of the stand-in equalizer at the ideal T-instants. The testbench
# prints one loop line per gate and then fails on the checks this stimulus
# leaves out. --scurve prints the mean and spread of one MM lane error against
# a fixed sampling offset for the same channel, equalizer and slicer, in
# floating point, and writes no stimulus.
#
# Writes BUILD_DIR/stream.hex (one line per cycle), gates.txt (one line per
# gate) and bits.hex (written NRZ bits of every gate).

import itertools
import sys
from pathlib import Path

import numpy as np

SAMPLE_RATE_GSPS = 3.84
LANES = 8
FE_MAX = 511
PW50_BITS = 2.0
AMPLITUDE = 240.0
NOISE_RMS = 6.0
LEAD_BITS = 24
PREAMBLE_BITS = 300
GAP_CYCLES = 80
REACH_BITS = 48
EQ_TAPS = 10
EQ_MAIN = 4
TARGET_GAIN = 64
SEED = 20240611
SEEDS = (20240611, 1)
SWEEP_DATA_BITS = 1250
GAP_CHANCE = 0.08

# Reset values proposed for the Sample Path Arithmetic document
STEP_FRAC = 28
KP_ACQ, KI_ACQ, KP_TRK, KI_TRK = 6, 14, 6, 16
ACQ_LEN = 256
FIT_START, FIT_LEN = 8, 240

MODE_INTERP = 1
MODE_LOOP = 2
MODE_R1 = 4
MODE_LATENCY = 8
MODE_RESET = 16
MODE_PREAMBLE = 32
MODE_AVERAGE = 64
MODE_REPORT = 128
MODE_SWEEP = 256
MODE_SLIPS = 512

TARGETS = {
    "pr4": (TARGET_GAIN, 0, -TARGET_GAIN, 0),
    "epr4": (TARGET_GAIN, TARGET_GAIN, -TARGET_GAIN, -TARGET_GAIN),
}


def lorentzian(t, pw50):
    return 1.0 / (1.0 + (2.0 * t / pw50) ** 2)


def readback(bits, period, start_phase, samples):
    """Noise-free readback at integer sample times 0 .. samples - 1."""
    nrz = 2.0 * bits - 1.0
    step = np.zeros_like(nrz)
    step[1:] = (nrz[1:] - nrz[:-1]) / 2.0
    where = np.nonzero(step)[0]
    times = start_phase + (where - 0.5) * period
    pw50 = PW50_BITS * period
    out = np.zeros(samples)
    grid = np.arange(samples, dtype=np.float64)
    for chunk in range(0, len(where), 256):
        sel = slice(chunk, chunk + 256)
        out += (AMPLITUDE * step[where[sel]][:, None]
                * lorentzian(grid[None, :] - times[sel][:, None], pw50)).sum(axis=0)
    return out


def sampling_shift(target):
    """Place of the T-instants after the bit centres, in T, modulo 1.

    The transition response h_j = g0 + .. + gj is centred at
    c = sum(j |h_j|) / sum(|h_j|), and a T-sample sits on that centre, so the
    T-instants lie c - 1/2 after the bit centres: 0 for PR4, 1/2 for EPR4.
    """
    h = np.abs(np.cumsum(np.array(target, dtype=np.float64)))
    if h.sum() == 0.0:
        return 0.0
    centre = (np.arange(len(h)) * h).sum() / h.sum()
    return float((centre - 0.5) % 1.0)


def equalized_noise_gain(taps, period):
    """Noise power at the stand-in equalizer output per unit ADC noise power.

    White ADC noise taken at T-spaced instants by an ideal interpolator has
    the correlation sinc(m T) at a lag of m T-samples.
    """
    c = np.asarray(taps, dtype=np.float64) / 256.0
    lags = np.subtract.outer(np.arange(len(c)), np.arange(len(c))) * period
    return float(c @ np.sinc(lags) @ c)


def design_equalizer(rng, period, target):
    """Least-squares taps to the target from T-samples at its sampling phase."""
    bits = rng.integers(0, 2, 6000).astype(np.float64)
    start = 5.0
    t = start + (np.arange(len(bits)) + sampling_shift(target)) * period
    x = np.zeros(len(bits))
    nrz = 2.0 * bits - 1.0
    step = np.zeros_like(nrz)
    step[1:] = (nrz[1:] - nrz[:-1]) / 2.0
    where = np.nonzero(step)[0]
    ttimes = start + (where - 0.5) * period
    for j0 in range(0, len(where), 512):
        sel = slice(j0, j0 + 512)
        x += (AMPLITUDE * step[where[sel]][:, None]
              * lorentzian(t[None, :] - ttimes[sel][:, None], PW50_BITS * period)).sum(axis=0)
    best = None
    for delay in range(0, EQ_TAPS - 3):
        rows, want = [], []
        for k in range(EQ_TAPS + 8, len(bits) - 8):
            rows.append(x[k - np.arange(EQ_TAPS)])
            a = nrz[k - delay - np.arange(4)]
            want.append(np.dot(target, a))
        rows = np.array(rows)
        want = np.array(want)
        taps, *_ = np.linalg.lstsq(rows, want, rcond=None)
        mse = np.mean((rows @ taps - want) ** 2)
        if best is None or mse < best[0]:
            best = (mse, taps, delay)
    mse, taps, delay = best
    return np.rint(taps * 256).astype(int), delay, mse


class Stream:
    def __init__(self):
        self.lines = []
        self.gates = []
        self.bits = []
        self.blocks = 0

    def idle(self, cycles):
        for _ in range(cycles):
            self.lines.append((1, 0, 0, [0] * LANES))
            self.blocks += 1

    def gap(self, rng, gate):
        """One cycle without samples, its lanes holding junk."""
        junk = [int(v) for v in rng.integers(-FE_MAX - 1, FE_MAX + 1, LANES)]
        self.lines.append((0, gate, 0, junk))

    def gate(self, rng, rate, freq_offset, data_bits, mode, settings, noise=NOISE_RMS,
             start_fraction=None, step_scale=1.0, gaps=0.0, seed=SEED, target="epr4",
             preamble_bits=PREAMBLE_BITS):
        nominal = SAMPLE_RATE_GSPS / rate
        period = nominal / (1.0 + freq_offset)
        first_cycle = len(self.lines)
        gate_samples_wanted = int((preamble_bits - LEAD_BITS + 32 + data_bits) * period)
        cycles = gate_samples_wanted // LANES
        total_samples = (cycles + 2 * GAP_CYCLES) * LANES
        # Bit 0 of the segment lies before the gate, so that the gate rises
        # LEAD_BITS into the preamble.
        lead_samples = GAP_CYCLES * LANES
        if start_fraction is None:
            start_fraction = rng.uniform(0.0, 1.0)
        preamble_bit0 = 0
        gate_time = float(lead_samples)
        start_phase = gate_time - (LEAD_BITS - start_fraction) * period
        nbits = int(np.ceil((total_samples - start_phase) / period)) + REACH_BITS + 4
        bits = np.zeros(nbits, dtype=np.uint8)
        pre = np.array([1, 1, 0, 0] * (preamble_bits // 4 + 1), dtype=np.uint8)[:preamble_bits]
        bits[:preamble_bits] = pre
        bits[preamble_bits:] = rng.integers(0, 2, nbits - preamble_bits)
        # Silence before the preamble: repeat the pattern backwards so the
        # first transitions are not a step from nothing.
        clean = readback(bits, period, start_phase, total_samples)
        noisy = clean + noise * rng.normal(0.0, 1.0, total_samples)
        fe = np.clip(np.rint(noisy), -FE_MAX - 1, FE_MAX).astype(int)
        # Cycles without samples fall between two blocks of the same gate
        # state, so the gate's first block always carries start.
        base = self.blocks
        gate_from = gate_to = first_line = last_line = 0
        for c in range(cycles + 2 * GAP_CYCLES):
            gate = 1 if GAP_CYCLES <= c < GAP_CYCLES + cycles else 0
            start = 1 if c == GAP_CYCLES else 0
            if gaps > 0.0 and gate and not start:
                while rng.uniform() < gaps:
                    self.gap(rng, 1)
            if start:
                first_line = len(self.lines)
            if gate:
                last_line = len(self.lines)
            self.lines.append((1, gate, start, list(fe[c * LANES:(c + 1) * LANES])))
            self.blocks += 1
        gate_from = base + GAP_CYCLES
        gate_to = gate_from + cycles
        bit_offset = sum(len(b) for b in self.bits)
        self.bits.append(bits)
        step_code = int(round(nominal * step_scale * (1 << STEP_FRAC)))
        self.gates.append(dict(
            first=first_line, last=last_line, first_block=gate_from,
            last_block=gate_to - 1, seed=seed, gaps=gaps, mode=mode, step=step_code,
            period=period, start_phase=start_phase + base * LANES,
            bit_offset=bit_offset, nbits=nbits, preamble_bit=preamble_bit0,
            amplitude=AMPLITUDE, pw50=PW50_BITS * period, rate=rate,
            freq_offset=freq_offset, target=target, preamble_bits=preamble_bits,
            **settings))
        return first_cycle


def default_settings(**changes):
    settings = dict(kp_acq=KP_ACQ, ki_acq=KI_ACQ, kp_trk=KP_TRK, ki_trk=KI_TRK,
                    acq_len=ACQ_LEN, zps_enable=1, fit_start=FIT_START,
                    fit_len=FIT_LEN, quarter=0,
                    phase_offset=0)
    settings.update(changes)
    return settings


def slip_channel(snr_db, seed, rate):
    """Generator, equalizer and ADC noise rms of a slip run at PW50/T 2.5 and snr_db."""
    global PW50_BITS
    PW50_BITS = 2.5
    rng = np.random.default_rng(seed)
    taps, delay, mse = design_equalizer(rng, SAMPLE_RATE_GSPS / rate, TARGETS["epr4"])
    signal_power = float(np.sum(np.square(TARGETS["epr4"])))
    noise_power = signal_power / 10.0 ** (snr_db / 10.0) - mse
    if noise_power <= 0.0:
        raise SystemExit(f"{snr_db} dB lies above the equalizer's noise-free SNR")
    noise = float(np.sqrt(noise_power / equalized_noise_gain(taps, SAMPLE_RATE_GSPS / rate)))
    return rng, taps, delay, mse, noise


def slip_run(snr_db, gates, seed, rate):
    """Gates at PW50/T 2.5 and snr_db for a count of loop slips."""
    rng, taps, delay, mse, noise = slip_channel(snr_db, seed, rate)
    print(f"slips: {snr_db:.1f} dB, ADC noise {noise:.2f} rms, equalizer mse {mse:.1f}, "
          f"delay {delay}, taps {[int(v) for v in taps]}")
    stream = Stream()
    stream.idle(40)
    for _ in range(gates):
        stream.gate(rng, rate, 0.0, 16000, MODE_LOOP, default_settings(), noise=noise, seed=seed)
    stream.idle(60)
    return stream, {"epr4": taps}


def slip_sweep(snr_db, gates, seed, rate, offset, data_bits):
    """Gates at PW50/T 2.5 and snr_db with the offset alternating in sign."""
    rng, taps, delay, mse, noise = slip_channel(snr_db, seed, rate)
    print(f"slip sweep: {snr_db:.1f} dB at {rate} Gb/s +-{100 * offset:.2f} %, ADC noise "
          f"{noise:.2f} rms, equalizer mse {mse:.1f}, delay {delay}")
    stream = Stream()
    stream.idle(40)
    for number in range(gates):
        sign = 1.0 if number % 2 == 0 else -1.0
        stream.gate(rng, rate, sign * offset, data_bits, MODE_LOOP | MODE_SLIPS,
                    default_settings(), noise=noise, seed=seed)
    stream.idle(60)
    return stream, {"epr4": taps}


def residual_sweep(first_seed, seeds):
    """Residual phase gates over seeds at both rate ends and 2.7 Gb/s."""
    stream = Stream()
    stream.idle(40)
    for seed in range(first_seed, first_seed + seeds):
        sweep = np.random.default_rng(seed)
        gaps = GAP_CHANCE if seed % 2 else 0.0
        for rate in (1.92, 2.7, 3.6):
            for offset in (-0.002, 0.0, 0.002):
                stream.gate(sweep, rate, offset, SWEEP_DATA_BITS, MODE_LOOP | MODE_SWEEP,
                            default_settings(), gaps=gaps, seed=seed)
    stream.idle(60)
    rng = np.random.default_rng(SEED)
    code = {}
    code["epr4"], delay, mse = design_equalizer(rng, SAMPLE_RATE_GSPS / 3.6, TARGETS["epr4"])
    return stream, code


def scurve(snr_db, bits=20000, seed=SEED):
    """MM lane error of the EPR4 slicer decisions against a fixed offset in T."""
    global PW50_BITS
    PW50_BITS = 2.5
    period = SAMPLE_RATE_GSPS / 2.7
    rng = np.random.default_rng(seed)
    taps, delay, mse = design_equalizer(rng, period, TARGETS["epr4"])
    noise_power = float(np.sum(np.square(TARGETS["epr4"]))) / 10.0 ** (snr_db / 10.0) - mse
    noise = float(np.sqrt(max(noise_power, 0.0) / equalized_noise_gain(taps, period)))
    nrz = 2.0 * rng.integers(0, 2, bits) - 1.0
    step = np.zeros(bits)
    step[1:] = (nrz[1:] - nrz[:-1]) / 2.0
    where = np.nonzero(step)[0]
    white = rng.normal(0.0, noise, int(bits * period) + 64)
    signs = np.array(list(itertools.product((-1.0, 1.0), repeat=len(TARGETS["epr4"]))))
    levels = np.unique(signs @ np.array(TARGETS["epr4"], dtype=np.float64))
    print(f"MM lane error at {snr_db:.1f} dB against the sampling offset")
    for offset in np.arange(0.0, 0.51, 0.05):
        instants = (np.arange(bits) + sampling_shift(TARGETS["epr4"]) + offset) * period + 32.0
        x = np.zeros(bits)
        for first in range(0, len(where), 1024):
            part = where[first:first + 1024]
            x += (AMPLITUDE * step[part][:, None] * lorentzian(
                instants[None, :] - (32.0 + (part[:, None] - 0.5) * period),
                PW50_BITS * period)).sum(axis=0)
        base = np.floor(instants).astype(int)
        for m in range(-15, 17):
            x += white[np.clip(base + m, 0, len(white) - 1)] * np.sinc(instants - (base + m))
        y = np.clip(np.rint(np.convolve(x, taps / 256.0)[:bits]), -512, 511)
        yhat = levels[np.argmin(np.abs(y[:, None] - levels[None, :]), axis=1)]
        error = (y[1:] * yhat[:-1] - y[:-1] * yhat[1:])[100:]
        written = np.convolve(nrz, TARGETS["epr4"])[:bits]
        wrong = np.mean(yhat[100:] != written[100 - delay:bits - delay])
        print(f"offset {offset:.2f} T: mean {error.mean():8.0f}, rms {error.std():6.0f}, "
              f"wrong decisions {wrong:.3f}")


def write_files(build, stream, code):
    with open(build / "stream.hex", "w") as out:
        for valid, gate, start, lanes in stream.lines:
            flags = valid | (gate << 1) | (start << 2)
            word = 0
            for k, v in enumerate(lanes):
                word |= (int(v) & 0x3FF) << (10 * k)
            out.write(f"{flags:x}{word:020x}\n")
    with open(build / "bits.hex", "w") as out:
        for bits in stream.bits:
            out.write("\n".join(str(int(b)) for b in bits))
            out.write("\n")
    with open(build / "gates.txt", "w") as out:
        out.write(f"{len(stream.lines)} {len(stream.gates)}\n")
        for g in stream.gates:
            out.write(" ".join(str(v) for v in (
                g["first"], g["last"], g["mode"], g["step"], g["kp_acq"], g["ki_acq"],
                g["kp_trk"], g["ki_trk"], g["acq_len"], g["zps_enable"], g["fit_start"],
                g["fit_len"], g["quarter"], g["phase_offset"] & 0xFFFF,
                f"{g['period']:.12f}", f"{g['start_phase']:.9f}", g["bit_offset"],
                g["nbits"], f"{g['amplitude']:.3f}", f"{g['pw50']:.9f}",
                f"{g['rate']:.2f}", f"{g['freq_offset']:.4f}", LEAD_BITS,
                g["first_block"], g["last_block"], g["seed"], int(g["gaps"] > 0)))
                + " " + " ".join(str(int(v)) for v in code[g["target"]])
                + " " + " ".join(str(int(v)) for v in TARGETS[g["target"]])
                + f" {sampling_shift(TARGETS[g['target']]):.6f} {g['preamble_bits']}\n")
    print(f"{len(stream.lines)} cycles, {stream.blocks} with samples, {len(stream.gates)} gates")


def main():
    build = Path(sys.argv[1])
    long_run = "--long" in sys.argv[2:]
    seeds = SEEDS
    for word in sys.argv[2:]:
        if word.startswith("--seeds="):
            seeds = tuple(int(v) for v in word.split("=", 1)[1].split(","))
    build.mkdir(parents=True, exist_ok=True)
    for word in sys.argv[2:]:
        if word.startswith("--scurve="):
            scurve(float(word.split("=", 1)[1]))
            return
        if word.startswith("--sweep="):
            values = word.split("=", 1)[1].split(",")
            write_files(build, *residual_sweep(int(values[0]), int(values[1])))
            return
        if word.startswith("--slip-sweep="):
            values = word.split("=", 1)[1].split(",")
            stream, code = slip_sweep(float(values[0]), int(values[1]), int(values[2]),
                                      float(values[3]), float(values[4]), int(values[5]))
            write_files(build, stream, code)
            if len(values) > 6:
                (build / "options.txt").write_text(f"drift_error {values[6]}\n")
            return
        if word.startswith("--slips="):
            values = word.split("=", 1)[1].split(",")
            seed = int(values[2]) if len(values) > 2 else SEED
            rate = float(values[3]) if len(values) > 3 else 2.7
            write_files(build, *slip_run(float(values[0]), int(values[1]), seed, rate))
            return
    rng = np.random.default_rng(SEED)
    data_bits = 30000 if long_run else 2500

    stream = Stream()
    stream.idle(40)
    open_loop = default_settings(kp_acq=31, ki_acq=31, kp_trk=31, ki_trk=31, zps_enable=0)
    stream.gate(rng, 3.6, 0.0, 1200, MODE_INTERP, open_loop, noise=0.0)
    stream.gate(rng, 1.92, 0.0, 1200, MODE_INTERP, open_loop, noise=0.0, step_scale=1.003)
    for rate in (3.6, 1.92):
        for offset in (0.002, -0.002):
            stream.gate(rng, rate, offset, data_bits, MODE_LOOP, default_settings())
    # Bit centres on block boundaries at T = 2.0 keep P near zero on PR4,
    # whose T-instants lie at the bit centres, so that the loop's negative
    # corrections meet the clamp.
    r1 = default_settings(kp_trk=7)
    stream.gate(rng, 1.92, 0.0, 1500, MODE_LOOP | MODE_R1, r1, start_fraction=0.0,
                target="pr4")
    stream.gate(rng, 3.6, 0.001, 1500, MODE_LATENCY, default_settings(), noise=0.0)
    stream.gate(rng, 3.6, -0.001, 600, MODE_RESET, default_settings())
    # The offset stream is checked on PR4, whose bit-centre T-instants lie on
    # the flanks of the readback, where a small offset moves the samples most.
    stream.gate(rng, 1.92, 0.001, 1200, MODE_LOOP,
                default_settings(quarter=1, phase_offset=-9000), target="pr4")

    # Residual phase sweep. Odd seeds run with cycles without samples.
    for number, seed in enumerate(seeds):
        sweep = np.random.default_rng(seed)
        gaps = GAP_CHANCE if number % 2 else 0.0
        sign = 1.0 if number % 2 else -1.0
        cases = [(rate, offset) for rate in (1.92, 3.6) for offset in (-0.002, 0.0, 0.002)]
        cases += [(2.56, 0.002 * sign), (3.0, -0.002 * sign)]
        for rate, offset in cases:
            stream.gate(sweep, rate, offset, SWEEP_DATA_BITS, MODE_LOOP, default_settings(),
                        gaps=gaps, seed=seed)
    # Long preambles show the T-samples at the target's phase after the
    # zero-phase start: 0, +A, 0, -A for EPR4, +-A/sqrt(2) in pairs for PR4.
    for rate, target in ((3.6, "epr4"), (3.0, "epr4"), (1.92, "pr4"), (3.6, "pr4")):
        stream.gate(rng, rate, 0.001, 600, MODE_LOOP | MODE_PREAMBLE, default_settings(),
                    target=target, preamble_bits=2 * PREAMBLE_BITS)

    # Later gates draw from a stream of their own, so the gates above keep
    # their noise. The interpolation error is held to -42 dB at the top rate,
    # 3.6 Gb/s + 0.2 %, as at 3.6 and 1.92 Gb/s above, and 2.7 Gb/s is
    # measured and reported. An average gate takes its quarter from the
    # testbench, which moves it at random, and without noise a T-sample off
    # its pass stands out.
    later = np.random.default_rng(SEED + 1)
    stream.gate(later, 3.6, 0.002, 1200, MODE_INTERP, open_loop, noise=0.0)
    stream.gate(later, 2.7, 0.0, 1200, MODE_INTERP | MODE_REPORT, open_loop, noise=0.0,
                step_scale=1.003)
    stream.gate(later, 1.92, 0.001, 1500, MODE_LOOP | MODE_AVERAGE,
                default_settings(quarter=2, phase_offset=3000), noise=0.0, target="pr4")
    # The mid rates are measured and reported in a stream of their own.
    middle = np.random.default_rng(SEED + 2)
    for rate in (2.3, 3.0, 3.3):
        stream.gate(middle, rate, 0.0, 1200, MODE_INTERP | MODE_REPORT, open_loop, noise=0.0,
                    step_scale=1.003)
    stream.idle(60)

    # The channel scales with T, so one equalizer per target serves every rate.
    code = {}
    for name, taps in TARGETS.items():
        code[name], delay, mse = design_equalizer(rng, SAMPLE_RATE_GSPS / 3.6, taps)
        print(f"{name} equalizer delay {delay} mse {mse:.1f} taps {[int(v) for v in code[name]]}"
              f" at {sampling_shift(taps):.2f} T after the bit centres")

    write_files(build, stream, code)


if __name__ == "__main__":
    main()
