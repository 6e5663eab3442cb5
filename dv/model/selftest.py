#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# selftest.py  Checks of the reference model's own pieces
# ---------------------------------------------------------------------------

import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import averager  # noqa: E402
import calibrate  # noqa: E402
import channel  # noqa: E402
import checker  # noqa: E402
import npml  # noqa: E402
import prbs  # noqa: E402
import reference  # noqa: E402
import timing_fit  # noqa: E402

CHECKS = []


def check(function):
    CHECKS.append(function)
    return function


# ---------------------------------------------------------------------------
# Patterns
# ---------------------------------------------------------------------------
@check
def prbs_periods():
    for order in (7, 9, 11, 15):
        length = prbs.period(order)
        bits = prbs.prbs_bits(order, 2 * length + 10)
        assert np.array_equal(bits[:length + 10], bits[length:2 * length + 10]), order
        for divisor in (3, 5, 7, 31, 73, 127, 151):
            if length % divisor == 0 and divisor < length:
                assert not np.array_equal(bits[:length - divisor], bits[divisor:length]), order
        ones = int(bits[:length].sum())
        _, _, inverted = prbs.POLYNOMIALS[order]
        assert ones == (length - (1 << (order - 1)) if inverted else 1 << (order - 1)), order


@check
def prbs_first_bits():
    for order, (stages, tap, inverted) in prbs.POLYNOMIALS.items():
        bits = prbs.prbs_bits(order, stages + 40)
        raw = bits ^ np.uint8(inverted)
        assert raw[:stages].all(), order
        for k in range(stages, len(raw)):
            assert raw[k] == raw[k - stages] ^ raw[k - tap], (order, k)
    assert "".join(map(str, prbs.prbs_bits(7, 14))) == "11111110000001"
    assert "".join(map(str, prbs.prbs_bits(9, 15))) == "111111111000001"
    assert "".join(map(str, prbs.prbs_bits(15, 17))) == "00000000000000011"


@check
def prbs_long_orders():
    for order in (23, 31):
        stages, tap, inverted = prbs.POLYNOMIALS[order]
        bits = prbs.prbs_bits(order, 200000) ^ np.uint8(inverted)
        k = np.arange(stages, len(bits))
        assert np.array_equal(bits[k], bits[k - stages] ^ bits[k - tap]), order
        offset = prbs.prbs_bits(order, 100, start=123456) ^ np.uint8(inverted)
        assert np.array_equal(offset, bits[123456:123556]), order


@check
def user_pattern_wraps():
    user = np.array([1, 0, 0, 1, 1], dtype=np.uint8)
    bits = prbs.pattern_bits("user", 12, start=3, user=user)
    assert list(bits) == [1, 1, 1, 0, 0, 1, 1, 1, 0, 0, 1, 1]


# ---------------------------------------------------------------------------
# Channel and floating-point receiver
# ---------------------------------------------------------------------------
@check
def readback_levels():
    config = channel.ChannelConfig(rate_gbps=1.92, pw50=2.0, amplitude=50.0, noise_rms=0.0)
    track = channel.Track(config)
    info = track.gate("prbs7", samples=3000)
    stimulus, clean = channel.build_stimulus(track)
    assert np.abs(clean).max() <= 50.0 + 1e-9
    assert np.abs(stimulus.samples).max() <= 50
    assert stimulus.gate.sum() == info.fall_cycle - info.rise_cycle
    isolated = channel.lorentzian(np.array([0.0, 2.0]), 4.0)
    assert abs(isolated[0] - 1.0) < 1e-12 and abs(isolated[1] - 0.5) < 1e-12


@check
def clipping_and_offset():
    config = channel.ChannelConfig(amplitude=100.0, dc_offset=60.0)
    samples = channel.distort(config, np.array([-200.0, 0.0, 100.0]), np.zeros(3))
    assert list(samples) == [-128, 60, 127]


@check
def pulse_that_ends_and_gate_level():
    config = channel.ChannelConfig(rate_gbps=1.92, pw50=2.0, amplitude=60.0, pulse_reach=3.0)
    reach = 3.0 * config.pw50 * config.nominal_period
    t = np.array([0.0, reach - 0.01, reach, reach + 5.0])
    shape = channel.pulse(t, config.pw50 * config.nominal_period, config.pulse_reach)
    assert shape[0] == 1.0 and shape[1] > 0.0 and shape[2] == 0.0 and shape[3] == 0.0
    track = channel.Track(config)
    info = track.gate("prbs7", samples=600, data_level=0, dc_level=7)
    stimulus, _ = channel.build_stimulus(track)
    start = int(np.ceil(track.bit_times()[info.data_bit] + reach))
    end = info.fall_cycle * channel.LANES
    assert (stimulus.samples[start:end] == 7).all()


