# ---------------------------------------------------------------------------
# cases_path.py  Top-level tests of the sample path
# ---------------------------------------------------------------------------

from dataclasses import replace

import numpy as np

import channel
import checker
import calibrate
import data
import reference
from bench import CUSTOM_TARGET, Bench, DRAIN_CYCLES, RECORD_TIMEOUT
from cases import expect_abort, finish, test, test_table, user_pattern
from cases_data import HISTO_BASE, windows


def mark_with_errors(flips, mark=0x1ACFFC1D):
    for bit in flips:
        mark ^= 1 << (31 - bit)
    return mark


def measure_to_end(bench, pattern, model, last, cookie, status):
    """An unbounded measure up to gate last that ends by itself with status."""
    s = bench.script
    s.timeout(last.fall_cycle + 100000)
    bench.start()
    bench.push_measure(pattern, "epr4", 0, cookie=cookie)
    s.play()
    s.ring(1, last.fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model, cookie, status)
    s.wait_play()


def aborted_measure(bench, pattern, model, last, cookie, ranges=None):
    """An unbounded measure aborted with cookie + 1 once gate last has drained."""
    s = bench.script
    s.timeout(last.fall_cycle + 100000)
    bench.start()
    bench.push_measure(pattern, "epr4", 0, cookie=cookie)
    s.play()
    s.wait_line(last.fall_cycle + DRAIN_CYCLES)
    bench.push_abort(cookie + 1)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_measure(model, cookie, "ABORTED", ranges=ranges)
    expect_abort(bench, cookie + 1)
    s.wait_play()


@test
def sync_fail(build_dir):
    """Mark within tolerance, one bit too many, marks outside the window, then SYNC_FAIL."""
    setup = checker.Setup(custom_target=CUSTOM_TARGET, lock_fail=8)
    bench = Bench(rate=3.0, pw50=2.5, setup=setup)
    infos = [bench.gate("prbs11", samples=4300, sync=mark_with_errors((0, 9, 31))),
             bench.gate("prbs11", samples=4300, sync=mark_with_errors((1, 2, 3, 30))),
             bench.gate("prbs11", samples=4300),
             bench.gate("prbs11", samples=4300, sync=False),
             bench.gate("prbs11", samples=4300, sync=False),
             bench.gate("prbs11", samples=4300, sync=False),
             bench.gate("prbs11", samples=4300, sync=False),
             bench.gate("prbs11", samples=4300)]
    model = bench.measure_model("prbs11", "epr4", 0, infos)
    measure_to_end(bench, "prbs11", model, infos[-1], 0x700, "SYNC_FAIL")
    bench.notes.update(status=model.status, sync=[g.sync_index for g in model.gates])
    return finish(bench, build_dir)


@test
def lock_fail(build_dir):
    """Gates whose data never lock end the measure with LOCK_FAIL."""
    setup = checker.Setup(custom_target=CUSTOM_TARGET, lock_fail=3, sync_fail=8)
    bench = Bench(rate=3.0, pw50=2.5, setup=setup)
    infos = [bench.gate("prbs15", samples=4300),
             bench.gate("prbs9", samples=4300),
             bench.gate("prbs9", samples=4300),
             bench.gate("prbs15", samples=4300, data_level=0),
             bench.gate("prbs15", samples=4300)]
    model = bench.measure_model("prbs15", "epr4", 0, infos)
    measure_to_end(bench, "prbs15", model, infos[-1], 0x710, "LOCK_FAIL")
    bench.notes.update(status=model.status, gates=model.counter("GATES"))
    return finish(bench, build_dir)


@test
def lock_fail_bits(build_dir):
    """A lasting loss inside an unbounded gate ends with LOCK_FAIL after lock_fail_bits."""
    setup = checker.Setup(custom_target=CUSTOM_TARGET, lock_fail=0, lock_fail_bits=3000)
    bench = Bench(rate=3.0, pw50=2.5, setup=setup)
    info = bench.gate("prbs23", samples=14000, edits=[("burst", 2500, 9000)])
    model = bench.measure_model("prbs23", "epr4", 0, [info])
    measure_to_end(bench, "prbs23", model, info, 0x720, "LOCK_FAIL")
    bench.notes.update(status=model.status, end=model.gates[0].end,
                       loss=model.gates[0].loss_bits)
    return finish(bench, build_dir)


