# ---------------------------------------------------------------------------
# cases_close.py  Top-level tests of close gates with different setups
# ---------------------------------------------------------------------------

import os

import numpy as np

import channel
import checker
import data
import npml
import script as scr
from bench import Bench, RECORD_TIMEOUT
from cases import check, finish, test_table
from cases_ctx import ending_bits
from cases_data import HISTO_BASE, windows
from cases_np_modes import (ML, NP, Detector, acquiring_error, box_corners, check_np, model_error,
                            model_y)

PATTERN_ONE = "prbs7"
PATTERN_SHORT = "prbs15"
PATTERN_TWO = "prbs9"
OPENING_SAMPLES = 4600
WHOLE_SAMPLES = 4300
GAP_CYCLES = 64
OPENING_FLIPS = (500, 800, 1100, 1700, 2300)
WHOLE_FLIPS = (600,)

# M1 ends this many cycles before the short gate rises, so that the short
# gate belongs to no command, and M2 is pushed PUSH_DELAY cycles after it
# rises, so that M2 starts at the whole gate
END_MARGIN = 40
PUSH_DELAY = 4

# Cycles from a block's entry into the filter to its LMS step in the taps.
# M2 counts only bits that reach the ADC within this many cycles of the
# gate's rise, less LOOP_MARGIN for the detector's look-ahead, so that each
# of them is filtered with the loaded taps, and a step that reaches those
# taps came from another gate.
LOOP_CYCLES = 273
LOOP_MARGIN = 48

# Equalizer step of each measure and the tap that LMS holds
MU_SHIFT_ONE = 13
MU_SHIFT_TWO = 9
MAIN_TAP = 4

# A record's MSE may exceed the model's by this factor. The model filters
# T-samples taken at the true T-instants with fixed taps, so the residual
# phase of the timing unit and the adaptation of M1 raise the instance's.
MSE_FACTOR = 2.0

# Histogram of M1's gate errors, bins of one LSB around zero. Samples
# beyond FAR_ERROR come from flipped bits and from the timing acquisition,
# and the instance may place up to FAR_SLACK more of them than the model
# because its acquisition differs from the model's.
HISTO_SHIFT = 0
HISTO_OFFSET = 128
FAR_ERROR = 96
FAR_SLACK = 100

# Predictor taps of the NP tests, in units of 1/128, and blocks past a
# measure's last bit whose steps may be in the taps of its record
END_BLOCKS = 4

# Predictor step of the NP tests. With larger steps the instance's taps
# leave the model's range in the first blocks of a PR4 gate at 1.92 Gb/s
# even when no gate is near, because the model's acquisition moves p2 less.
NP_SHIFT = 8
NP_TAPS_ONE = (40, 0)
NP_TAPS_TWO = (-24, 16)


# ---------------------------------------------------------------------------
# Model helpers
# ---------------------------------------------------------------------------
def eq_ctrl(mu_shift, main_tap=MAIN_TAP):
    return (main_tap & 0xF) | ((mu_shift & 0x1F) << 8)


def bits_before(bench, info, pattern, setup, last_cycle):
    """Checked bits of a gate whose last one reaches the ADC by last_cycle."""
    probe = checker.Measure(setup, pattern, info.target, 0, user=bench.user)
    result = probe.gate(bench.detected(info))
    positions = np.nonzero(result.checked_mask)[0]
    cycles = bench.track.bit_times()[info.data_bit + positions] // channel.LANES
    bits = int(np.searchsorted(cycles, last_cycle, side="right"))
    if bits <= 0 or bits >= len(positions):
        raise RuntimeError(f"no checked bit of the gate reaches the ADC by cycle {last_cycle}")
    return bits


def model_mse(bench, stimulus, info, gate, bits):
    """Sum of e(k)^2 over the first `bits` checked bits of a gate, with fixed taps.

    y comes from the calibrated gain and taps of the gate's target, and
    yhat from the checker's reference bits, so a flipped bit adds its
    whole response.
    """
    e = model_error(bench, info, model_y(bench, stimulus, info), gate)
    checked = np.nonzero(gate.checked)[0][:bits]
    return int(np.sum(e[checked] ** 2))