@check
def viterbi_noiseless():
    rng = np.random.default_rng(1)
    bits = rng.integers(0, 2, 5000).astype(np.uint8)
    for target in ("pr4", "epr4", (0.5, 1.5, -1.5, -0.5)):
        y = reference.ideal_output(bits, target)
        decided = reference.viterbi(y, target)
        assert np.array_equal(decided[3:], bits[3:]), target


@check
def viterbi_beats_slicer():
    rng = np.random.default_rng(2)
    bits = rng.integers(0, 2, 40000).astype(np.uint8)
    y = reference.ideal_output(bits, "epr4") + rng.normal(0.0, 0.55, len(bits))
    decided = reference.viterbi(y, "epr4")
    viterbi_errors = int(np.sum(decided[4:] != bits[4:]))
    assert viterbi_errors < 200, viterbi_errors


@check
def equalizer_on_channel():
    config = channel.ChannelConfig(rate_gbps=2.7, pw50=2.5, amplitude=100.0, noise_rms=0.0)
    levels = (1.0, 1.0, -1.0, -1.0)
    track = channel.Track(config)
    info = track.gate("prbs15", samples=12000)
    stimulus, _ = channel.build_stimulus(track)
    span = slice(info.data_bit, info.data_end_bit)
    times = track.bit_times()[span]
    result = reference.Reference(config, stimulus.samples, levels).receive(
        track.bits()[span], times)
    assert int(result["errors"][8:-8].sum()) == 0
    snr, _, _ = reference.snr_db(result["y"][64:-64], result["bits"][64:-64], levels)
    assert snr > 28.0, snr
    out, _ = reference.lms_equalize(result["x"], result["bits"], levels, result["taps"],
                                    result["delay"])
    lms_snr, _, _ = reference.snr_db(out[2000:-64], result["bits"][2000:-64], levels)
    assert lms_snr > snr - 1.0, (lms_snr, snr)


@check
def gate_ends_on_bit_boundary():
    for rate, offset in ((1.92, -0.002), (3.6, 0.002), (2.7, 0.0)):
        config = channel.ChannelConfig(rate_gbps=rate, freq_offset=offset)
        track = channel.Track(config)
        for samples in (4097, 4100, 4160):
            info = track.gate("prbs7", samples=samples)
            times = track.bit_times()
            first = times[info.first_sample_bit]
            assert info.rise_cycle * 8 <= first < info.rise_cycle * 8 + config.bit_period
            margin = info.fall_cycle * 8 - times[info.last_sample_bit]
            assert abs(margin - 0.5 * config.bit_period) < 1e-6, margin
            assert abs(len(track.detected(info)) - samples) <= 8 / config.bit_period + 1


@check
def farrow_interpolation():
    times = 20.0 + np.arange(400) * 0.737
    constant = np.full(600, 37.0)
    assert np.allclose(reference.interpolate_farrow(constant, times), 37.0)
    grid = np.arange(600)
    tone = np.cos(2 * np.pi * 0.1 * grid + 0.3)
    wanted = np.cos(2 * np.pi * 0.1 * times + 0.3)
    error = reference.interpolate_farrow(tone, times) - wanted
    assert 10 * np.log10(np.mean(error ** 2) / np.mean(wanted ** 2)) < -45.0
    whole = reference.interpolate_farrow(tone, np.arange(20.0, 580.0))
    assert np.allclose(whole, tone[20:580], atol=0.02)


@check
def ideal_interpolation():
    grid = np.arange(20000)
    times = 6000.0 + np.arange(8000) * 0.9371
    tone = np.cos(2 * np.pi * 0.45 * grid + 0.3)
    wanted = np.cos(2 * np.pi * 0.45 * times + 0.3)
    error = reference.interpolate_ideal(tone, times) - wanted
    assert 10 * np.log10(np.mean(error ** 2) / np.mean(wanted ** 2)) < -120.0
    assert np.allclose(reference.interpolate_ideal(tone, grid[6000:14000].astype(float)),
                       tone[6000:14000], atol=1e-9)