@test
def lock_fail_sync_gap(build_dir):
    """A gate without a mark neither counts toward nor ends the run of gates without lock."""
    setup = checker.Setup(custom_target=CUSTOM_TARGET, lock_fail=3, sync_fail=8)
    bench = Bench(rate=3.0, pw50=2.5, setup=setup)
    infos = [bench.gate("prbs9", samples=4300),
             bench.gate("prbs9", samples=4300),
             bench.gate("prbs15", samples=4300, sync=False),
             bench.gate("prbs9", samples=4300),
             bench.gate("prbs15", samples=4300)]
    model = bench.measure_model("prbs15", "epr4", 0, infos)
    if model.status != "LOCK_FAIL" or model.counter("GATES") != 4:
        raise RuntimeError(f"model ends {model.status} after {model.counter('GATES')} gates")
    measure_to_end(bench, "prbs15", model, infos[-1], 0x715, "LOCK_FAIL")
    bench.notes.update(status=model.status, gates=model.counter("GATES"),
                       sync=[g.sync_index for g in model.gates])
    return finish(bench, build_dir)


@test
def slip_unresolved(build_dir):
    """FLAGS bit 2 set by a 12-bit slip, then clear in the next measure with a 3-bit slip."""
    bench = Bench(rate=3.0, pw50=2.5)
    s = bench.script
    wide = bench.gate("prbs15", samples=8000, gap_cycles=3000, edits=[("insert", 2000, 12)])
    narrow = bench.gate("prbs15", samples=8000, edits=[("insert", 2000, 3)])
    first = bench.measure_model("prbs15", "epr4", 0, [wide])
    second = bench.measure_model("prbs15", "epr4", 0, [narrow])
    if first.gates[0].slips != [None] or second.gates[0].slips != [3]:
        raise RuntimeError(f"model slips {first.gates[0].slips} and {second.gates[0].slips}")
    s.timeout(narrow.fall_cycle + 100000)
    bench.start()
    bench.push_measure("prbs15", "epr4", 0, cookie=0x738)
    s.play()
    s.wait_line(wide.fall_cycle + DRAIN_CYCLES)
    bench.push_abort(0x739)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_measure(first, 0x738, "ABORTED")
    expect_abort(bench, 0x739)
    bench.push_measure("prbs15", "epr4", 0, cookie=0x73A)
    s.wait_line(narrow.fall_cycle + DRAIN_CYCLES)
    bench.push_abort(0x73B)
    s.ring(4, RECORD_TIMEOUT)
    bench.expect_measure(second, 0x73A, "ABORTED")
    expect_abort(bench, 0x73B)
    s.wait_play()
    bench.notes.update(slips=[first.gates[0].slips, second.gates[0].slips])
    return finish(bench, build_dir)


@test
def relock_slip_prbs(build_dir):
    """Error events of every class, a burst that forces relock, and slips of +3 and -2."""
    bench = Bench(rate=3.0, pw50=2.5)
    events = [("flip", 600, 1), ("flip", 700, 2), ("flip", 800, 1), ("flip", 802, 1),
              ("flip", 900, 1), ("flip", 906, 1), ("flip", 1000, 16), ("flip", 1100, 20),
              ("flip", 1200, 5), ("flip", 1300, 3), ("flip", 1304, 2)]
    events += [("flip", 1400 + 40 * k, k + 1) for k in range(15)]
    first = bench.gate("prbs15", samples=6000, edits=events)
    second = bench.gate("prbs15", samples=8000, edits=[("burst", 1500, 400)])
    third = bench.gate("prbs15", samples=9000, edits=[("insert", 2000, 3), ("delete", 5000, 2)])
    infos = [first, second, third]
    model = bench.measure_model("prbs15", "epr4", 0, infos)
    aborted_measure(bench, "prbs15", model, third, 0x730)
    bench.notes.update(slips=[g.slips for g in model.gates],
                       losses=[g.loss_bits for g in model.gates],
                       events=[model.counters[10 + k] for k in range(16)])
    return finish(bench, build_dir)


