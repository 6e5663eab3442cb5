# ---------------------------------------------------------------------------
# cases_snr_white.py  SNR on white ADC noise against the floating-point model
# ---------------------------------------------------------------------------

import numpy as np

import calibrate
import channel
import checker
import reference
from bench import Bench, DRAIN_CYCLES, RECORD_TIMEOUT
from cases import expect_abort, finish, test_table
from cases_path import bisect_noise, path_registers, snr_ranges

PATTERN = "prbs15"
PATTERN_ORDER = 15
TARGET = "epr4"
AMPLITUDE = 50.0
PREAMBLE = 320
DATA_BITS = 30000
GATE_SAMPLES = PREAMBLE + channel.SYNC_BITS + DATA_BITS
GATE_GAP = 400
MEASURE_GAP = 1500
WINDOW_MARGIN = 6000
BISECTIONS = 14
TOLERANCE_DB = 0.3
TARGETS_DB = (12.0, 18.0, 24.0, 30.0)


# ---------------------------------------------------------------------------
# Model
# ---------------------------------------------------------------------------

def model_sums(bench, samples, info, fe_gain, codes, rounded=False, offset=0,
               interpolate=reference.interpolate_ideal):
    """Sums of yhat^2 and e^2 over the bits that the checker counts on clean data.

    samples start at ADC sample offset of the record. Without rounding the
    front-end gain and the taps are applied in floating point to the
    T-samples that interpolate takes, band-limited ones by default. With
    rounding y is calibrate.equalized, in the instance's words.
    """
    first, end = info.first_sample_bit, info.last_sample_bit + 1
    times = bench.sample_times(info)[first:end] - offset
    levels = np.asarray(checker.target_levels(info.target, bench.setup), dtype=np.float64)
    desired = reference.ideal_output(bench.track.bits()[first:end], levels)
    delay = bench.delay(info.target)

    if rounded:
        y = calibrate.equalized(samples, times, delay, fe_gain, codes, interpolate=interpolate)
    else:
        taps = np.asarray(codes, dtype=np.float64) / calibrate.TAP_UNITY
        front = calibrate.FE_SCALE * fe_gain / calibrate.FE_UNITY * samples.astype(np.float64)
        y = calibrate.causal_matrix(interpolate(front, times), delay) @ taps

    # Checked bits on clean data
    low = info.data_bit - first + PATTERN_ORDER + bench.setup.verify_len
    high = end - first - calibrate.MAIN_TAP + 1
    error = (y - desired)[low:high]
    return float(np.sum(desired[low:high] ** 2)), float(np.sum(error ** 2))


def model_snr(bench, samples, infos, fe_gain, codes, rounded=False, offset=0,
              interpolate=reference.interpolate_ideal):
    """SNR in dB of the model over the gates of one measure, with its sums."""
    sums = [model_sums(bench, samples, info, fe_gain, codes, rounded, offset, interpolate)
            for info in infos]
    energy = sum(e for e, _ in sums)
    mse = sum(m for _, m in sums)
    return 10.0 * np.log10(energy / mse), energy, mse


def noise_for_model_snr(bench, infos, clean, unit, fe_gain, codes, snr_target_db):
    """ADC noise rms at which the floating-point model reads snr_target_db on these gates.

    The noise is laid on a window of the record around the gates as
    channel.build_stimulus lays it, so the model sees the samples the test
    plays. Where the noise-free samples read below the target, the measure
    runs without noise.
    """
    low = max(0, infos[0].rise_cycle * channel.LANES - WINDOW_MARGIN)
    high = min(len(clean), infos[-1].fall_cycle * channel.LANES + WINDOW_MARGIN)

    def measure(noise):
        rms = np.full(high - low, float(bench.config.noise_rms))
        for info in infos:
            start = max(0, (info.rise_cycle - 32) * channel.LANES) - low
            rms[max(start, 0):(info.fall_cycle + 32) * channel.LANES - low] = noise
        samples = channel.distort(bench.config, clean[low:high], unit[low:high], noise_rms=rms)
        return model_snr(bench, samples, infos, fe_gain, codes, offset=low)[0]

    if measure(0.0) <= snr_target_db:
        return 0.0
    return bisect_noise(measure, snr_target_db, bench.config.amplitude / 2.0, BISECTIONS)


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