@check
def filtered_pulse_keeps_wide_pulses():
    shape = channel.filtered_pulse(8.0, 0.45, 120)
    t = np.linspace(-20.0, 20.0, 81)
    assert np.allclose(shape(t), channel.lorentzian(t, 8.0), atol=0.01)
    assert abs(shape(0.3) - shape(-0.3)) < 1e-9


@check
def calibration_taps():
    config = channel.ChannelConfig(rate_gbps=2.7, pw50=2.5, amplitude=100.0)
    result = calibrate.calibrate(config, (64, 64, -64, -64))
    assert result.taps[calibrate.MAIN_TAP] == 256
    assert result.snr_db > 30.0, result.snr_db
    assert 0 < result.fe_gain < 4096


@check
def frontend_arithmetic():
    samples = np.array([10, -10, 100, -128], dtype=np.int16)
    assert list(calibrate.frontend(samples, 256)) == [40, -40, 400, -512]
    assert list(calibrate.frontend(samples, 128, dc=8)) == [16, -24, 196, -256]
    out = calibrate.frontend(np.array([64], dtype=np.int16), 256, asym=512)
    assert out[0] == 256 + 128, out
    level = np.full(8 * 6000, 5, dtype=np.int16)
    estimate = calibrate.dc_loop(level)
    assert abs(estimate[-1] - 20) <= 1, estimate[-1]


# ---------------------------------------------------------------------------
# Bit-exact checker
# ---------------------------------------------------------------------------
def gate_bits(pattern, data, setup, user=None, preamble=40):
    mark = checker.mark_bits(setup.sync_mark)
    written = prbs.pattern_bits(pattern, data, user=user) if isinstance(data, int) else data
    return np.concatenate([channel.preamble_bits(preamble), mark, written])


@check
def checker_clean_prbs():
    setup = checker.Setup()
    for pattern, stages in (("prbs7", 7), ("prbs15", 15), ("prbs31", 31)):
        model = checker.Measure(setup, pattern, "epr4", 0)
        result = model.gate(gate_bits(pattern, 3000, setup))
        assert result.sync_index == 40
        assert result.first_checked == stages + setup.verify_len, pattern
        assert model.counter("BITS") == 3000
        assert model.counter("CHECKED") == 3000 - stages - setup.verify_len
        assert model.counter("ERRORS") == 0


@check
def checker_energy_epr4():
    setup = checker.Setup()
    model = checker.Measure(setup, "prbs9", "epr4", 0)
    model.gate(gate_bits("prbs9", 5000, setup))
    data = prbs.pattern_bits("prbs9", 5000)
    yhat = reference.ideal_output(data, np.array(checker.target_levels("epr4", setup)))
    first = 9 + setup.verify_len
    assert model.counter("ENERGY") == int(np.sum(yhat[first:] ** 2))


@check
def checker_never_locks_on_constant():
    setup = checker.Setup()
    for level in (0, 1):
        for pattern in ("prbs7", "prbs15", "prbs31"):
            model = checker.Measure(setup, pattern, "epr4", 0)
            data = np.full(3000, level, dtype=np.uint8)
            result = model.gate(gate_bits(pattern, data, setup))
            assert not result.locked_ever, (pattern, level)
            assert model.counter("CHECKED") == 0


@check
def checker_events_and_limit():
    setup = checker.Setup()
    data = prbs.pattern_bits("prbs11", 4000).copy()
    for position, length in ((500, 1), (600, 3), (700, 20), (800, 1), (803, 1)):
        data[position:position + length] ^= 1
    model = checker.Measure(setup, "prbs11", "epr4", 0)
    model.gate(gate_bits("prbs11", data, setup))
    assert model.counter("ERRORS") == 26
    assert model.counter("EVENT_1") == 1
    assert model.counter("EVENT_3") == 1
    assert model.counter("EVENT_4") == 1
    assert model.counter("EVENT_16") == 1
    limited = checker.Measure(setup, "prbs11", "epr4", 1000)
    limited.gate(gate_bits("prbs11", data, setup))
    assert limited.status == "DONE"
    assert limited.counter("CHECKED") == 1000
    assert limited.counter("BITS") == 1000 + 11 + setup.verify_len