@test
def slip_user(build_dir):
    """User pattern: a one-bit insertion and a three-bit deletion relock by alignment."""
    user = user_pattern(1500, seed=33)
    setup = checker.Setup(custom_target=CUSTOM_TARGET, user_len=len(user))
    bench = Bench(rate=3.0, pw50=2.5, user=user, setup=setup)
    infos = [bench.gate("user", samples=9000, edits=[("insert", 1500, 1), ("delete", 4000, 3)]),
             bench.gate("user", samples=6000, edits=[("burst", 2000, 300)])]
    model = bench.measure_model("user", "epr4", 0, infos)
    aborted_measure(bench, "user", model, infos[-1], 0x740)
    bench.notes.update(slips=[g.slips for g in model.gates],
                       losses=[g.loss_bits for g in model.gates])
    return finish(bench, build_dir)


def erased_ranges(model, length=300, stages=15):
    """Bounds of a PRBS measure over one erased region of length bits.

    The detector may decide either constant inside the region, so CHECKED,
    ERRORS, ENERGY and the events are bounded, not exact.
    """
    slack = length + stages + 64
    ranges = {
        "CHECKED": (model.counter("CHECKED") - slack, model.counter("CHECKED") + slack),
        "ERRORS": (1, length),
        "ENERGY": (0, model.counter("ENERGY") + slack * 65536),
    }
    for k in range(16):
        ranges[f"EVENT_{k + 1}"] = (0, length)
    return ranges


@test
def erased_region(build_dir):
    """Erased media inside a gate: lock is lost and regained, no bit is lost."""
    bench = Bench(rate=3.0, pw50=2.5)
    info = bench.gate("prbs15", samples=9000, edits=[("erase", 3000, 300, 0)])
    model = bench.measure_model("prbs15", "epr4", 0, [info])
    aborted_measure(bench, "prbs15", model, info, 0x750, ranges=erased_ranges(model))
    bench.notes.update(bits=model.counter("BITS"), losses=model.gates[0].loss_bits,
                       locks=model.gates[0].lock_bits)
    return finish(bench, build_dir)


def model_receive(bench, stimulus, info, target, phase=None):
    """Floating-point equalizer and detector over one gate's data bits."""
    track = bench.track
    levels = np.asarray(checker.target_levels(target, bench.setup), dtype=np.float64)
    receiver = reference.Reference(bench.config, stimulus.samples, levels)
    span = slice(info.data_bit, info.data_end_bit)
    return receiver.receive(track.bits()[span], bench.sample_times(info)[span], phase=phase), levels


def gate_with_decisions(bench, info, decided):
    """A gate's detected bits with the data area replaced by model decisions."""
    detected = bench.detected(info).copy()
    offset = info.data_bit - info.first_sample_bit + bench.delay(info.target)
    detected[offset:offset + len(decided)] = decided[:len(detected) - offset]
    return detected


def noise_for_gate_snr(config, levels, delay, snr_target_db, bits=16000, iterations=14):
    """ADC noise rms at which calibrate.fit_gate reports snr_target_db on ideal T-samples."""
    base = replace(config, noise_rms=0.0, seed=config.seed + 50)
    track = channel.Track(base)
    info = track.gate("prbs15", samples=bits)
    clean = channel.readback(base, track.bits(), track.bit_times(),
                             track.total_cycles(64) * channel.LANES)
    unit = channel.unit_noise(base, len(clean))
    span = slice(info.data_bit, info.data_end_bit)
    times = track.bit_times()[span] + calibrate.sampling_instant(levels) * base.bit_period

    def measure(noise):
        samples = channel.distort(base, clean, unit, noise_rms=noise)
        return calibrate.fit_gate(samples, times, track.bits()[span], levels, delay,
                                  interpolate=reference.interpolate_ideal)[2]

    return bisect_noise(measure, snr_target_db, config.amplitude / 2.0, iterations)