def end_slack(bench, phase):
    """Gate end slack in T that puts the last T-instant phase ADC samples after a sample.

    The slack is the smallest one of at least half a T, so phase 0 at
    1.92 Gb/s keeps the usual 0.5. Where a T is a whole number of samples,
    every T-instant of the gate falls at that phase.
    """
    period = bench.config.bit_period
    return (np.ceil(period / 2.0 + phase) - phase) / period


def measure_gates(bench, phase=None):
    """The two gates of a measure, with the T-instants at phase where it is given."""
    place = {} if phase is None else {"end_slack": end_slack(bench, phase)}
    first = bench.gate(PATTERN, samples=GATE_SAMPLES, preamble=PREAMBLE, gap_cycles=GATE_GAP,
                       **place)
    second = bench.gate(PATTERN, samples=GATE_SAMPLES, preamble=PREAMBLE,
                        gap_cycles=MEASURE_GAP, **place)
    return first, second


def judge_measure(bench, stimulus, k, pair, fe_gain, codes, target_db, noise, phase=None):
    """One measure over a pair of gates, its SNR judged against the floating-point model."""
    s = bench.script
    float_db, energy, mse = model_snr(bench, stimulus.samples, pair, fe_gain, codes)
    rounded_db = model_snr(bench, stimulus.samples, pair, fe_gain, codes, rounded=True)[0]
    filtered_db = model_snr(bench, stimulus.samples, pair, fe_gain, codes,
                            interpolate=reference.interpolate_farrow)[0]
    clean_model = bench.measure_model(PATTERN, TARGET, 0, list(pair))
    bits = clean_model.counter("BITS")

    bench.push_measure(PATTERN, TARGET, 0, cookie=0xC00 + k, adapt=False)
    s.wait_line(pair[1].fall_cycle + DRAIN_CYCLES)
    bench.push_abort(0xC80 + k)
    s.ring(2 * k + 2, RECORD_TIMEOUT)
    number = bench.expect_measure(clean_model, 0xC00 + k, "ABORTED",
                                  ranges=snr_ranges(bits, gates=2))
    expect_abort(bench, 0xC80 + k)

    label, key = f"measure {k}", f"snr_{target_db:.0f}"
    if phase is not None:
        label += f" phase {phase:.3f}"
        key += f"_phase_{phase:.3f}"
    s.print(f"{label} target {target_db:.0f} dB noise {noise:.4f} model "
            f"{float_db:.3f} dB rounded model {rounded_db:.3f} dB sub-filter model "
            f"{filtered_db:.3f} dB")
    s.show(number, checker.COUNTER["ENERGY"], int(round(energy)))
    s.show(number, checker.COUNTER["MSE"], int(round(mse)))
    s.snr(number, float_db, TOLERANCE_DB)
    bench.notes[key] = (f"noise {noise:.4f} model {float_db:.3f} dB "
                        f"rounded {rounded_db:.3f} dB "
                        f"sub-filters {filtered_db:.3f} dB")