@check
def checker_slips():
    setup = checker.Setup()
    for pattern, user in (("prbs15", None), ("user", np.random.default_rng(5).integers(0, 2, 999))):
        for slip in (3, -2, 8, -8):
            expected = prbs.pattern_bits(pattern, 6000, user=user)
            if slip > 0:
                data = np.concatenate([expected[:2000], np.ones(slip, dtype=np.uint8),
                                       expected[2000:]])
            else:
                data = np.concatenate([expected[:2000], expected[2000 - slip:]])
            model = checker.Measure(setup, pattern, "epr4", 0, user=user)
            result = model.gate(gate_bits(pattern, data, setup, user=user))
            assert result.slips == [slip], (pattern, slip, result.slips)
            assert model.counter("SLIPS") == 1
            assert model.counter("SLIP_NET") == slip
            assert model.counter("LOCK_LOSS") == 1
            assert model.counter("BITS") == len(data)


@check
def checker_sync_rules():
    setup = checker.Setup(sync_tolerance=2)
    bits = gate_bits("prbs7", 500, setup)
    bits[40 + 5] ^= 1
    bits[40 + 20] ^= 1
    assert checker.find_sync(bits, setup) == 40
    bits[40 + 30] ^= 1
    assert checker.find_sync(bits, setup) is None
    windowed = checker.Setup(sync_start=50)
    assert checker.find_sync(gate_bits("prbs7", 500, windowed), windowed) is None
    model = checker.Measure(checker.Setup(sync_fail=2), "prbs7", "epr4", 0)
    model.gate(channel.preamble_bits(600))
    assert model.status is None
    model.gate(channel.preamble_bits(600))
    assert model.status == "SYNC_FAIL"
    assert model.counter("SYNC_MISS") == 2



@check
def checker_sync_miss_keeps_lock_fail_run():
    setup = checker.Setup(lock_fail=2, sync_fail=8)
    model = checker.Measure(setup, "prbs15", "epr4", 0)
    unlocked = gate_bits("prbs15", prbs.pattern_bits("prbs9", 2000), setup)
    model.gate(unlocked)
    model.gate(channel.preamble_bits(600))
    assert model.status is None and model.counter("SYNC_MISS") == 1
    model.gate(unlocked)
    assert model.status == "LOCK_FAIL" and model.counter("GATES") == 3

# ---------------------------------------------------------------------------
# Averager
# ---------------------------------------------------------------------------
def level_gate(data_bits, level, start_cycle):
    count = 32 + data_bits
    return averager.AvgGate(sync_index=0, cycles=start_cycle + np.arange(count) // 4,
                            samples=lambda _q: np.full(count, level, dtype=np.int64))


@check
def averager_resumes_at_due_position():
    setup = checker.Setup()
    model = averager.Average(setup, "prbs7", 2, 1, switch=300)
    model.gate(level_gate(100, 1, 0))
    assert model.due == 100 and model.status is None
    model.gate(level_gate(60, 2, 1000))
    assert model.gates[-1].added == 0 and model.idle_run == 1
    model.gate(level_gate(150, 3, 2000))
    assert model.gates[-1].passes == [(0, 132)], model.gates[-1].passes
    assert model.phase == 1 and model.due == 0
    assert [model.sums[0, p] for p in (0, 99, 100, 126)] == [1, 1, 3, 3]
    model.gate(level_gate(200, 4, 3000))
    assert model.status == "DONE"
    assert (model.counts == 1).all()
    assert all(v == 4 for v in model.sums[1])