def mse_range(bench, stimulus, info, gate, bits):
    expected = model_mse(bench, stimulus, info, gate, bits)
    return (1, int(MSE_FACTOR * expected)), expected


def close_gates(bench, short_samples, second_target):
    """A long gate, a short gate and a whole gate, 64 cycles apart."""
    preamble = 64 if short_samples < 300 else 256
    opening = bench.gate(PATTERN_ONE, samples=OPENING_SAMPLES, gap_cycles=GAP_CYCLES,
                         edits=[("flip", p, 1) for p in OPENING_FLIPS])
    short = bench.gate(PATTERN_SHORT, samples=short_samples, preamble=preamble,
                       gap_cycles=GAP_CYCLES)
    whole = bench.gate(PATTERN_TWO, samples=WHOLE_SAMPLES, gap_cycles=1500, target=second_target,
                       edits=[("flip", p, 1) for p in WHOLE_FLIPS])
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    return opening, short, whole, stimulus


def push_after_rise(s, words, line):
    """Descriptor staged now and pushed by its last word at line."""
    for i, word in enumerate(words[:7]):
        s.wr(scr.REG["QUEUE_WORD0"] + 4 * i, word)
    s.wait_line(line)
    s.wr("QUEUE_WORD7", words[7])


def second_setup(bench, target, extra):
    values = bench.channel_registers(target)
    values.update(extra)
    return values