def white_measures(build_dir, bench, targets_db, phases):
    """Measures on white ADC noise at each target and phase, with taps of the first gate.

    The taps are the least-squares fit on band-limited T-samples of a
    noise-free copy of the first gate, programmed with the gain loop and
    adaptation off. The noise of each measure is set so that the
    floating-point model reads its target.
    """
    s = bench.script
    levels = checker.target_levels(TARGET, bench.setup)
    delay = bench.delay(TARGET)
    pairs = [measure_gates(bench, phase) for phase in phases]

    # Taps of the noise-free copy
    quiet, clean = channel.build_stimulus(bench.track)
    fitted = pairs[0][0]
    span = slice(fitted.data_bit, fitted.data_end_bit)
    fe_gain, codes, quiet_snr = calibrate.fit_gate(
        quiet.samples, bench.sample_times(fitted)[span], bench.track.bits()[span], levels, delay,
        interpolate=reference.interpolate_ideal)
    floor_db = model_snr(bench, quiet.samples, pairs[0], fe_gain, codes)[0]

    # Noise of each measure
    unit = channel.unit_noise(bench.config, len(clean))
    noises = []
    for pair, target_db in zip(pairs, targets_db):
        noise = noise_for_model_snr(bench, pair, clean, unit, fe_gain, codes, target_db)
        for info in pair:
            info.noise_rms = noise
        noises.append(noise)
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus

    bench.notes.update(fe_gain=fe_gain, taps=codes, fit_snr=f"{quiet_snr:.3f}",
                       floor=f"{floor_db:.3f}")
    s.timeout(pairs[-1][1].fall_cycle + 100000)
    bench.start(extra=path_registers(fe_gain, codes))
    s.play()
    for k, (pair, target_db, noise, phase) in enumerate(zip(pairs, targets_db, noises, phases)):
        judge_measure(bench, stimulus, k, pair, fe_gain, codes, target_db, noise, phase)
    s.wait_play()
    return finish(bench, build_dir)


def snr_white_case(build_dir, rate, pw50, seed, targets_db=TARGETS_DB, phase=None):
    """SNR from the record's ENERGY and MSE on white ADC noise, 12 to 30 dB.

    Each measure covers two gates of 30,000 PRBS15 data bits, and the
    instance must read within 0.3 dB of the floating-point model. The log
    also gives the model's figure with the instance's rounding and its
    figure through the timing unit's sub-filters. With phase given, the
    T-instants sit that many ADC samples after a sample, else the gates end
    half a T after their last T-instant.
    """
    bench = Bench(rate=rate, pw50=pw50, amplitude=AMPLITUDE, noise_rms=0.0, seed=seed)
    return white_measures(build_dir, bench, targets_db, [phase] * len(targets_db))


def snr_phase_case(build_dir, rate, pw50, seed, phases, target_db=12.0):
    """SNR on white ADC noise at one target, a measure for each T-instant phase.

    The measures are those of snr_white_case, the taps fitted on the first
    gate, at the first phase.
    """
    bench = Bench(rate=rate, pw50=pw50, amplitude=AMPLITUDE, noise_rms=0.0, seed=seed)
    return white_measures(build_dir, bench, [target_db] * len(phases), phases)


# One test per rate and PW50/T, seeds fixed per row
test_table(snr_white_case, {
    "snr_white_1920_pw20": (1.92, 2.0, 61),
    "snr_white_1920_pw25": (1.92, 2.5, 62),
    "snr_white_1920_pw30": (1.92, 3.0, 63),
    "snr_white_2700_pw20": (2.7,  2.0, 64),
    "snr_white_2700_pw25": (2.7,  2.5, 65),
    "snr_white_2700_pw30": (2.7,  3.0, 66),
    "snr_white_3000_pw20": (3.0,  2.0, 67),
    "snr_white_3000_pw25": (3.0,  2.5, 68),
    "snr_white_3000_pw30": (3.0,  3.0, 69),
    "snr_white_3300_pw20": (3.3,  2.0, 70),
    "snr_white_3300_pw25": (3.3,  2.5, 71),
    "snr_white_3300_pw30": (3.3,  3.0, 72),
    "snr_white_3600_pw20": (3.6,  2.0, 73),
    "snr_white_3600_pw25": (3.6,  2.5, 74),
    "snr_white_3600_pw30": (3.6,  3.0, 75),
})

# At 1.92 Gb/s a T is two ADC samples, so every T-instant of a gate has the
# same phase. The rows above place them on samples, these half-way between.
test_table(snr_white_case, {
    "snr_white_1920_half_pw20": (1.92, 2.0, 76, TARGETS_DB, 0.5),
    "snr_white_1920_half_pw25": (1.92, 2.5, 77, TARGETS_DB, 0.5),
    "snr_white_1920_half_pw30": (1.92, 3.0, 78, TARGETS_DB, 0.5),
})

# Eight phases an eighth of a sample apart at 12 dB
test_table(snr_phase_case, {
    "snr_phase_1920_pw20": (1.92, 2.0, 79, tuple(step / 8.0 for step in range(8))),
})