@check
def averager_waits_for_the_quarter():
    setup = checker.Setup()
    model = averager.Average(setup, "prbs7", 4, 1, switch=50)
    gate = level_gate(1000, 1, 0)
    model.gate(gate)
    starts = [k for _, k in gate.passes]
    assert starts[0] == 32
    for before, after in zip(starts, starts[1:]):
        end_cycle = gate.cycles[before + 126]
        assert gate.cycles[after // 8 * 8] >= end_cycle + 50, (before, after)
        assert (after - 32) % 127 == 0 and after - before - 127 <= 127 + 8 + 50 * 4


@check
def averager_response_of_a_pulse():
    period, phases, width = 127, 4, 2.0
    signs = averager.pattern_signs("prbs7", period)
    sums = np.zeros((phases, period))
    for j in range(phases):
        for p in range(period):
            t = (p + j / phases) - np.arange(-3 * period, 3 * period)
            nrz = np.tile(signs, 6)
            steps = (nrz - np.roll(nrz, 1)) / 2.0
            sums[j, p] = np.sum(steps * channel.lorentzian(t + 0.5, width))
    result = averager.peak_and_width(averager.transition_response(sums, signs, exact=False),
                                     phases)
    assert not result.no_peak
    assert abs(result.pw50 - width) < 0.04, result.pw50
    assert abs(result.time + 0.5) < 0.02, result.time


@check
def averager_edges_and_layout():
    rising = list(range(65 * 2))
    assert averager.peak_and_width(rising, 2).no_peak
    assert averager.output_layout(4, 127) == (2032, 3072)
    assert averager.output_layout(2, 135) == (1088, 1616)
    assert averager.saturate_word(1 << 40) == (1 << 31) - 1
    assert averager.wrap_sum(1 << 47) == -(1 << 47)
    exact = np.zeros((1, 127), dtype=object)
    exact[0, 5] = 3
    response = averager.transition_response(exact, averager.pattern_signs("prbs7", 127))
    signs = averager.pattern_signs("prbs7", 127)
    assert response[0] == 3 * signs[(5 + 32) % 127]


# ---------------------------------------------------------------------------
# Noise-predictive detector
# ---------------------------------------------------------------------------
def ar2_noise(rng, count, a1, a2, sigma=1.0):
    white = rng.normal(0.0, sigma, count)
    out = np.zeros(count)
    for k in range(count):
        out[k] = white[k] + (a1 * out[k - 1] if k >= 1 else 0.0) + (a2 * out[k - 2] if k >= 2 else 0.0)
    return out


@check
def npml_without_taps_is_ml():
    rng = np.random.default_rng(31)
    bits = rng.integers(0, 2, 6000).astype(np.uint8)
    g = (64, 64, -64, -64)
    clean = reference.ideal_output(bits, g)
    for sigma in (0.0, 25.0, 45.0):
        y = clean + rng.normal(0.0, sigma, len(bits))
        ml = reference.viterbi(y, g)
        assert np.array_equal(npml.npml_detect(y, g, 0.0, 0.0, windowed=False), ml), sigma
        windowed = npml.npml_detect(y, g, 0.0, 0.0)
        assert np.sum(windowed != ml) <= max(2, np.sum(ml != bits) // 10), sigma
    unit = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit",
                        "detector_stream")
    sys.path.insert(0, unit)
    import det_model
    for target in ((64, 64, -64, -64), (64, 0, -64, 0), (96, 32, -96, -32)):
        y = np.clip(np.rint(reference.ideal_output(bits, target)
                            + rng.normal(0.0, 40.0, len(bits))), -512, 511).astype(np.int64)
        assert np.array_equal(npml.npml_detect(y, target, 0.0, 0.0, exact=True),
                              det_model.detect_gate(y, target)), target
        assert np.array_equal(npml.npml_detect(y, target, 0.0, 0.0),
                              det_model.detect_gate_float(y, target)), target


@check
def npml_exact_matches_detector_model():
    unit = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit",
                        "detector_stream")
    sys.path.insert(0, unit)
    import det_model
    rng = np.random.default_rng(37)
    targets = ((64, 64, -64, -64), (64, 0, -64, 0), (96, 32, -96, -32), (200, -150, 30, 90))
    for trial in range(8):
        target = targets[trial % 4]
        count = int(rng.integers(1, 2000))
        bits = rng.integers(0, 2, count).astype(np.uint8)
        y = np.clip(np.rint(reference.ideal_output(bits, target)
                            + rng.normal(0.0, (0, 20, 60, 300)[trial % 4], count)), -512, 511)
        windows = (count + 63) // 64
        codes = [tuple(int(v) for v in rng.integers(-256, 256, 2))
                 for _ in range(1 if trial < 4 else windows)]
        codes = codes * windows if len(codes) == 1 else codes
        expected = det_model.detect_gate_np(y.astype(np.int64), target, codes)
        seen = npml.npml_detect(y.astype(np.int64), target, 0.0, 0.0, exact=True,
                                window_taps=[(a / 128, b / 128) for a, b in codes])
        assert np.array_equal(seen, expected), trial