def bisect_noise(measure, snr_target_db, upper, iterations):
    """Noise rms in 0 .. upper at which measure(noise) falls to snr_target_db."""
    low, high = 0.0, upper
    for _ in range(iterations):
        middle = 0.5 * (low + high)
        if measure(middle) > snr_target_db:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def snr_ranges(bits, gates=1):
    """Counter bounds of a noisy SNR measure over whole gates of clean data."""
    ranges = {name: (0, (1 << 48) - 1) for name in checker.COUNTER_NAMES}
    ranges.update(BITS=(bits, bits), GATES=(gates, gates), SYNC_MISS=(0, 0),
                  CHECKED=(bits - 2000 * gates, bits), ERRORS=(0, bits // 20), SLIPS=(0, 0),
                  SLIP_NET=(0, 0))
    return ranges


def snr_case(build_dir, rate, pw50, seed, targets_db=(12.0, 18.0, 24.0, 30.0), signal_band=0.0):
    """SNR from the record's ENERGY and MSE against the model's, 12 to 30 dB.

    The model takes band-limited T-samples of the same ADC samples at the
    target's sampling instants, so the instance's interpolator, timing and
    fixed-point arithmetic all show as a difference from its SNR. Each gate's
    taps are fitted by least squares on those T-samples and programmed with
    the gain loop and adaptation off, and the model forms ENERGY and MSE with
    the same taps. Noise is low-passed to 0.3 cycles per sample. The readback
    is not, but for a signal_band, so its aliased part near the Nyquist
    frequency stays in the model's T-samples, where the instance's
    interpolator attenuates it.
    """
    bench = Bench(rate=rate, pw50=pw50, amplitude=80.0, noise_rms=0.3, seed=seed)
    bench.config.noise_band = 0.3
    bench.config.signal_band = signal_band
    s = bench.script
    levels = checker.target_levels("epr4", bench.setup)
    noise = [noise_for_gate_snr(bench.config, levels, bench.delay("epr4"), snr)
             for snr in targets_db]
    infos = [bench.gate("prbs15", samples=16000, gap_cycles=1500, noise_rms=n) for n in noise]
    stimulus, _ = channel.build_stimulus(bench.track)
    delay = bench.delay("epr4")

    fits = []
    for info in infos:
        span = slice(info.data_bit, info.data_end_bit)
        fits.append(calibrate.fit_gate(stimulus.samples, bench.sample_times(info)[span],
                                       bench.track.bits()[span], levels, delay,
                                       interpolate=reference.interpolate_ideal))

    def gate_setup(fe_gain, codes):
        values = {"FE_GAIN": fe_gain, "FE_AGC": 0x00C80800}
        values.update({f"EQ_TAP{i}": code & 0x3FF for i, code in enumerate(codes)})
        return values

    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start(extra=gate_setup(*fits[0][:2]))
    s.play()
    for k, (info, (fe_gain, codes, model_snr)) in enumerate(zip(infos, fits)):
        clean = bench.measure_model("prbs15", "epr4", 0, [info])
        bits = clean.counter("BITS")
        if k > 0:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES)
            s.setup(gate_setup(fe_gain, codes))
            s.wr("CONTROL", 1)
        bench.push_measure("prbs15", "epr4", 0, cookie=0x800 + k, adapt=False, commit=True)
        s.wait_line(info.fall_cycle + DRAIN_CYCLES)
        bench.push_abort(0x880 + k)
        s.ring(2 * k + 2, RECORD_TIMEOUT)
        number = bench.expect_measure(clean, 0x800 + k, "ABORTED", ranges=snr_ranges(bits))
        expect_abort(bench, 0x880 + k)
        s.snr(number, model_snr, 0.3)
        bench.notes[f"snr_{targets_db[k]:.0f}"] = f"noise {noise[k]:.3f} model {model_snr:.3f} dB"
    s.wait_play()
    return finish(bench, build_dir)


