# ---------------------------------------------------------------------------
# cases_average.py  Top-level tests of the average command
# ---------------------------------------------------------------------------

import os

import numpy as np

import averager
import channel
import checker
import script as scr
from bench import CUSTOM_TARGET, Bench, DRAIN_CYCLES, RECORD_TIMEOUT
from cases import check, expect_abort, finish, test, test_table, user_pattern, window_words

AVERAGER_CLIENT = 3
AVERAGE_BASE = 0x20_0000_0000
AVERAGE_SIZE = 0x10000
FLAG_NO_PEAK = 1 << 3
FLAGS_MASK = 0xF0F
WORD_ADDRESS = 56
WORD_LENGTH = 58
WORD_PEAK = 59
WORD_TIME = 60
WORD_PW50 = 61
WORD_PERIODS = 62
WORD_GATES = 63
TIME_TOLERANCE = 16

# A mark that ends in twelve zeros. Media written with zeros after it and a
# pulse that ends read back as exactly zero from the first data T-sample on,
# so each gate's data area holds nothing but its DC level.
EXACT_MARK = 0x1ACF_F000
PULSE_REACH = 3.0
WINDOW_REACH = 6


# ---------------------------------------------------------------------------
# Host side
# ---------------------------------------------------------------------------
def average_words(pattern, target, periods, phases, offset=0, length=0, adapt=False):
    word1 = checker.PATTERN_CODE[pattern] | (checker.TARGET_CODE[target] << 4) | \
        (int(adapt) << 8)
    return [word1, periods | (phases << 16), 0, offset, length]


def open_window(script, base=AVERAGE_BASE, size=AVERAGE_SIZE):
    for address, value in window_words(AVERAGER_CLIENT, base, size):
        script.wr(address, value)


def push_average(bench, pattern, periods, phases, cookie, target="epr4", offset=0, length=0,
                 commit=None, resp=scr.OKAY):
    if commit is None:
        commit = bench.pending_commit
    if resp == scr.OKAY:
        bench.pending_commit = False
    words = scr.descriptor("average", average_words(pattern, target, periods, phases, offset,
                                                    length),
                           commit=commit, cookie=cookie)
    bench.script.push(words, resp)


def record_address(bench, number, word):
    return scr.RING_BASE + (number % bench.script.ring_slots) * scr.RECORD_BYTES + 4 * word


def word_range(bench, build_dir, number, word, low, high):
    """One record word between low and high, both of one sign."""
    name = f"record{number}_word{word}.hex"
    scr.write_image(build_dir, name, [low], [high])
    bench.script.memrange(record_address(bench, number, word), 1, name)


def expect_average(bench, build_dir, model, cookie, status, offset=0, result=None,
                   gates=None):
    """Record of an average: head, zero counters, region and result words.

    result is the model's Result for a DONE average, compared within the
    interface's tolerance of 2^-12 T and 2^-16 of the peak.
    """
    s = bench.script
    number = s.next_record()
    flags = FLAG_NO_PEAK if result is not None and result.no_peak else 0
    s.expect_head(number, "average", status, cookie, flags, FLAGS_MASK)
    s.expect_zero_counters(number)
    if status != "DONE":
        return number
    _, size = averager.output_layout(model.phases, model.period)
    address = AVERAGE_BASE + offset
    s.rec(number, WORD_ADDRESS, address & scr.WORD_MASK)
    s.rec(number, WORD_ADDRESS + 1, address >> 32, 0xFF)
    s.rec(number, WORD_LENGTH, size)
    s.rec(number, WORD_PERIODS, model.periods)
    if gates is None:
        s.rec(number, WORD_GATES, len(model.gates))
    else:
        word_range(bench, build_dir, number, WORD_GATES, *gates)
    if result is None:
        return number
    peak, time, width = result.words()
    if result.no_peak:
        for word in (WORD_PEAK, WORD_TIME, WORD_PW50):
            s.rec(number, word, 0)
        return number
    slack = abs(peak) // (1 << 16) + 1
    word_range(bench, build_dir, number, WORD_PEAK, peak - slack, peak + slack)
    word_range(bench, build_dir, number, WORD_TIME, time - TIME_TOLERANCE,
               time + TIME_TOLERANCE)
    if result.crossed:
        word_range(bench, build_dir, number, WORD_PW50, width - TIME_TOLERANCE,
                   width + TIME_TOLERANCE)
    return number