@check
def npml_noiseless_with_taps():
    rng = np.random.default_rng(32)
    bits = rng.integers(0, 2, 3000).astype(np.uint8)
    g = (64, 64, -64, -64)
    y = reference.ideal_output(bits, g)
    for p1, p2 in ((0.5, -0.25), (-1.0, 0.5), (1.9921875, -2.0), (-2.0, 1.9921875)):
        assert np.array_equal(npml.npml_detect(y, g, p1, p2)[8:], bits[8:]), (p1, p2)
        exact = npml.npml_detect(np.rint(y).astype(np.int64), g, p1, p2, exact=True)
        assert np.array_equal(exact[8:], bits[8:]), (p1, p2)


@check
def npml_white_noise_gains_nothing():
    rng = np.random.default_rng(33)
    bits = rng.integers(0, 2, 60000).astype(np.uint8)
    g = (1.0, 1.0, -1.0, -1.0)
    noise = rng.normal(0.0, 0.62, len(bits))
    y = reference.ideal_output(bits, g) + noise
    p1, p2 = npml.least_squares_predictor(noise)
    assert abs(p1) < 0.02 and abs(p2) < 0.02, (p1, p2)
    assert abs(npml.prediction_gain_db(noise, p1, p2)) < 0.01
    ml = int(np.sum(npml.npml_detect(y, g, 0.0, 0.0) != bits))
    predicted = int(np.sum(npml.npml_detect(y, g, p1, p2) != bits))
    assert ml > 100, ml
    assert 0.85 * ml <= predicted <= 1.15 * ml, (ml, predicted)


@check
def npml_coloured_noise_beats_ml():
    rng = np.random.default_rng(34)
    bits = rng.integers(0, 2, 60000).astype(np.uint8)
    g = (1.0, 1.0, -1.0, -1.0)
    noise = ar2_noise(rng, len(bits), 0.6, -0.3, 0.47)
    y = reference.ideal_output(bits, g) + noise
    p1, p2 = npml.least_squares_predictor(noise)
    assert npml.prediction_gain_db(noise, p1, p2) > 1.0
    ml = int(np.sum(npml.npml_detect(y, g, 0.0, 0.0) != bits))
    predicted = int(np.sum(npml.npml_detect(y, g, p1, p2) != bits))
    assert ml > 200 and predicted < 0.5 * ml, (ml, predicted)


@check
def predictor_of_ar2():
    rng = np.random.default_rng(35)
    for a1, a2 in ((0.6, -0.3), (-0.2, -0.5), (1.2, -0.6)):
        e = ar2_noise(rng, 100000, a1, a2)
        p1, p2 = npml.least_squares_predictor(e)
        assert abs(p1 - a1) < 0.02 and abs(p2 - a2) < 0.02, (a1, a2, p1, p2)
        gain = npml.prediction_gain_db(e, p1, p2)
        assert abs(gain - 10.0 * np.log10(np.var(e))) < 0.1, (gain, np.var(e))