# ---------------------------------------------------------------------------
# Equalizer targets
# ---------------------------------------------------------------------------
def close_targets_case(build_dir, rate, freq_offset, short_samples, second_target):
    """M1 on a long gate, a short gate of no command, then M2 with another target.

    M1 (EPR4, LMS on) commits setup A at the long gate and ends before the
    short gate rises, which therefore loads the taps of setup A and takes
    DEFAULTS. M2 (second_target, LMS on) commits setup B, with the taps
    calibrated for its target and a larger step, at the whole gate that
    rises 64 cycles after the short gate ends. A histogram of the error
    source owns the long gate.

    With a 150 T-sample short gate at 1.92 Gb/s or a 600 T-sample one at
    3.6 Gb/s, the whole gate's first block reaches the equalizer while the
    last blocks of the long gate are still in its error stage. Those blocks must form e with
    EPR4, and their steps must not reach the taps that the whole gate
    loads. M2 counts only bits filtered before its own first step lands,
    so its MSE is that of the loaded taps, and every counter but MSE is
    exact. A step of the long gate landing there raises M2's MSE several
    times over, and an error formed with the other target puts about half
    the long gate's last blocks beyond FAR_ERROR in the histogram.
    """
    bench = Bench(rate=rate, pw50=2.0 if rate < 2.5 else 2.5, freq_offset=freq_offset)
    s = bench.script
    opening, short, whole, stimulus = close_gates(bench, short_samples, second_target)
    setup = bench.setup
    gate_one = data.gate_bits(bench, opening, PATTERN_ONE)
    gate_two = data.gate_bits(bench, whole, PATTERN_TWO)

    bits_one = ending_bits(bench, opening, PATTERN_ONE, setup, short.rise_cycle - END_MARGIN)
    bits_two = bits_before(bench, whole, PATTERN_TWO, setup,
                           whole.rise_cycle + LOOP_CYCLES - LOOP_MARGIN)
    model_one = bench.measure_model(PATTERN_ONE, "epr4", bits_one, [opening, short, whole])
    model_two = bench.measure_model(PATTERN_TWO, second_target, bits_two, [whole])
    for name, model in (("M1", model_one), ("M2", model_two)):
        if model.status != "DONE" or model.counter("GATES") != 1:
            raise RuntimeError(f"{name} ends {model.status} after {model.counter('GATES')} gates")
    mse_one, expected_one = mse_range(bench, stimulus, opening, gate_one, bits_one)
    mse_two, expected_two = mse_range(bench, stimulus, whole, gate_two, bits_two)

    # Error histogram of the long gate, T-samples of the fit included
    errors = acquiring_error(bench, stimulus, opening, gate_one)
    np.savez(os.path.join(build_dir, "close.npz"), errors=errors,
             map=np.array([HISTO_SHIFT, HISTO_OFFSET]))

    s.timeout(whole.fall_cycle + 100000)
    bench.start(extra={"EQ_CTRL": eq_ctrl(MU_SHIFT_ONE)})
    windows(bench)
    s.push(data.histo_descriptor("error", 1, HISTO_SHIFT, HISTO_OFFSET,
                                 length=data.HISTO_BYTES, cookie=0xE10))
    bench.push_measure(PATTERN_ONE, "epr4", bits_one, cookie=0xE11, adapt=True)
    s.play()

    s.comment("M1 has committed setup A, setup B goes to the shadow copy for M2")
    s.wait_line(opening.rise_cycle + 20)
    s.rd("CONTROL", 0)
    s.setup(second_setup(bench, second_target, {"EQ_CTRL": eq_ctrl(MU_SHIFT_TWO)}))
    s.wr("CONTROL", 1)

    s.comment("M1 ends before the short gate rises, M2 is pushed while it is open")
    words = scr.descriptor("measure", scr.measure_words(PATTERN_TWO, second_target, bits_two),
                           commit=True, cookie=0xE12)
    push_after_rise(s, words, short.rise_cycle + PUSH_DELAY)
    s.rd("CONTROL", 1)
    s.ring(1, short.rise_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model_one, 0xE11, "DONE", ranges={"MSE": mse_one})
    s.ring(2, opening.fall_cycle + RECORD_TIMEOUT)
    data.expect_data_record(s, s.next_record(), "histo", "DONE", 0xE10, address=HISTO_BASE,
                            length=data.HISTO_BYTES,
                            results=[(len(errors) - 2, len(errors) + 2), 0, 1, 0, 0])
    s.dump_memory(HISTO_BASE, data.HISTO_BINS, "histo0.dump")

    s.comment("M2 commits setup B at the whole gate")
    s.wait_line(whole.rise_cycle + 20)
    s.rd("CONTROL", 0)
    s.ring(3, whole.fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model_two, 0xE12, "DONE", ranges={"MSE": mse_two})
    s.rd("STATUS", 0, 0xF)
    s.wait_play()
    open(os.path.join(build_dir, "check"), "w").close()

    far = int(np.sum(np.abs(errors) > FAR_ERROR))
    bench.notes.update(
        bits_one=bits_one, bits_two=bits_two,
        rise_after_end=whole.rise_cycle - opening.fall_cycle,
        mse_one=expected_one, mse_two=expected_two,
        errors_one=model_one.counter("ERRORS"), errors_two=model_two.counter("ERRORS"),
        far_errors=far, histo_samples=len(errors))
    return finish(bench, build_dir)


# Short gates of 150 and 600 T-samples at 1.92 and 3.6 Gb/s
#
# The 600 T-sample short gate at 1.92 Gb/s puts the whole gate's rise 278
# cycles after the long gate's end, past the error stage of every block of
# the long gate, so those gates do not overlap in the equalizer. In the
# rows ending in _apart a 3,000 T-sample short gate keeps them far apart
# at 3.6 Gb/s as well.
CLOSE_TARGETS = {
    "close_gates_targets":            (1.92, -0.002, 150, "pr4"),
    "close_gates_targets_600":        (1.92, -0.002, 600, "pr4"),
    "close_gates_targets_fast":       (3.6,   0.002, 600, "custom"),
    "close_gates_targets_fast_apart": (3.6,   0.002, 3000, "custom"),
}
test_table(close_targets_case, CLOSE_TARGETS)