# SNR sweeps at rate, PW50/T and seed
#
# On PW50/T 1.5 the readback aliases so much that the noise-free floor of the
# model is about 26.4 dB at 2.7 Gb/s and 23.7 dB at 3.6 Gb/s, so the second
# gate of snr_sweep_pw15_mid and snr_sweep_pw15_high runs nearly without noise
# at that floor rather than at 30 dB. snr_sweep_pw15_ctf adds a zero-phase
# low-pass at 0.45 cycles per sample ahead of the ADC, standing for the
# channel's continuous-time filter, which lifts that floor above 30 dB.
ENDS_DB = (12.0, 30.0)
test_table(snr_case, {
    "snr_sweep":           (1.92, 2.0,  4),
    "snr_sweep_mid":       (2.7,  2.5,  5),
    "snr_sweep_high":      (3.6,  2.5,  6),
    "snr_sweep_3000":      (3.0,  2.5, 11),
    "snr_sweep_3300":      (3.3,  2.5, 12),
    "snr_sweep_pw20":      (2.7,  2.0, 13),
    "snr_sweep_pw15_low":  (1.92, 1.5, 21, ENDS_DB),
    "snr_sweep_pw15_mid":  (2.7,  1.5, 22, ENDS_DB),
    "snr_sweep_pw15_high": (3.6,  1.5, 23, ENDS_DB),
    "snr_sweep_pw15_ctf":  (3.6,  1.5, 27, ENDS_DB, 0.45),
    "snr_sweep_pw30_low":  (1.92, 3.0, 24, ENDS_DB),
    "snr_sweep_pw30_mid":  (2.7,  3.0, 25, ENDS_DB),
    "snr_sweep_pw30_high": (3.6,  3.0, 26, ENDS_DB),
    "snr_sweep_pw30_3000": (3.0,  3.0, 28, ENDS_DB),
})


# ---------------------------------------------------------------------------
# Media at a bit error rate and a measure over it
# ---------------------------------------------------------------------------

def noise_at_rate(error_rate, low, high, steps, target_ber=1e-3):
    """Geometric bisection of the noise rms at which error_rate crosses target_ber."""
    for _ in range(steps):
        middle = np.sqrt(low * high)
        if error_rate(middle) < target_ber:
            low = middle
        else:
            high = middle
    return np.sqrt(low * high)


def gate_receiver(config, levels, seed, bits):
    """Floating-point receiver of one noise-free gate at a noise rms to choose.

    The function returned gives the receiver's result and the written bits.
    The receiver samples at the target's sampling instants.
    """
    base = replace(config, noise_rms=0.0, seed=seed)
    track = channel.Track(base)
    cycles = int(bits * base.bit_period / channel.LANES)
    info = track.gate("prbs31", cycles=cycles)
    clean = channel.readback(base, track.bits(), track.bit_times(),
                             track.total_cycles(64) * channel.LANES)
    unit = channel.unit_noise(base, len(clean))
    span = slice(info.data_bit, info.data_end_bit)
    times = track.bit_times()[span] + calibrate.sampling_instant(levels) * base.bit_period
    written = track.bits()[span]

    def receive(noise):
        noisy = channel.distort(base, clean, unit, noise_rms=noise)
        return reference.Reference(base, noisy, levels).receive(written, times, phase=0.0), written

    return receive


def noise_for_ber(config, levels, target_ber=1e-3, bits=100000):
    """ADC noise rms at which the floating-point receiver gives target_ber."""
    receive = gate_receiver(config, levels, 17, bits)

    def ber(noise):
        result, _ = receive(noise)
        return max(float(np.mean(result["errors"][64:-64])), 1e-7)

    return noise_at_rate(ber, 1.0, 20.0, 10, target_ber)


def settle_noise(bench, stimulus, clean, unit, noise, error_rate):
    """Noise near noise at which error_rate() of the media gives 1e-3, put on the media.

    The noise is settled on this very media, where the count is taken.
    """
    def rate(level):
        stimulus.samples = channel.distort(bench.config, clean, unit, noise_rms=level)
        return error_rate()

    noise = noise_at_rate(rate, 0.8 * noise, 1.25 * noise, 7)
    stimulus.samples = channel.distort(bench.config, clean, unit, noise_rms=noise)
    bench.stimulus_override = stimulus
    return noise


def fit_first_gate(bench, stimulus, info, levels):
    """Front-end gain, equalizer codes and SNR of the least-squares fit on one gate."""
    span = slice(info.data_bit, info.data_end_bit)
    return calibrate.fit_gate(stimulus.samples, bench.sample_times(info)[span],
                              bench.track.bits()[span], levels, bench.delay("epr4"))