@check
def predictor_adapt_rule():
    rng = np.random.default_rng(36)
    e = np.rint(ar2_noise(rng, 80000, 0.6, -0.3, 12.0)).astype(np.int64)
    taps, eps, _ = npml.predictor_adapt(npml.blocks_of(e), (0, 0), 10)
    assert taps.shape == (len(e) // 8 + 1, 2)
    assert abs(taps[-1][0] / 128 - 0.6) < 0.05 and abs(taps[-1][1] / 128 + 0.3) < 0.05, taps[-1]
    assert len(eps[0]) == 8 and eps[0][0] == e[0]
    p = taps[5]
    k = 5 * 8 + 3
    assert eps[5][3] == e[k] - ((p[0] * e[k - 1] + p[1] * e[k - 2]) >> 7)

    # Two blocks by hand: sgn(0) = 0, the floor of a negative step, a partial block
    taps, eps, acc = npml.predictor_adapt([np.array([4, 2, 1]), np.array([-3])], (64, -32), 19)
    assert [list(block) for block in eps] == [[4, 0, 1], [-3]]
    first = (64 << 16) + ((2 << 16) >> 19), (-32 << 16) + ((4 << 16) >> 19)
    assert first == ((64 << 16) + 0, (-32 << 16) + 0)
    assert acc == (first[0] + ((-1 << 16) >> 19), first[1] + ((-2 << 16) >> 19))
    assert acc == ((64 << 16) - 1, (-32 << 16) - 1)
    assert [tuple(row) for row in taps] == [(64, -32), (64, -32), (63, -33)]

    # Saturation at both ends
    taps, _, acc = npml.predictor_adapt([np.full(8, 100)], (0, 0), 0)
    assert tuple(taps[-1]) == (255, 255) and acc == (npml.ACC_MAX, npml.ACC_MAX)
    taps, _, acc = npml.predictor_adapt([np.array([100, -100] * 4)], (0, 0), 0)
    assert tuple(taps[-1]) == (-256, 255) and acc == (npml.ACC_MIN, npml.ACC_MAX)


@check
def np_tap_words():
    for p1, p2 in ((0, 0), (-256, 255), (255, -256), (-6, -63)):
        assert npml.taps_from_word(npml.taps_word(p1, p2)) == (p1, p2)
    assert npml.taps_word(-1, 1) == 0x000101FF
    assert npml.quantize_taps(3.0, -3.0) == (255, -256)


# ---------------------------------------------------------------------------
# Zero-phase start fit
# ---------------------------------------------------------------------------
def preamble_wave(times, period, pw50_bits=2.0, amplitude=240.0, tone_only=False):
    """Noise-free 1100 readback at `times` (samples), bit j centred at j * period.

    With tone_only set only its fundamental is kept, as the interpolator
    leaves it near the top rate, where the third harmonic lies above the
    ADC Nyquist frequency.
    """
    def wave(at):
        cells = np.arange(int(np.min(at) / period) - 64, int(np.max(at) / period) + 64)
        nrz = np.where((cells // 2) % 2 == 0, 1.0, -1.0)
        steps = (nrz - np.roll(nrz, 1)) / 2.0
        edges = (cells - 0.5) * period
        keep = steps != 0
        t = np.asarray(at)[:, None] - edges[keep][None, :]
        return amplitude * np.sum(steps[keep][None, :]
                                  * channel.lorentzian(t, pw50_bits * period), axis=1)
    if not tone_only:
        return wave(times)
    grid = (256 + np.arange(256) / 64.0) * period
    rotation = np.exp(0.5j * np.pi * grid / period)
    fundamental = 2.0 * np.mean(wave(grid) * rotation)
    return np.real(fundamental * np.exp(-0.5j * np.pi * np.asarray(times) / period))


@check
def fit_phis_on_a_line():
    # Drift of up to 0.002 T a T-sample and a starting phase of 0.3 T
    for period, share_bound in ((2.0, 0.006), (3.84 / 3.6, 0.002)):
        phase = 0.3
        for slope in (0.0, 0.002, -0.002):
            zero = np.zeros(16 * timing_fit.WINDOW)
            samples = preamble_wave((np.arange(len(zero)) * (1 + slope) + phase) * period,
                                    period, tone_only=period < 1.5)
            phis = timing_fit.window_phis(samples, zero, 0.0, step=period)
            assert not np.any(np.isnan(phis))
            centre = np.arange(16) * timing_fit.WINDOW + 7.5
            expected = phase + slope * centre
            assert np.max(np.abs(phis - expected)) < share_bound, (period, slope, phis - expected)
            value, per_window = timing_fit.line(phis)
            assert abs(value - expected[0]) < share_bound
            assert abs(per_window / timing_fit.WINDOW - slope) < 5e-5, per_window
            assert np.allclose(timing_fit.sums_line(phis), (value, per_window))


@check
def fit_phis_split_windows():
    # Corrections landing inside windows, one of them a skip: phi(j) as without them
    period = 2.0
    count = 8 * timing_fit.WINDOW
    zero = np.zeros(count)
    base = timing_fit.window_phis(preamble_wave((np.arange(count) + 0.3) * period, period),
                                  zero, 0.0, step=period)
    corrections = np.zeros(count)
    corrections[45:] = 0.35
    corrections[77:] = 0.2
    skips = np.zeros(count, dtype=np.int64)
    times = (np.arange(count) + 0.3 - corrections) * period
    samples = preamble_wave(times, period)
    phis = timing_fit.window_phis(samples, corrections, 0.0, step=period)
    # The harmonic bias of a split window's two phases is corrected as one
    assert np.max(np.abs(phis - base)) < 0.015, phis - base
    # The same with the second correction a skip: one T-instant later, tone index advanced
    skips[77:] = 1
    times = (np.arange(count) + 0.3 - corrections + skips) * period
    phis = timing_fit.window_phis(preamble_wave(times, period), corrections, 0.0, step=period,
                                  skips=skips)
    # The window holding the skip misses one tone index, so its sums keep part of the image
    clean = np.arange(len(phis)) != 4
    assert np.max(np.abs(phis - base)[clean]) < 0.015, phis - base
    assert abs(phis[4] - base[4]) < 0.1, phis - base


@check
def fit_goal_and_weak_tone():
    period = 2.0
    count = 4 * timing_fit.WINDOW
    zero = np.zeros(count)
    samples = preamble_wave((np.arange(count) + 0.2) * period, period)
    phis = timing_fit.window_phis(samples, zero, 0.5, step=period)
    assert np.max(np.abs(timing_fit.wrap(phis - (0.2 - 0.5)))) < 0.01, phis
    rng = np.random.default_rng(5)
    noise = rng.normal(0.0, 6.0, count)
    assert np.all(np.isnan(timing_fit.window_phis(noise, zero, 0.0, step=period)))
    assert timing_fit.line([0.1, np.nan, 0.2]) is None


@check
def fit_gate_instants():
    # Noise-free channel at both rate ends and +-0.2 %, starting phase over a T
    for rate in (1.92, 3.6):
        step = round(3.84 / rate * (1 << 28)) / float(1 << 28)
        for offset in (-0.002, 0.002):
            period = step / (1.0 + offset)
            for phase in np.linspace(0.0, 1.0, 8, endpoint=False):
                start = 800.0
                true = start + (phase + np.arange(-4, 3000)) * period
                true = true[true >= start - 2 * period]
                end = start + 2000 * period
                result = timing_fit.gate_instants(start, end, step, true)
                assert len(result.corrections) == 13
                for c in result.corrections:
                    assert 8.0 * c.cycle <= result.times[c.sample] < 8.0 * c.cycle + 8.0
                    # Only a move that lands on the windows skips
                    assert c.lands or not c.skipped, (rate, offset, phase)
                inside = np.count_nonzero((true >= start) & (true < end))
                first = int(np.argmax(true >= start))
                assert len(result.times) == inside - result.shift + first
                assert abs(result.shift - first) <= 2, (rate, offset, phase)
                # A window split by a skip is added back whole, and the step
                # follows a correction by three cycles, so the phase settles
                # with the slope, by the last window within 0.005 T
                settled = result.times[result.fit_end - 16:result.fit_end]
                error = timing_fit.true_error(settled, true)
                assert np.max(np.abs(error)) < 0.005, (rate, offset, phase, error)
                slope = result.corrections[-1].slope
                assert abs(slope - offset / (1 + offset)) < 2e-5, (rate, offset, phase)


@check
def fit_late_move_keeps_the_clamp():
    # With three windows the only move lands after them, so a move before
    # the block start clamps its first T-instant and skips none
    clamped = 0
    for offset in (-0.002, 0.002):
        step = round(2.0 * (1 << 28)) / float(1 << 28)
        period = step / (1.0 + offset)
        for phase in np.linspace(0.0, 1.0, 16, endpoint=False):
            start = 800.0
            true = start + (phase + np.arange(-4, 3000)) * period
            true = true[true >= start - 2 * period]
            end = start + 2000 * period
            result = timing_fit.gate_instants(start, end, step, true, fit_len=48)
            assert len(result.corrections) == 1
            move = result.corrections[0]
            assert not move.lands and not move.skipped, (offset, phase)
            clamped += move.clamped
            inside = np.count_nonzero((true >= start) & (true < end))
            first = int(np.argmax(true >= start))
            assert len(result.times) == inside - result.shift + first
    assert clamped > 0


@check
def fit_erased_and_short():
    step = 3.84 / 3.6
    start = 800.0
    true = start + (0.4 + np.arange(0, 3000)) * step
    end = start + 2000 * step
    erased = timing_fit.gate_instants(start, end, step, true, weak=range(16))
    assert not erased.corrections
    assert np.allclose(erased.times, start + np.arange(len(erased.times)) * step)
    # Two usable windows are not enough
    two = timing_fit.gate_instants(start, end, step, true, weak=range(2, 16))
    assert not two.corrections
    # A gate ending inside the fit keeps the corrections it reached
    short = timing_fit.gate_instants(start, start + 150 * step, step, true)
    assert 0 < len(short.corrections) < 13
    assert short.times[-1] < start + 150 * step


def main():
    failed = 0
    for function in CHECKS:
        try:
            function()
            print(f"PASS {function.__name__}")
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc()
    print(f"{len(CHECKS) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