def check_close_histogram(gen_dir, run_dir):
    """Errors of the long gate beyond FAR_ERROR, at most FAR_SLACK more than the model's."""
    stored = np.load(os.path.join(gen_dir, "close.npz"))
    shift, offset = (int(v) for v in stored["map"])
    model = data.histogram(stored["errors"], shift, offset).astype(np.int64)
    seen = scr.read_image(os.path.join(run_dir, "histo0.dump"))
    if any(v is None for v in seen):
        return ["error histogram: bins not written"]
    seen = np.asarray(seen, dtype=np.int64)
    error = (np.arange(data.HISTO_BINS) - offset) << shift
    far = np.abs(error) > FAR_ERROR
    far_seen = int(np.sum(seen[far]))
    far_model = int(np.sum(model[far]))
    print(f"check: error histogram {int(seen.sum())} samples (model {int(model.sum())}), "
          f"{far_seen} beyond {FAR_ERROR} LSB (model {far_model})")
    if far_seen > far_model + FAR_SLACK:
        return [f"error histogram: {far_seen} samples beyond {FAR_ERROR} LSB, at most "
                f"{far_model + FAR_SLACK} allowed"]
    return []


for _name in CLOSE_TARGETS:
    check(_name)(check_close_histogram)


# ---------------------------------------------------------------------------
# Noise predictor
# ---------------------------------------------------------------------------
def taps_box(mode, bench, info, gate, start, bits):
    """Range of the model's predictor taps over a gate up to a measure's end.

    The taps adapt from `start` over the gate's blocks, and the range runs
    to END_BLOCKS blocks past the one that holds the measure's last checked
    bit, widened by the Detector's spread.
    """
    errors = acquiring_error(bench, mode.stimulus(bench), info, gate)
    taps, _, _ = npml.predictor_adapt(npml.blocks_of(errors), start, mode.mu_shift)
    last = int(np.nonzero(gate.checked)[0][bits - 1])
    rows = taps[:last // channel.LANES + END_BLOCKS + 1]
    low = tuple(max(npml.TAP_MIN, int(v) - mode.spread) for v in rows.min(axis=0))
    high = tuple(min(npml.TAP_MAX, int(v) + mode.spread) for v in rows.max(axis=0))
    return low, high


def close_np_case(build_dir, rate, freq_offset, short_samples, second_target):
    """The gates of close_targets_case with NP measures whose predictor adapts.

    M1 (EPR4, NP, predictor taps NP_TAPS_ONE) commits setup A at the long
    gate and M2 (second_target, NP, NP_TAPS_TWO) commits setup B at the
    whole gate, both with np_adapt and a step of 2^-NP_SHIFT. The short
    gate takes DEFAULTS, in ML mode. Equalizer LMS runs in M1 only, so that
    M2's y is that of the loaded taps.

    The last blocks of the long gate must form eps with the long gate's own
    taps, and their steps must not reach the taps that the whole gate
    loads. M2 counts the bits of the whole gate's first blocks only, as in
    close_targets_case, so the taps in its record are those of the first
    blocks after the load. The model adapts each measure's taps from the
    loaded pair, and the record's taps must lie in the range of that
    trajectory up to the measure's end (taps_box). Steps of the long gate
    that landed in the loaded taps put them far outside it. Every corner of
    the range decides the judged bits as written, so the counters but MSE
    are exact, and PRED_ERR is held to the bound from MSE.
    """
    mode = Detector(*NP_TAPS_ONE, adapt=True, mu_shift=NP_SHIFT, default_mode=ML, det_mode=NP)
    bench = Bench(rate=rate, pw50=2.0 if rate < 2.5 else 2.5, freq_offset=freq_offset)
    s = bench.script
    opening, short, whole, stimulus = close_gates(bench, short_samples, second_target)
    setup = bench.setup
    gate_one = data.gate_bits(bench, opening, PATTERN_ONE)
    gate_two = data.gate_bits(bench, whole, PATTERN_TWO)

    bits_one = ending_bits(bench, opening, PATTERN_ONE, setup, short.rise_cycle - END_MARGIN)
    bits_two = bits_before(bench, whole, PATTERN_TWO, setup,
                           whole.rise_cycle + LOOP_CYCLES - LOOP_MARGIN)
    model_one = bench.measure_model(PATTERN_ONE, "epr4", bits_one, [opening, short, whole])
    model_two = bench.measure_model(PATTERN_TWO, second_target, bits_two, [whole])
    for name, model in (("M1", model_one), ("M2", model_two)):
        if model.status != "DONE" or model.counter("GATES") != 1:
            raise RuntimeError(f"{name} ends {model.status} after {model.counter('GATES')} gates")
    box_one = taps_box(mode, bench, opening, gate_one, NP_TAPS_ONE, bits_one)
    box_two = taps_box(mode, bench, whole, gate_two, NP_TAPS_TWO, bits_two)
    mode.confirm(bench, [opening], [gate_one], modes=[NP], pairs=box_corners(*box_one),
                 margin=False)
    mode.confirm(bench, [whole], [gate_two], modes=[NP], pairs=box_corners(*box_two),
                 margin=False)
    mse_one, expected_one = mse_range(bench, stimulus, opening, gate_one, bits_one)
    mse_two, expected_two = mse_range(bench, stimulus, whole, gate_two, bits_two)

    s.timeout(whole.fall_cycle + 100000)
    bench.start(extra=dict(mode.registers(), EQ_CTRL=eq_ctrl(MU_SHIFT_ONE)))
    mode.push_measure(bench, PATTERN_ONE, "epr4", bits_one, cookie=0xE21, adapt=True)
    s.play()

    s.comment("M1 has committed setup A, setup B goes to the shadow copy for M2")
    s.wait_line(opening.rise_cycle + 20)
    s.rd("CONTROL", 0)
    s.setup(second_setup(bench, second_target,
                         dict(mode.registers(NP_TAPS_TWO), EQ_CTRL=eq_ctrl(MU_SHIFT_ONE))))
    s.wr("CONTROL", 1)

    s.comment("M1 ends before the short gate rises, M2 is pushed while it is open")
    words = scr.descriptor("measure", scr.measure_words(PATTERN_TWO, second_target, bits_two,
                                                        adapt=False, mode=NP),
                           commit=True, cookie=0xE22)
    push_after_rise(s, words, short.rise_cycle + PUSH_DELAY)
    s.rd("CONTROL", 1)
    s.ring(1, short.rise_cycle + RECORD_TIMEOUT)
    mode.expect_measure(bench, model_one, 0xE21, "DONE", box=box_one, ranges={"MSE": mse_one})

    s.comment("M2 commits setup B at the whole gate")
    s.wait_line(whole.rise_cycle + 20)
    s.rd("CONTROL", 0)
    s.ring(2, whole.fall_cycle + RECORD_TIMEOUT)
    mode.expect_measure(bench, model_two, 0xE22, "DONE", box=box_two, ranges={"MSE": mse_two})
    s.rd("STATUS", 0, 0xF)
    s.wait_play()
    mode.write_records(build_dir)

    bench.notes.update(
        bits_one=bits_one, bits_two=bits_two,
        rise_after_end=whole.rise_cycle - opening.fall_cycle,
        mse_one=expected_one, mse_two=expected_two, box_one=box_one, box_two=box_two)
    return finish(bench, build_dir)


# The gates of CLOSE_TARGETS.
CLOSE_NP = {
    "close_gates_np":            (1.92, -0.002, 150, "pr4"),
    "close_gates_np_600":        (1.92, -0.002, 600, "pr4"),
    "close_gates_np_fast":       (3.6,   0.002, 600, "custom"),
    "close_gates_np_apart":      (1.92, -0.002, 3000, "pr4"),
    "close_gates_np_fast_apart": (3.6,   0.002, 3000, "custom"),
}
test_table(close_np_case, CLOSE_NP)
for _name in CLOSE_NP:
    check(_name)(check_np)