def measure_model(bench, infos, bits, decisions, first_gate=0):
    """Checker model of a PRBS31 measure from gate first_gate on, and its last gate.

    decisions(index) gives the model's decided bits of gate index.
    """
    model = checker.Measure(bench.setup, "prbs31", "epr4", bits)
    last = first_gate
    for index in range(first_gate, len(infos)):
        if model.status is not None:
            break
        model.gate(gate_with_decisions(bench, infos[index], decisions(index)))
        last = index
    return model, last


def free_ranges(bits):
    """Counters free but for CHECKED, exactly bits, and no sync miss or slip."""
    ranges = {name: (0, (1 << 48) - 1) for name in checker.COUNTER_NAMES}
    ranges.update(CHECKED=(bits, bits), SYNC_MISS=(0, 0), SLIPS=(0, 0))
    return ranges


def path_registers(fe_gain, codes, **extra):
    values = {"FE_GAIN": fe_gain, "FE_AGC": 0x00C80800, **extra}
    values.update({f"EQ_TAP{i}": code & 0x3FF for i, code in enumerate(codes)})
    return values


def play_measures(bench, infos, registers, measures, counters, note=None):
    """Setup, PRBS31 EPR4 measures queued before the first gate, and live counters.

    measures holds (bits, cookie, mode) of each measure. The counters are read
    after every gate, and the script waits for a record of every measure.
    """
    s = bench.script
    s.timeout(infos[-1].fall_cycle + 100000)
    s.axi_ready(60)
    bench.start(extra=registers)
    for bits, cookie, mode in measures:
        bench.push_measure("prbs31", "epr4", bits, cookie=cookie, mode=mode)
    s.play()
    if note:
        s.comment(note)
    for info in infos:
        s.wait_line(info.fall_cycle + 400)
        for counter in counters:
            s.live(counter)
    s.ring(len(measures), infos[-1].fall_cycle + RECORD_TIMEOUT)


def ber_case(build_dir, total_bits, ratio_percent=130):
    """Measure of total_bits at the noise where the floating-point model gives 1e-3.

    The model samples at bit centres, as the instance does, and the instance
    starts from the model's least-squares taps for that noise with its gain
    loop off, so the two differ only in what the target is about.
    """
    bench = Bench(rate=2.7, pw50=2.5, amplitude=90.0, seed=8)
    s = bench.script
    levels = np.asarray(checker.target_levels("epr4", bench.setup), dtype=np.float64)
    noise = noise_for_ber(bench.config, levels)
    bench.config.noise_rms = noise
    per_gate = 16000
    gates = int(np.ceil(total_bits / (per_gate - 500))) + 1
    infos = [bench.gate("prbs31", samples=per_gate + 400) for _ in range(gates)]
    stimulus, clean = channel.build_stimulus(bench.track)
    unit = channel.unit_noise(bench.config, len(clean))

    def model_ber():
        errors = checked = 0
        for info in infos[:6]:
            result, _ = model_receive(bench, stimulus, info, "epr4", phase=0.0)
            errors += int(result["errors"][64:].sum())
            checked += len(result["errors"]) - 64
        return errors / checked

    noise = settle_noise(bench, stimulus, clean, unit, noise, model_ber)
    fe_gain, codes, fit_snr = fit_first_gate(bench, stimulus, infos[0], levels)

    raw_errors = 0

    def decisions(index):
        nonlocal raw_errors
        result, _ = model_receive(bench, stimulus, infos[index], "epr4", phase=0.0)
        raw_errors += int(result["errors"].sum())
        return result["decided"]

    model, _ = measure_model(bench, infos, total_bits, decisions)

    play_measures(bench, infos, path_registers(fe_gain, codes), [(total_bits, 0x900, "ml")],
                  (checker.COUNTER["SLIPS"], checker.COUNTER["ERRORS"]),
                  note="slips and errors after every gate, for the log")
    number = bench.expect_measure(model, 0x900, "DONE", ranges=free_ranges(total_bits))
    s.ber(number, model.counter("ERRORS"), ratio_percent)
    s.comment("SNR printed for the log; the bound here is the BER")
    s.snr(number, fit_snr, 99.0)
    s.wait_play()
    for index in range(checker.COUNTERS):
        s.livecnt(number, index)
    bench.notes.update(noise=f"{noise:.3f}", model_errors=model.counter("ERRORS"),
                       model_checked=model.counter("CHECKED"), model_status=model.status,
                       raw_errors=raw_errors, fit_snr=f"{fit_snr:.2f}")
    return finish(bench, build_dir)