def expect_memory(bench, build_dir, model, offset=0, tag="average"):
    """Every average and transition response word, bit-exact."""
    response, size = averager.output_layout(model.phases, model.period)
    base = AVERAGE_BASE + offset
    averages = model.average_words()
    scr.write_image(build_dir, f"{tag}_sums.hex", averages)
    bench.script.mem(base, len(averages), f"{tag}_sums.hex")
    words = model.response_words()
    scr.write_image(build_dir, f"{tag}_response.hex", words)
    bench.script.mem(base + response, len(words), f"{tag}_response.hex")
    bench.script.nowrite(base + size, AVERAGE_SIZE - offset - size)


def dump_output(bench, build_dir, model, number, offset=0):
    """Output and record into the run folder for check_output."""
    _, size = averager.output_layout(model.phases, model.period)
    bench.script.dump_memory(AVERAGE_BASE + offset, size // 4, "average.dump")
    bench.script.dump_memory(record_address(bench, number, 0), scr.RECORD_BYTES // 4,
                             "record.dump")
    with open(os.path.join(build_dir, "average.txt"), "w") as handle:
        handle.write(f"{model.pattern} {model.phases} {model.period} {model.step}\n")
        handle.write(" ".join(str(int(v)) for v in model.signs) + "\n")
    open(os.path.join(build_dir, "check"), "w").close()


def signed_word(value):
    return value - (1 << 32) if value >> 31 else value


def check_output(gen_dir, run_dir):
    """The instance's correlation and results recomputed from its own averages.

    The transition response must follow bit-exactly from the averages in
    memory, and the result words must match the floating-point calculation
    on that response within 2^-12 T and 2^-16 of the peak.
    """
    with open(os.path.join(gen_dir, "average.txt")) as handle:
        _, phases, period, step = handle.readline().split()
        signs = np.array([int(v) for v in handle.readline().split()], dtype=np.int64)
    phases, period, step = int(phases), int(period), int(step)
    dumps = [os.path.join(run_dir, name) for name in ("average.dump", "record.dump")]
    missing = [path for path in dumps if not os.path.exists(path)]
    if missing:
        return [f"no dump {path}" for path in missing]
    words, record = (scr.read_image(path) for path in dumps)
    response_at, _ = averager.output_layout(phases, period)
    sums = words[:phases * period]
    seen = words[response_at // 4:response_at // 4 + averager.LAGS * phases]
    if None in sums or None in seen or None in record[WORD_PEAK:WORD_PW50 + 1]:
        return ["the output or the record is not written whole"]
    matrix = np.empty((phases, period), dtype=object)
    matrix[:] = [[signed_word(v) for v in sums[j * period:(j + 1) * period]]
                 for j in range(phases)]
    errors = []
    expected = [averager.saturate_word(v)
                for v in averager.transition_response(matrix, signs, step=step)]
    differ = [n for n, (a, b) in enumerate(zip(expected, seen)) if signed_word(b) != a]
    if differ:
        n = differ[0]
        errors.append(f"{len(differ)} response words differ from the averages' correlation, "
                      f"the first h[{n}] = {signed_word(seen[n])}, expected {expected[n]}")
    result = averager.peak_and_width([signed_word(v) for v in seen], phases)
    peak, time, width = (signed_word(v) for v in record[WORD_PEAK:WORD_PW50 + 1])
    flags = record[1]
    print(f"check: record peak {peak} time {time / averager.FRACTION:.5f} T "
          f"PW50 {width / averager.FRACTION:.5f} T, model on the same response "
          f"{result.peak:.1f} {result.time:.5f} T {result.pw50:.5f} T")
    if result.no_peak:
        if (peak, time, width) != (0, 0, 0) or not flags & FLAG_NO_PEAK:
            errors.append("no peak: results must be zero with FLAGS bit 3 set")
        return errors
    if abs(peak - result.peak) > abs(result.peak) / (1 << 16) + 1:
        errors.append(f"peak {peak}, model {result.peak:.1f}")
    checked = [("peak time", time, result.time)]
    if result.crossed:
        checked.append(("PW50", width, result.pw50))
    for name, value, model_value in checked:
        if abs(value - model_value * averager.FRACTION) > TIME_TOLERANCE:
            errors.append(f"{name} {value / averager.FRACTION:.5f} T, model "
                          f"{model_value:.5f} T")
    return errors


# ---------------------------------------------------------------------------
# Media with a DC level per gate
# ---------------------------------------------------------------------------
def exact_bench(rate=1.92, pw50=2.0, freq_offset=0.0, user=None, seed=21, **setup_args):
    """Noise-free media whose data areas read back as a DC level per gate."""
    setup = checker.Setup(custom_target=CUSTOM_TARGET, sync_mark=EXACT_MARK,
                          user_len=len(user) if user is not None else 4096, **setup_args)
    bench = Bench(rate=rate, pw50=pw50, amplitude=60.0, noise_rms=0.0, seed=seed, user=user,
                  setup=setup, freq_offset=freq_offset)
    bench.config.pulse_reach = PULSE_REACH
    return bench


def exact_registers(bench, phase_offset=0):
    """Gain 1.0, offset and gain loops off, and taps that take the gain instead."""
    cal = bench.calibration("epr4")
    codes = [int(np.clip(round(code * cal.fe_gain / 256), -512, 511)) for code in cal.taps]
    values = {"FE_GAIN": 256, "FE_AGC": 0x00C80800, "FE_DC": 0x00000C00,
              "TR_OFFSET": phase_offset & 0xFFFF}
    values.update({f"EQ_TAP{i}": code & 0x3FF for i, code in enumerate(codes)})
    return values


def level_gate(bench, pattern, data_bits, level, gap_cycles=400, sync=True):
    """A gate of data_bits data bits read back as `level` ADC steps after the mark."""
    period = bench.config.bit_period
    samples = 256 + 32 + data_bits
    info = bench.gate(pattern, samples=samples, gap_cycles=gap_cycles,
                      sync=EXACT_MARK if sync else False, data_level=0, dc_level=level)
    reach = PULSE_REACH * bench.config.pw50 * bench.config.nominal_period
    last_transition = bench.track.bit_times()[info.data_bit - 12] - 0.5 * period
    first_sample = bench.sample_times(info)[info.data_bit + bench.delay("epr4")] - 0.5 * period
    if last_transition + reach + WINDOW_REACH > first_sample:
        raise RuntimeError("the mark's last pulse reaches the first data T-sample")
    info.level = level
    return info


def level_samples(info, count):
    value = 4 * info.level

    def samples(_quarter):
        return np.full(count, value, dtype=np.int64)
    return samples


def average_gates(bench, infos, samples_of):
    gates = []
    for info in infos:
        detected = bench.detected(info)
        sync = checker.find_sync(detected, bench.setup)
        gates.append(averager.AvgGate(sync_index=sync,
                                      cycles=averager.production_cycles(bench, info),
                                      samples=samples_of(info, len(detected))))
    return gates


def run_model(bench, pattern, phases, periods, infos, samples_of, exact=True,
              switches=(averager.SWITCH_MIN, averager.SWITCH_MAX), user=None):
    """The model over the gates, once per quarter switch latency; all must agree."""
    models = []
    for switch in switches:
        model = averager.Average(bench.setup, pattern, phases, periods, user=user,
                                 switch=switch, exact=exact,
                                 step=bench.channel_registers()["TR_STEP"])
        for gate in average_gates(bench, infos, samples_of):
            if model.status is not None:
                break
            model.gate(gate)
        models.append(model)
    if exact:
        first = models[0]
        for other in models[1:]:
            if (other.status != first.status or len(other.gates) != len(first.gates)
                    or other.average_words() != first.average_words()):
                raise RuntimeError("the result depends on the quarter switch latency")
    return models[0]


def start_exact(bench, phase_offset=0, slots=64):
    bench.start(slots=slots, extra=exact_registers(bench, phase_offset))
    open_window(bench.script)


# ---------------------------------------------------------------------------
# Exact averages
# ---------------------------------------------------------------------------
def levels_for(count, seed):
    rng = np.random.default_rng(seed)
    values = rng.permutation(np.arange(-10, 11))
    values = values[values != 0]
    return [int(values[k % len(values)]) for k in range(count)]


@test
def average_exact(build_dir):
    """PRBS7, two periods, four phases over short gates, every word bit-exact."""
    lengths = [150, 137, 171, 149, 160, 143, 155, 168, 140, 152, 158, 145, 166, 150]
    plan = plan_gates(lengths, levels_for(len(lengths), 7))
    return exact_case(build_dir, dict(), "prbs7", 4, 2, plan, cookie=0x4A0)


# ---------------------------------------------------------------------------
# PW50 against the model's own calculation on the same readback
# ---------------------------------------------------------------------------
def noise_for_readback_snr(bench, infos, snr_db):
    """Noise rms that sets the readback power of the data areas to snr_db above it."""
    track = bench.track
    clean = channel.readback(bench.config, track.bits(), track.bit_times(),
                             track.total_cycles(64) * channel.LANES)
    parts = []
    for info in infos:
        first = int(np.ceil(track.bit_times()[info.data_bit]))
        last = int(np.floor(track.bit_times()[info.data_end_bit - 1]))
        parts.append(clean[first:last])
    power = float(np.mean(np.concatenate(parts) ** 2))
    return float(np.sqrt(power / 10 ** (snr_db / 10)))


def float_samples(bench, wave, phase_offset):
    def samples_of(info, _count):
        return lambda quarter: averager.offset_stream(bench, info, wave, quarter, phase_offset)
    return samples_of


def pw50_case(build_dir, rate, density, phase_offset=0, seed=31, gates=11):
    """PW50/T of PRBS9 averaged over 64 periods at four phases, 30 dB readback SNR.

    The model takes the offset stream at the true T-instants by band-limited
    interpolation of the same ADC samples and runs the interface's peak and
    crossing calculation in floating point. The instance must be within 2 %.
    The media end with the last gate the average can own.
    """
    def build(count):
        bench = Bench(rate=rate, pw50=density, amplitude=70.0, noise_rms=0.0, seed=seed)
        infos = [bench.gate("prbs9", samples=16000) for _ in range(count)]
        bench.config.noise_rms = noise_for_readback_snr(bench, infos, 30.0)
        stimulus, _ = channel.build_stimulus(bench.track)
        bench.stimulus_override = stimulus
        cal = bench.calibration("epr4")
        wave = stimulus.samples.astype(np.float64) * 4.0 * cal.fe_gain / 256.0
        samples_of = float_samples(bench, wave, phase_offset)
        models = [run_model(bench, "prbs9", 4, 64, infos, samples_of, exact=False,
                            switches=(switch,))
                  for switch in (averager.SWITCH_MIN, averager.SWITCH_MAX)]
        if any(m.status != "DONE" for m in models):
            raise RuntimeError(f"model ends {[m.status for m in models]}")
        return bench, infos, models

    bench, infos, models = build(gates)
    bench, infos, models = build(max(len(m.gates) for m in models))
    s = bench.script
    model = models[0]
    result = model.result()
    width = result.pw50
    low = int(np.floor(0.98 * width * averager.FRACTION))
    high = int(np.ceil(1.02 * width * averager.FRACTION))
    owned = sorted(len(m.gates) for m in models)

    s.timeout(infos[-1].fall_cycle + 200000)
    extra = {"FE_AGC": 0x00C80800, "FE_DC": 0x00000C00, "TR_OFFSET": phase_offset & 0xFFFF}
    bench.start(extra=extra)
    open_window(s)
    push_average(bench, "prbs9", 64, 4, cookie=0x4C0)
    s.play()
    s.ring(1, infos[-1].fall_cycle + RECORD_TIMEOUT)
    number = expect_average(bench, build_dir, model, 0x4C0, "DONE", gates=(owned[0], owned[-1]))
    word_range(bench, build_dir, number, WORD_PW50, low, high)
    dump_output(bench, build_dir, model, number)
    s.wait_play()
    true_width = density * (1 + bench.config.freq_offset)
    bench.notes.update(noise=f"{bench.config.noise_rms:.3f}", true_pw50=f"{true_width:.4f}",
                       model_pw50=f"{width:.4f}", model_peak_time=f"{result.time:.4f}",
                       model_peak=f"{result.peak:.1f}", gates_owned=owned)
    return finish(bench, build_dir)


# PW50/T at rate and density
#
# pw50_off_grid moves the peak T/8 off the sub-phase grid.
test_table(pw50_case, {
    "pw50_low_15":   (1.92, 1.5),
    "pw50_low_20":   (1.92, 2.0),
    "pw50_low_25":   (1.92, 2.5),
    "pw50_low_30":   (1.92, 3.0),
    "pw50_high_15":  (3.6,  1.5),
    "pw50_high_20":  (3.6,  2.0),
    "pw50_high_25":  (3.6,  2.5),
    "pw50_high_30":  (3.6,  3.0),
    "pw50_off_grid": (1.92, 1.5, 1 << 13),
})


# ---------------------------------------------------------------------------
# Positions, passes and endings
# ---------------------------------------------------------------------------
def plan_gates(lengths, levels, gap_cycles=400, sync=None):
    sync = sync or [True] * len(lengths)
    return [(n, level, gap_cycles, mark) for n, level, mark in zip(lengths, levels, sync)]


def build_levels(bench_args, pattern, plan, count=None, measure=None):
    """A bench and its level gates, the first `count` of the plan.

    With measure set, a gate of that pattern comes first for a measure that
    commits the setup ahead of the average.
    """
    bench = exact_bench(**bench_args)
    measured = None
    if measure is not None:
        measured = bench.gate(measure, samples=4300, gap_cycles=1500, sync=EXACT_MARK)
    infos = [level_gate(bench, pattern, n, level, gap_cycles=gap, sync=mark)
             for n, level, gap, mark in plan[:count]]
    return bench, infos, measured


def exact_case(build_dir, bench_args, pattern, phases, periods, plan, cookie, status="DONE",
               phase_offset=0, user=None, measure=None):
    """One average over level gates, its record and, when DONE, every word.

    The media end with the gate in which the model's average ends, so no
    gate rises while the instance correlates and the gates owned are exact.
    """
    bench, infos, _ = build_levels(bench_args, pattern, plan, measure=measure)
    model = run_model(bench, pattern, phases, periods, infos, level_samples, user=user)
    if model.status != status:
        raise RuntimeError(f"model ends {model.status}, {status} intended")
    bench, infos, measured = build_levels(bench_args, pattern, plan, len(model.gates), measure)
    model = run_model(bench, pattern, phases, periods, infos, level_samples, user=user)
    s = bench.script
    s.timeout(infos[-1].fall_cycle + 200000)
    start_exact(bench, phase_offset)
    if measured is not None:
        bits = bench.checked_per_gate(measure, "epr4", [measured])[0] // 2
        measure_model = bench.measure_model(measure, "epr4", bits, [measured])
        if measure_model.status != "DONE":
            raise RuntimeError(f"measure ends {measure_model.status}")
        bench.push_measure(measure, "epr4", bits, cookie=cookie - 1, adapt=False)
    push_average(bench, pattern, periods, phases, cookie=cookie)
    s.play()
    s.ring(1 if measured is None else 2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    if measured is not None:
        bench.expect_measure(measure_model, cookie - 1, "DONE")
    if status == "DONE":
        if not (model.counts == periods).all():
            raise RuntimeError("a position was not reached exactly `periods` times")
        expect_average(bench, build_dir, model, cookie, status, result=model.result())
        expect_memory(bench, build_dir, model)
    else:
        expect_average(bench, build_dir, model, cookie, status)
        s.nowrite(AVERAGE_BASE, AVERAGE_SIZE)
    s.wait_play()
    bench.notes.update(status=model.status, gates_owned=len(model.gates),
                       added=[g.added for g in model.gates],
                       passes=[g.passes for g in model.gates])
    return finish(bench, build_dir)


@test
def average_prbs11(build_dir):
    """PRBS11 on 4,096-bit gates 64 cycles apart at 3.6 Gb/s, two phases of two periods.

    Each pass resumes in the next gate, and every position is summed exactly
    twice per phase.
    """
    plan = plan_gates([4096 - 288] * 8, levels_for(8, 11), gap_cycles=64)
    return exact_case(build_dir, dict(rate=3.6, pw50=2.0, seed=22), "prbs11", 2, 2, plan,
                      cookie=0x4B0)


@test
def average_slow_offset(build_dir):
    """Four phases at 1.92 Gb/s with the media 0.2 % slow and phase_offset -0.3 T."""
    lengths = [300, 283, 317, 296, 305, 290, 311, 288, 299, 308, 286, 302]
    plan = plan_gates(lengths, levels_for(len(lengths), 12))
    return exact_case(build_dir, dict(rate=1.92, freq_offset=-0.002, seed=23), "prbs7", 4, 2,
                      plan, cookie=0x4B1, phase_offset=-19661)


@test
def average_user_split(build_dir):
    """A user pattern of 135 bits, 7 past a multiple of 16, two phases, three periods.

    A measure of the user pattern commits USER_LEN first, so the average is
    validated against the committed length.
    """
    user = user_pattern(135, seed=51)
    lengths = [200, 195, 220, 187, 233, 201, 196, 218, 190, 225, 199, 204]
    plan = plan_gates(lengths, levels_for(len(lengths), 13))
    return exact_case(build_dir, dict(user=user, seed=24), "user", 2, 3, plan, cookie=0x4B2,
                      user=user, measure="user")


@test
def average_gate_drop(build_dir):
    """Gates that end mid-block and mid-pass, 21 to 200 data bits, PRBS7 at two phases.

    A pass resumes only where a gate reaches the position due, so gates
    without progress are frequent here and that ending is off.
    """
    rng = np.random.default_rng(26)
    lengths = [int(n) for n in rng.integers(21, 200, 40)]
    plan = plan_gates(lengths, levels_for(len(lengths), 14))
    return exact_case(build_dir, dict(seed=25, no_progress=0), "prbs7", 2, 2, plan,
                      cookie=0x4B3)


@test
def average_sync_fail(build_dir):
    """Gates without a mark end an average with SYNC_FAIL, and nothing is written."""
    plan = plan_gates([150] * 5, [5, -3, 7, -6, 4], sync=[True, False, False, False, True])
    return exact_case(build_dir, dict(seed=27, sync_fail=3, no_progress=8), "prbs7", 4, 2,
                      plan, cookie=0x4B4, status="SYNC_FAIL")


@test
def average_no_progress(build_dir):
    """Gates whose data end before the due position end an average with NO_PROGRESS."""
    plan = plan_gates([150, 15, 18, 12, 150], [5, -3, 7, -6, 4])
    return exact_case(build_dir, dict(seed=28, sync_fail=8, no_progress=3), "prbs7", 4, 2,
                      plan, cookie=0x4B5, status="NO_PROGRESS")


# ---------------------------------------------------------------------------
# Averages of a real readback within the timing error
# ---------------------------------------------------------------------------
PHASE_ERROR = 0.05
SAMPLE_SLACK = 6


def float_case(build_dir, rate, freq_offset, phase_offset, periods, lengths, cookie, seed):
    """Averages of a noise-free Lorentzian readback against the model's.

    Each word must lie between the model's averages with the offset stream
    moved PHASE_ERROR T early and late, widened by SAMPLE_SLACK per sample
    for rounding and interpolation. A sample taken at another pass's quarter
    is T/4 away and falls outside wherever the readback has slope.
    """
    def build(count):
        bench = Bench(rate=rate, pw50=2.0, amplitude=60.0, noise_rms=0.0, seed=seed,
                      freq_offset=freq_offset)
        infos = [bench.gate("prbs7", samples=256 + 32 + n, gap_cycles=400)
                 for n in lengths[:count]]
        stimulus, _ = channel.build_stimulus(bench.track)
        bench.stimulus_override = stimulus
        cal = bench.calibration("epr4")
        wave = stimulus.samples.astype(np.float64) * 4.0 * cal.fe_gain / 256.0
        step = int(round(PHASE_ERROR * 65536))
        models = [run_model(bench, "prbs7", 4, periods, infos,
                            float_samples(bench, wave, phase_offset + shift), exact=False,
                            switches=(switch,))
                  for shift in (-step, 0, step)
                  for switch in (averager.SWITCH_MIN, averager.SWITCH_MAX)]
        if any(m.status != "DONE" for m in models):
            raise RuntimeError(f"model ends {[m.status for m in models]}")
        return bench, infos, models

    bench, infos, models = build(len(lengths))
    bench, infos, models = build(max(len(m.gates) for m in models))
    s = bench.script
    sums = np.array([m.sums.reshape(-1).astype(np.float64) for m in models])
    slack = SAMPLE_SLACK * periods
    low = np.floor(sums.min(axis=0)) - slack
    high = np.ceil(sums.max(axis=0)) + slack
    owned = sorted({len(m.gates) for m in models})

    s.timeout(infos[-1].fall_cycle + 200000)
    extra = {"FE_AGC": 0x00C80800, "FE_DC": 0x00000C00, "TR_OFFSET": phase_offset & 0xFFFF}
    bench.start(extra=extra)
    open_window(s)
    push_average(bench, "prbs7", periods, 4, cookie=cookie)
    s.play()
    s.ring(1, infos[-1].fall_cycle + RECORD_TIMEOUT)
    model = models[2]
    number = expect_average(bench, build_dir, model, cookie, "DONE", gates=(owned[0], owned[-1]))
    scr.write_image(build_dir, "average_bounds.hex", low, high)
    s.memrange(AVERAGE_BASE, len(low), "average_bounds.hex")
    dump_output(bench, build_dir, model, number)
    s.wait_play()
    bench.notes.update(gates_owned=owned, widest=int(np.max(high - low)),
                       passes=[g.passes for g in model.gates])
    return finish(bench, build_dir)


@test
def average_no_stale(build_dir):
    """Passes that change quarter mid-gate take no sample at the previous pass's offset."""
    return float_case(build_dir, 1.92, 0.0, 0, 1, [6000, 6000], cookie=0x4D0, seed=41)


@test
def average_offset_slow(build_dir):
    """Averages at 1.92 Gb/s, media 0.2 % slow, phase_offset -0.3 T, against the model."""
    return float_case(build_dir, 1.92, -0.002, -19661, 2, [2500] * 6, cookie=0x4D1, seed=42)


# ---------------------------------------------------------------------------
# Aborts, descriptor errors and queueing
# ---------------------------------------------------------------------------
@test
def average_abort(build_dir):
    """Abort in mid-pass, then in mid-calculation, then an average that completes.

    The first abort lands in a gate's data with a pass open, and the
    aborted average writes nothing. The second lands 64 cycles after the
    averager has taken its last sample, while it correlates 4 x 511 positions
    over 65 lags. The third average starts from clear accumulators.
    """
    def build(count):
        bench = exact_bench(seed=29)
        first = [level_gate(bench, "prbs9", 700, level, gap_cycles=1500) for level in (3, -5)]
        second = [level_gate(bench, "prbs9", 600, level) for level in levels_for(5, 15)]
        spacer = level_gate(bench, "prbs9", 100, 1, gap_cycles=3000)
        third = [level_gate(bench, "prbs7", 300, level) for level in levels_for(6, 16)[:count]]
        final = run_model(bench, "prbs7", 4, 1, third, level_samples)
        return bench, first, second, spacer, third, final

    bench, first, second, spacer, third, final = build(None)
    bench, first, second, spacer, third, final = build(len(final.gates))
    s = bench.script
    calc = run_model(bench, "prbs9", 4, 1, second, level_samples)
    if calc.status != "DONE" or final.status != "DONE":
        raise RuntimeError(f"averages end {calc.status} and {final.status}")
    last_gate = calc.gates[-1]
    end_cycle = int(last_gate.cycles[last_gate.end])
    abort_line = end_cycle + averager.SWITCH_MAX + 64

    s.timeout(third[-1].fall_cycle + 200000)
    start_exact(bench)
    s.comment("abort with a pass open")
    push_average(bench, "prbs9", 4, 4, cookie=0x4E0)
    s.play()
    s.wait_line(first[1].rise_cycle + 150)
    bench.push_abort(0x4E1)
    s.ring(2, RECORD_TIMEOUT)
    empty = averager.Average(bench.setup, "prbs9", 4, 4)
    expect_average(bench, build_dir, empty, 0x4E0, "ABORTED")
    expect_abort(bench, 0x4E1)
    s.nowrite(AVERAGE_BASE, AVERAGE_SIZE)

    s.comment("abort while the averager correlates")
    s.wait_line(first[1].fall_cycle + DRAIN_CYCLES)
    push_average(bench, "prbs9", 1, 4, cookie=0x4E2)
    s.wait_line(abort_line)
    bench.push_abort(0x4E3)
    s.ring(4, RECORD_TIMEOUT)
    expect_average(bench, build_dir, calc, 0x4E2, "ABORTED")
    expect_abort(bench, 0x4E3)

    s.comment("a new average after both aborts")
    s.wait_line(spacer.fall_cycle + DRAIN_CYCLES)
    push_average(bench, "prbs7", 1, 4, cookie=0x4E4, offset=0x8000)
    s.ring(5, third[-1].fall_cycle + RECORD_TIMEOUT)
    expect_average(bench, build_dir, final, 0x4E4, "DONE", offset=0x8000,
                   result=final.result())
    expect_memory(bench, build_dir, final, offset=0x8000, tag="third")
    s.wait_play()
    bench.notes.update(abort_line=abort_line, last_sample_cycle=end_cycle)
    return finish(bench, build_dir)


@test
def average_desc_errors(build_dir):
    """Average descriptors refused for period, count and region, and one valid then aborted."""
    bench = Bench()
    s = bench.script
    s.timeout(300000)
    bench.start(slots=32)
    open_window(s, size=0x4000)
    cases_list = [
        ("PRBS23", "prbs23", 1, 4, 0, 0, 5),
        ("PRBS31", "prbs31", 1, 4, 0, 0, 5),
        ("user pattern of USER_LEN 4096", "user", 1, 4, 0, 0, 5),
        ("periods 0", "prbs7", 0, 4, 0, 0, 6),
        ("phases 0", "prbs7", 1, 0, 0, 0, 6),
        ("phases 5", "prbs11", 1, 5, 0, 0, 6),
        ("region shorter than the output", "prbs7", 1, 4, 0, 0x300, 7),
        ("output past the window end", "prbs11", 1, 4, 0x2000, 0, 7),
        ("region offset not a multiple of 256", "prbs7", 1, 4, 0x180, 0, 7),
    ]
    for k, (name, pattern, periods, phases, offset, length, cause) in enumerate(cases_list):
        s.comment(name)
        push_average(bench, pattern, periods, phases, cookie=0x4F0 + k, offset=offset,
                     length=length, commit=False)
    s.ring(len(cases_list), RECORD_TIMEOUT)
    for k, entry in enumerate(cases_list):
        bench.expect_plain("average", "DESC_ERROR", 0x4F0 + k, entry[-1])

    s.comment("a region of exactly the output size is accepted")
    _, size = averager.output_layout(4, 127)
    push_average(bench, "prbs7", 1, 4, cookie=0x4FE, offset=0x3000, length=size, commit=False)
    s.idle(100)
    s.rd("STATUS", 1, 1)
    bench.push_abort(0x4FF)
    s.ring(len(cases_list) + 2, RECORD_TIMEOUT)
    bench.expect_plain("average", "ABORTED", 0x4FE)
    expect_abort(bench, 0x4FF)
    s.nowrite(AVERAGE_BASE, 0x4000)
    return finish(bench, build_dir)


@test
def average_after_measure(build_dir):
    """An average queued behind a measure owns the first gate after the measure's record."""
    def build(count):
        bench = exact_bench(seed=30)
        measured = bench.gate("prbs9", samples=4300, gap_cycles=1500, sync=EXACT_MARK)
        infos = [level_gate(bench, "prbs7", 300, level) for level in levels_for(6, 17)[:count]]
        return bench, measured, infos, run_model(bench, "prbs7", 4, 1, infos, level_samples)

    bench, measured, infos, model = build(None)
    bench, measured, infos, model = build(len(model.gates))
    s = bench.script
    bits = bench.checked_per_gate("prbs9", "epr4", [measured])[0] // 2
    measure = bench.measure_model("prbs9", "epr4", bits, [measured])
    if measure.status != "DONE" or model.status != "DONE":
        raise RuntimeError(f"models end {measure.status} and {model.status}")

    s.timeout(infos[-1].fall_cycle + 200000)
    start_exact(bench)
    bench.push_measure("prbs9", "epr4", bits, cookie=0x4A8, adapt=False)
    push_average(bench, "prbs7", 1, 4, cookie=0x4A9)
    s.play()
    s.ring(2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(measure, 0x4A8, "DONE")
    expect_average(bench, build_dir, model, 0x4A9, "DONE", result=model.result())
    expect_memory(bench, build_dir, model)
    s.wait_play()
    bench.notes.update(measure_bits=bits, gates_owned=len(model.gates))
    return finish(bench, build_dir)


# Tests whose output is recomputed after the run
for _name in ("pw50_low_15", "pw50_low_20", "pw50_low_25", "pw50_low_30", "pw50_high_15",
              "pw50_high_20", "pw50_high_25", "pw50_high_30", "pw50_off_grid",
              "average_no_stale", "average_offset_slow"):
    check(_name)(check_output)