@test
def ber_short(build_dir):
    """BER against the floating-point model at its 1e-3 point, over 10^5 bits."""
    return ber_case(build_dir, 100000)


@test
def ber_long(build_dir):
    """BER within 1.3 times the floating-point model's over 10^6 bits at 1e-3."""
    return ber_case(build_dir, 1000000)


@test
def sync_window(build_dir):
    """The mark is searched only from sync_start for sync_length bit indices.

    Marks sit one bit inside and two bits outside the window edges, because
    zero-phase start may add or drop one T-sample of the preamble.
    """
    delay = 3
    setup = checker.Setup(custom_target=CUSTOM_TARGET, sync_start=240, sync_length=32)
    bench = Bench(rate=3.0, pw50=2.5, setup=setup)
    marks = (256, 320, 200, 241, 270, 238, 273)
    infos = [bench.gate("prbs9", samples=4300, preamble=mark - delay, gap_cycles=600)
             for mark in marks]
    model = bench.measure_model("prbs9", "epr4", 0, infos)
    aborted_measure(bench, "prbs9", model, infos[-1], 0xE0)
    bench.notes.update(sync=[g.sync_index for g in model.gates])
    return finish(bench, build_dir)


@test
def short_gates(build_dir):
    """Gates that end inside the search window, just after the mark, and a whole one."""
    setup = checker.Setup(custom_target=CUSTOM_TARGET, sync_fail=8, lock_fail=8)
    bench = Bench(rate=3.0, pw50=2.5, setup=setup)
    delay = bench.delay("epr4")
    infos = [bench.gate("prbs11", samples=1500, sync=False, gap_cycles=600),
             bench.gate("prbs11", samples=256 + 32 + delay + 60, gap_cycles=600),
             bench.gate("prbs11", samples=256 + 32 + delay + 500, gap_cycles=600),
             bench.gate("prbs11", samples=4400, gap_cycles=600)]
    model = bench.measure_model("prbs11", "epr4", 0, infos)
    aborted_measure(bench, "prbs11", model, infos[-1], 0xF0)
    bench.notes.update(sync=[g.sync_index for g in model.gates],
                       data=[g.data_bits for g in model.gates])
    return finish(bench, build_dir)


@test
def short_gate_first(build_dir):
    """Measures whose first gate is short and ends 64 cycles before a whole gate.

    Two measures are queued at once at 1.92 Gb/s. The first gate of each
    has no mark and ends before the search window is passed, one after
    600 T-samples and one after 150, so every block of it is still in the
    pipeline when the next gate rises. Each short gate is a sync miss, and
    each measure ends DONE in the whole gate after it. A histogram of the
    error source owns the first short gate alone and counts its T-samples,
    one more or less where the zero-phase start adds or drops one.
    """
    bench = Bench(rate=1.92, pw50=2.0, freq_offset=-0.002)
    s = bench.script
    plan = ((600, 256), (150, 64))
    pairs = []
    for samples, preamble in plan:
        short = bench.gate("prbs15", samples=samples, preamble=preamble, sync=False,
                           gap_cycles=64)
        whole = bench.gate("prbs15", samples=4300, gap_cycles=1500)
        pairs.append((short, whole))
    models = []
    for short, whole in pairs:
        bits = bench.checked_per_gate("prbs15", "epr4", [whole])[0] // 2
        models.append((bits, bench.measure_model("prbs15", "epr4", bits, [short, whole])))
    samples = len(bench.detected(pairs[0][0]))

    s.timeout(pairs[-1][1].fall_cycle + 100000)
    s.axi_ready(60)
    bench.start()
    windows(bench)
    bench.push_measure("prbs15", "epr4", models[0][0], cookie=0x930, adapt=False)
    s.push(data.histo_descriptor("error", 1, length=data.HISTO_BYTES, cookie=0x93F))
    bench.push_measure("prbs15", "epr4", models[1][0], cookie=0x931, adapt=False)
    s.play()
    s.ring(1, pairs[0][1].fall_cycle + RECORD_TIMEOUT)
    data.expect_data_record(s, s.next_record(), "histo", "DONE", 0x93F, address=HISTO_BASE,
                            length=data.HISTO_BYTES,
                            results=[(samples - 1, samples + 1), 0, 1, 0, 0])
    for k, ((short, whole), (bits, model)) in enumerate(zip(pairs, models)):
        s.ring(k + 2, whole.fall_cycle + RECORD_TIMEOUT)
        bench.expect_measure(model, 0x930 + k, "DONE")
        bench.notes[f"short_{k}_cycles"] = short.fall_cycle - short.rise_cycle
        bench.notes[f"bits_{k}"] = bits
        bench.notes[f"sync_miss_{k}"] = model.counter("SYNC_MISS")
    s.wait_play()
    s.rd("STATUS", 0, 0xF)
    bench.notes["histo_samples"] = samples
    return finish(bench, build_dir)


@test
def lock_fail_user(build_dir):
    """User pattern: a lasting loss in an unbounded gate ends with LOCK_FAIL by bits."""
    user = user_pattern(2000, seed=41)
    setup = checker.Setup(custom_target=CUSTOM_TARGET, user_len=len(user), lock_fail=0,
                          lock_fail_bits=2500)
    bench = Bench(rate=2.4, pw50=2.2, user=user, setup=setup)
    info = bench.gate("user", samples=12000,
                      edits=[("insert", 1800, 1), ("burst", 4000, 7000)])
    model = bench.measure_model("user", "epr4", 0, [info])
    measure_to_end(bench, "user", model, info, 0xF8, "LOCK_FAIL")
    bench.notes.update(status=model.status, end=model.gates[0].end,
                       slips=model.gates[0].slips, losses=model.gates[0].loss_bits)
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Long run
# ---------------------------------------------------------------------------
PRBS23_PERIOD = 8388607


def long_edits(data_bits):
    """Error events, erased regions, a burst and slips spread over a long gate."""
    edits = [("flip", 100000 + 40 * k, k + 1) for k in range(16)]
    plan = [("erase", 0.12, 1000, 0), ("burst", 0.25, 400), ("insert", 0.37, 3),
            ("erase", 0.5, 4000, 0), ("delete", 0.62, 2), ("flip", 0.7, 5),
            ("insert", 0.8, 1), ("burst", 0.9, 600), ("delete", 0.95, 7)]
    for kind, where, *rest in plan:
        edits.append((kind, int(where * data_bits), *rest))
    return edits


@test
def prbs23_long(build_dir):
    """One unbounded measure gate over a whole PRBS-23 period with data lost and slips.

    The gate has no noise, so that the detector decides the written bits,
    also in the erased regions, whose readback is exactly zero. Every
    counter but MSE is then judged exactly.
    """
    bench = Bench(rate=3.6, pw50=2.5, noise_rms=0.0, seed=23)
    s = bench.script
    samples = PRBS23_PERIOD + 40000
    info = bench.gate("prbs23", samples=samples, edits=long_edits(PRBS23_PERIOD))
    model = bench.measure_model("prbs23", "epr4", 0, [info])
    gate = model.gates[0]
    if (model.counter("CHECKED") < PRBS23_PERIOD or len(gate.loss_bits) < 4
            or not any(gate.slips)):
        raise ValueError("prbs23_long: the gate does not cover its cases")

    # Offset loop and LMS off, so that an erased region reaches the detector as exact zeros
    s.timeout(info.fall_cycle + 100000)
    s.axi_ready(60)
    bench.start(extra={"FE_DC": 0x00000C00})
    bench.push_measure("prbs23", "epr4", 0, cookie=0x7A0, adapt=False)
    s.play()
    s.wait_line(info.fall_cycle + DRAIN_CYCLES)
    s.rd("STATUS", 1, 1)
    bench.push_abort(0x7A1)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_measure(model, 0x7A0, "ABORTED")
    expect_abort(bench, 0x7A1)
    s.wait_play()
    bench.notes.update(bits=model.counter("BITS"), checked=model.counter("CHECKED"),
                       errors=model.counter("ERRORS"), slips=gate.slips,
                       losses=len(gate.loss_bits), locks=len(gate.lock_bits),
                       events=[model.counter(f"EVENT_{k + 1}") for k in range(16)])
    return finish(bench, build_dir)
