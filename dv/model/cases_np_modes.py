# ---------------------------------------------------------------------------
# cases_np_modes.py  NP mode streams, mode changes and corner cases
# ---------------------------------------------------------------------------

import os

import numpy as np

import calibrate
import channel
import checker
import data
import npml
import reference
import script as scr
from bench import DRAIN_CYCLES, RECORD_TIMEOUT
from cases import check, expect_abort, finish, test, test_table
from cases_data import (CAPTURE_BASE, DEFAULTS_RESET, GATE_BITS, LONG_GATE_BITS, STREAM_BASE,
                        STREAM_PREAMBLE, check_streams, commit_gate, data_bench, expect_commit,
                        expect_streams, parse_stream, stream_case, stream_gate_bits, stream_spec,
                        windows)
from cases_path import erased_ranges

ML = 0
NP = 1
DET_MODE_BIT = 9
NP_MU_SHIFT = 8

RESULT_MODE = scr.RESULT_DET_MODE
RESULT_TAPS = scr.RESULT_TAPS
RESULT_PRED = scr.RESULT_PRED_ERR

# Decisions of the model must survive this much extra noise on y (LSB rms)
MARGIN_RMS = 3.0
MARGIN_SEEDS = (1, 2)
INTERPOLATE_CHUNK = 65536


# ---------------------------------------------------------------------------
# Model of a gate's equalizer output
# ---------------------------------------------------------------------------
def model_y(bench, stimulus, info):
    """Equalizer output of a gate with the calibrated gain and fixed taps.

    This is the path of data.path_samples, interpolated in chunks so that a
    gate of 10^6 bits fits in memory.
    """
    cal = bench.calibration(info.target)
    fe = calibrate.frontend(stimulus.samples, cal.fe_gain)
    times = data.t_instants(bench, info)
    x = np.concatenate([reference.interpolate_sinc(fe, times[k:k + INTERPOLATE_CHUNK])
                        for k in range(0, len(times), INTERPOLATE_CHUNK)])
    x = np.clip(np.rint(x), -512, 511)
    count = len(x)
    y = np.zeros(count)
    for i, code in enumerate(cal.taps):
        y[i:] += code * x[:count - i]
    return np.clip(np.rint(y / calibrate.TAP_UNITY), -512, 511).astype(np.int64)


def model_error(bench, info, y, gate=None):
    """e(k) = y(k) - yhat(k), yhat from the checker's reference where it checks.

    yhat is clipped to the equalizer output range, as the error stage clips it.

    Elsewhere the decisions, which the model takes as the written bits,
    stand in. A flipped bit therefore gives a large e(k), as it does in
    the instance.
    """
    levels = checker.target_levels(info.target, bench.setup)
    bits = np.asarray(bench.detected(info), dtype=np.float64)
    if gate is not None:
        bits = np.where(gate.checked == 1, gate.reference, bits)
    return (y - data.clipped_yhat(bits[:len(y)], levels)).astype(np.int64)


def acquiring_error(bench, stimulus, info, gate):
    """e(k) of every T-sample of a gate, those of the timing acquisition included.

    Up to the zero-phase start's last correction the T-samples sit where
    the free-running NCO and the fit's corrections put them, and their e
    comes from data.path_samples with the decisions of a floating-point
    detector. The preamble's phase error then gives e a quarter-rate tone,
    which drives p2 down while the gate acquires. From the last correction
    on, the T-samples sit on the channel's T-instants, and e comes from the
    gate's bit cells.
    """
    cal = bench.calibration(info.target)
    e = data.path_samples(bench, stimulus, info, cal.fe_gain, cal.taps, acquiring=True)["e"]
    fit = data.fit_instants(bench, info)
    count = len(bench.detected(info))
    settled = model_error(bench, info, model_y(bench, stimulus, info), gate)

    # Bit cell of the T-sample at the last correction
    first = max(info.first_sample_bit - 8, 0)
    cell = fit.fit_end + fit.shift - (info.first_sample_bit - first)
    if len(fit.times) != len(e) or not 0 <= cell <= count \
            or count - cell != len(e) - fit.fit_end:
        raise ValueError(f"acquiring_error: T-sample {fit.fit_end} of {len(e)} at the last "
                         f"correction lands on bit cell {cell} of {count}")
    e[fit.fit_end:] = settled[cell:]
    return e


def decide(bench, info, y, taps):
    levels = checker.target_levels(info.target, bench.setup)
    return npml.npml_detect(y, levels, taps[0] / npml.TAP_UNIT, taps[1] / npml.TAP_UNIT,
                            exact=True)


def box_corners(low, high):
    """Tap pairs at the corners and centre of a box of taps."""
    centre = ((low[0] + high[0]) // 2, (low[1] + high[1]) // 2)
    pairs = {(a, b) for a in (low[0], high[0]) for b in (low[1], high[1])}
    pairs.add(centre)
    return sorted(pairs)


# ---------------------------------------------------------------------------
# Detector mode of a test
# ---------------------------------------------------------------------------
class Detector:
    """Predictor setup of a test, its measures and the model's confirmation.

    Taps are in units of 1/128. With adaptation on, the taps a window takes
    depend on the cycle in which its engine starts it, which the model does
    not know. The windows of a gate are decided independently of each other,
    each with one tap pair, so when every pair in a box that holds the
    model's trajectory (widened by `spread`) gives the written bits, any
    assignment of those pairs to windows gives them too.
    """

    def __init__(self, p1=0, p2=0, adapt=False, freeze=False, mu_shift=NP_MU_SHIFT,
                 default_mode=NP, det_mode=NP, spread=12):
        self.taps = (int(p1), int(p2))
        self.adapt = adapt
        self.freeze = freeze
        self.mu_shift = mu_shift
        self.default_mode = default_mode
        self.det_mode = det_mode
        self.spread = spread
        self.records = []
        self.boxes = []
        self.notes = {}

    @property
    def adapting(self):
        return self.adapt and not self.freeze

    @property
    def commit_mode(self):
        """Mode of a test's first measure, ML where NP would adapt its taps."""
        return ML if self.adapting else self.det_mode

    def push_commit(self, bench, pattern, target, bits, cookie):
        self.push_measure(bench, pattern, target, bits, cookie, det_mode=self.commit_mode)

    def expect_commit(self, bench, model, cookie):
        return self.expect_measure(bench, model, cookie, "DONE", det_mode=self.commit_mode)

    def registers(self, taps=None):
        taps = taps or self.taps
        control = scr.np_ctrl_word(self.adapt, self.freeze, self.mu_shift)
        return {"NP_TAPS": scr.np_taps_word(*taps), "NP_CTRL": control,
                "DEFAULTS": DEFAULTS_RESET | (self.default_mode << DET_MODE_BIT)}

    # -----------------------------------------------------------------------
    # Measures
    # -----------------------------------------------------------------------
    def push_measure(self, bench, pattern, target, bits, cookie, det_mode=None, adapt=False,
                     commit=None):
        det_mode = self.det_mode if det_mode is None else det_mode
        if commit is None:
            commit = bench.pending_commit
        bench.pending_commit = False
        words = scr.measure_words(pattern, target, bits, adapt, det_mode)
        bench.script.push(scr.descriptor("measure", words, commit=commit, cookie=cookie))

    def expect_measure(self, bench, model, cookie, status=None, det_mode=None, ranges=None,
                       taps=None, box=None):
        """Head and counters of a measure record, its mode, taps and PRED_ERR.

        The taps at the end are exact unless the measure adapted them, in
        which case the check after the run holds them to `box`. PRED_ERR is
        always judged after the run against the record's MSE.
        """
        s = bench.script
        det_mode = self.det_mode if det_mode is None else det_mode
        taps = taps or self.taps
        number = s.next_record()
        status = status or model.status or "ABORTED"
        flags = 1 if any(model.saturated) else 0
        if any(slip is None for g in model.gates for slip in g.slips):
            flags |= 4
        s.expect_head(number, "measure", status, cookie, flags)
        ranges = ranges or {}
        for i, name in enumerate(checker.COUNTER_NAMES):
            if name in ranges:
                s.cntrange(number, i, *ranges[name])
            elif name == "MSE":
                checked = model.counter("CHECKED")
                if checked:
                    s.cntrange(number, i, 1, checked * 4096)
                else:
                    s.cnt(number, i, 0)
            else:
                s.cnt(number, i, model.counters[i] & checker.COUNTER_MAX)
        s.rec(number, 3, sum(1 << i for i, flag in enumerate(model.saturated) if flag))
        s.rec(number, RESULT_MODE, det_mode)
        adapted = det_mode == NP and self.adapting
        if not adapted:
            s.rec(number, RESULT_TAPS, npml.taps_word(*taps))
        s.rec(number, RESULT_PRED + 1, 0, 0xFFFF0000)
        s.rec(number, 63, 0)
        s.dump_memory(scr.RING_BASE + scr.RECORD_BYTES * (number % s.ring_slots), 64,
                      f"measure{number}.record")
        low, high = box if adapted else (taps, taps)
        self.records.append((number, det_mode, low, high))
        return number

    def write_records(self, build_dir):
        with open(os.path.join(build_dir, "np_records.txt"), "w") as handle:
            for number, det_mode, low, high in self.records:
                handle.write(f"{number} {det_mode} {low[0]} {low[1]} {high[0]} {high[1]}\n")
        open(os.path.join(build_dir, "check"), "w").close()

    # -----------------------------------------------------------------------
    # Confirmation of the model's bits
    # -----------------------------------------------------------------------
    def stimulus(self, bench):
        if bench.stimulus_override is None:
            bench.stimulus_override, _ = channel.build_stimulus(bench.track)
        return bench.stimulus_override

    def trajectory(self, bench, infos, gates, start=None, carry=True):
        """Taps of the model's adaptation over gates of one command, as a box.

        Returns the lowest and highest tap of the trajectory, widened by
        spread and kept in the register range. With carry False the taps
        reload at every gate, as in gates that no measure owns.
        """
        stimulus = self.stimulus(bench)
        start = start or self.taps
        low = list(start)
        high = list(start)
        history = None
        for info, gate in zip(infos, gates):
            blocks = npml.blocks_of(acquiring_error(bench, stimulus, info, gate))
            taps, _, acc = npml.predictor_adapt(blocks, start, self.mu_shift,
                                                history if carry else None)
            history = acc
            for i in range(2):
                low[i] = min(low[i], int(taps[:, i].min()))
                high[i] = max(high[i], int(taps[:, i].max()))
        low = tuple(max(npml.TAP_MIN, v - self.spread) for v in low)
        high = tuple(min(npml.TAP_MAX, v + self.spread) for v in high)
        self.boxes.append((low, high))
        return low, high

    def confirm(self, bench, infos, gates, modes=None, pairs=None, margin=True):
        """Raise unless the model decides each gate's judged bits as `gates` holds them.

        Each gate is decided with every tap pair of `pairs` (its mode's taps
        by default, zero in ML gates), on the model's y and, with margin
        set, on y with extra noise, and the bits past each gate's settling
        point must equal the written ones every time. A box of adapting taps
        is its own margin, so its corners are judged on the model's y alone.
        """
        stimulus = self.stimulus(bench)
        modes = modes or [self.default_mode] * len(infos)
        for k, (info, gate, mode) in enumerate(zip(infos, gates, modes)):
            if mode == ML:
                candidates = [(0, 0)]
            elif pairs is not None:
                candidates = pairs
            else:
                candidates = [self.taps]
            y = model_y(bench, stimulus, info)
            judged = np.nonzero(gate.care)[0]
            worst = 0
            for seed in (0,) + (MARGIN_SEEDS if margin else ()):
                trial = y
                if seed:
                    noise = np.random.default_rng(seed).normal(0.0, MARGIN_RMS, len(y))
                    trial = np.clip(np.rint(y + noise), -512, 511).astype(np.int64)
                for taps in candidates:
                    decided = decide(bench, info, trial, taps)
                    wrong = int(np.sum(decided[judged] != gate.detected[judged]))
                    worst = max(worst, wrong)
                    if wrong:
                        raise ValueError(f"gate {k}: the model decides {wrong} judged bits "
                                         f"otherwise with taps {taps} (noise seed {seed})")
            self.notes[f"gate{k}"] = f"mode {mode} taps {candidates}"
        return True


# ---------------------------------------------------------------------------
# Judging the records after the run
# ---------------------------------------------------------------------------
def pair(words, index):
    return words[index] | ((words[index + 1] & 0xFFFF) << 32)


def judge_np_record(errors, label, words, det_mode, low, high):
    """Mode, taps and PRED_ERR of one measure record.

    In ML gates eps(k) = e(k), so PRED_ERR must equal MSE exactly. In NP
    gates eps(k) = e(k) - floor((p1 e(k-1) + p2 e(k-2)) / 128), whose square
    sum is held below the Minkowski bound from MSE: the norm of eps is at
    most (1 + |p1| + |p2|) times that of e plus one a bit for the floor,
    with a quarter more energy for the e(k - i) of unchecked bits.
    """
    if words is None or None in words[:64]:
        errors.append(f"{label}: record not in memory")
        return
    checked = pair(words, 4 + 2 * checker.COUNTER["CHECKED"])
    mse = pair(words, 4 + 2 * checker.COUNTER["MSE"])
    pred = pair(words, RESULT_PRED)
    taps = npml.taps_from_word(words[RESULT_TAPS])
    if words[RESULT_MODE] != det_mode:
        errors.append(f"{label}: det_mode {words[RESULT_MODE]}, {det_mode} expected")
    if not all(low[i] <= taps[i] <= high[i] for i in range(2)):
        errors.append(f"{label}: taps {taps} outside {low} to {high}")
    if det_mode == ML:
        if pred != mse:
            errors.append(f"{label}: PRED_ERR {pred} in an ML measure, MSE {mse}")
    else:
        reach = 1.0 + (max(abs(low[0]), abs(high[0])) + max(abs(low[1]), abs(high[1]))) / 128.0
        bound = (reach * np.sqrt(1.25 * mse) + np.sqrt(checked)) ** 2
        if checked and not 0 < pred <= bound:
            errors.append(f"{label}: PRED_ERR {pred} outside 1 to {bound:.0f} (MSE {mse})")
        if not checked and pred:
            errors.append(f"{label}: PRED_ERR {pred} without checked bits")
    print(f"check: {label} mode {words[RESULT_MODE]} taps {taps} CHECKED {checked} MSE {mse} "
          f"PRED_ERR {pred}")


def check_np(gen_dir, run_dir):
    errors = []
    if os.path.exists(os.path.join(gen_dir, "streams.txt")):
        errors += check_streams(gen_dir, run_dir)
    for line in open(os.path.join(gen_dir, "np_records.txt")):
        number, det_mode, l1, l2, h1, h2 = (int(v) for v in line.split())
        words = scr.read_image(os.path.join(run_dir, f"measure{number}.record"))
        judge_np_record(errors, f"measure record {number}", words, det_mode, (l1, l2),
                        (h1, h2))
    return errors


def np_test(function):
    """A test of this file, judged after the run by check_np."""
    test(function)
    check(function.__name__)(check_np)
    return function


def np_table(function, rows):
    test_table(function, rows)
    for name in rows:
        check(name)(check_np)


# ---------------------------------------------------------------------------
# Gates decided bit for bit from the captured y
# ---------------------------------------------------------------------------
# ADC noise of the exact cases, in LSB rms on an amplitude of 100. ML then
# makes a few errors in 10^3 bits, and NP decides tens of bits a gate
# otherwise. The mode test's taps are larger and take less noise, so that
# its measures keep lock.
EXACT_NOISE = 12.0
MODE_NOISE = 10.0
EXACT_FILLER = 2000


def noisy_gates(bench, count, noise):
    """Noisy stream gates 64 cycles apart, then a quiet gate in which a capture ends."""
    infos = [bench.gate("prbs15", samples=GATE_BITS, preamble=STREAM_PREAMBLE, noise_rms=noise,
                        edits=[("flip", 700 + 37 * k, 1)]) for k in range(count)]
    infos.append(bench.gate("prbs15", samples=EXACT_FILLER, gap_cycles=1500))
    return infos, [data.gate_bits(bench, info, "prbs15") for info in infos[:count]]


def capture_post(infos, bench):
    """Samples from T0 that cover every block of the gates and end in the next gate.

    A gate of N T-samples has N // 8 full blocks and a last one of N mod 8
    samples, a block being one probe cycle. Two blocks a gate cover a
    T-sample more or fewer than the model has.
    """
    blocks = sum(len(bench.detected(info)) // 8 + 3 for info in infos)
    post = 8 * (blocks + 16)
    if post > 32768:
        raise ValueError(f"a capture of {post} samples does not fit")
    return post


def model_differences(bench, infos, taps):
    """Bits in which the model's NP decisions on its own y differ from ML and from the media."""
    stimulus = Detector().stimulus(bench)
    out = []
    for info in infos:
        y = model_y(bench, stimulus, info)
        ml = decide(bench, info, y, (0, 0))
        np_bits = decide(bench, info, y, taps)
        written = np.asarray(bench.detected(info))
        out.append((int(np.sum(ml != written)), int(np.sum(np_bits != written)),
                    int(np.sum(np_bits != ml))))
    return out


def expect_exact(bench, build_dir, count, stream_record, stream_cookie, scope_record,
                 scope_cookie, post, setups):
    """Stream and capture records, their regions dumped for check_exact."""
    s = bench.script
    s.expect_head(stream_record, "stream", "DONE", stream_cookie)
    s.expect_zero_counters(stream_record)
    beats = sum(GATE_BITS // 64 + 16 for _ in range(count)) + 64
    s.dump_memory(STREAM_BASE, 4 * beats, "exact_stream.dump")
    s.ring(scope_record + 1, RECORD_TIMEOUT)
    data.expect_data_record(s, scope_record, "scope", "DONE", scope_cookie,
                            address=CAPTURE_BASE, length=2 * post,
                            results=[0, post, None, None, None])
    s.dump_memory(CAPTURE_BASE, post // 2, "exact_capture.dump")
    levels = checker.target_levels("epr4", bench.setup)
    with open(os.path.join(build_dir, "exact.txt"), "w") as handle:
        handle.write(" ".join(str(v) for v in levels) + "\n")
        for det_mode, taps in setups:
            handle.write(f"{det_mode} {taps[0]} {taps[1]}\n")
    open(os.path.join(build_dir, "check"), "w").close()


def captured_samples(words):
    """Signed 16-bit samples of a capture dump, None where nothing was written."""
    out = []
    for word in words:
        if word is None:
            out += [None, None]
            continue
        for half in (word & 0xFFFF, word >> 16):
            out.append(half - 0x10000 if half & 0x8000 else half)
    return out


def check_exact(gen_dir, run_dir):
    """Every streamed bit against the model's decisions on the gate's captured y.

    Gate k's y starts in the capture after the blocks of the gates before
    it, each gate taking N // 8 + 1 probe cycles for its N samples.
    """
    errors = []
    lines = open(os.path.join(gen_dir, "exact.txt")).read().split("\n")
    levels = tuple(int(v) for v in lines[0].split())
    setups = [tuple(int(v) for v in line.split()) for line in lines[1:] if line.strip()]
    gates, _ = parse_stream(scr.read_image(os.path.join(run_dir, "exact_stream.dump")))
    samples = captured_samples(scr.read_image(os.path.join(run_dir, "exact_capture.dump")))
    if len(gates) != len(setups):
        errors.append(f"stream holds {len(gates)} gates, {len(setups)} expected")
    start = 0
    for k, ((bits, _, trailer, _), (det_mode, p1, p2)) in enumerate(zip(gates, setups)):
        count = len(bits)
        y = samples[start:start + count]
        if len(y) < count or None in y:
            errors.append(f"gate {k}: the capture does not hold its {count} samples")
            break
        if trailer[1]:
            errors.append(f"gate {k}: trailer flags {trailer[1]}")
        taps = (p1 / npml.TAP_UNIT, p2 / npml.TAP_UNIT)
        decided = npml.npml_detect(np.asarray(y, dtype=np.int64), levels, *taps, exact=True)
        wrong = np.nonzero(decided != bits)[0]
        if len(wrong):
            others = {}
            for shift in (-8, 8):
                moved = samples[start + shift:start + shift + count]
                if start + shift >= 0 and None not in moved and len(moved) == count:
                    again = npml.npml_detect(np.asarray(moved, dtype=np.int64), levels, *taps,
                                             exact=True)
                    others[shift] = int(np.sum(again != bits))
            plain = npml.npml_detect(np.asarray(y, dtype=np.int64), levels, 0.0, 0.0, exact=True)
            errors.append(f"gate {k} (mode {det_mode}, taps {p1} {p2}): {len(wrong)} of {count} "
                          f"bits differ from the model's decisions on the captured y, first at "
                          f"bit {wrong[0]} (with y moved by a block: {others}, from its ML "
                          f"decisions: {int(np.sum(plain != bits))})")
        print(f"check: gate {k} mode {det_mode} taps {p1} {p2}: {count} bits, "
              f"{len(wrong)} differ")
        start += 8 * (count // 8 + 1)
    return errors


# ---------------------------------------------------------------------------
# Streams in NP mode
# ---------------------------------------------------------------------------
STREAM_TAPS = (40, -24)

# The taps move from here by about 0.5 over three gates on this channel,
# and every pair on the way decides it as written
ADAPT_TAPS = (40, 0)


def np_stream_case(build_dir, rate, freq_offset, gate_count, samples):
    """Streams of stream_case with every gate in NP mode through DEFAULTS."""
    return stream_case(build_dir, rate, freq_offset, gate_count, samples,
                       mode=Detector(*STREAM_TAPS))


np_table(np_stream_case, {
    "np_stream_gates_high_fast": (3.6,   0.002, 8, GATE_BITS),
    "np_stream_gates_low_slow":  (1.92, -0.002, 8, GATE_BITS),
    "np_stream_long_high_fast":  (3.6,   0.002, 1, LONG_GATE_BITS),
    "np_stream_long_low_slow":   (1.92, -0.002, 1, LONG_GATE_BITS),
})


# ---------------------------------------------------------------------------
# Mode changes
# ---------------------------------------------------------------------------
MODE_TAPS = (96, -48)


def mode_change_case(build_dir, default_mode, measure_modes, noise=None):
    """ML and NP gates 64 cycles apart, a stream across them all.

    Measure k owns gate 2k and counts half of its checked bits, so it ends
    well before gate 2k + 1 opens. Measure k + 1 is pushed while gate 2k + 1
    is open, which therefore belongs to no command and takes DEFAULTS, and
    it owns gate 2k + 2. Taps of 0.75 and -0.375 make a window that whitened
    with one mode's taps and took the other mode's levels decide wrongly.

    With noise set, the gates carry that much noise, a capture of the
    equalized probe holds every gate's y, and the check after the run
    decides each gate from it in its own mode with the model and compares
    every bit of the stream (exact). The measures are then judged by their
    status, mode and taps only.
    """
    mode = Detector(*MODE_TAPS, default_mode=default_mode)
    bench = data_bench(3.6, 0.002)
    s = bench.script
    count = 2 * len(measure_modes)
    gate_modes = [measure_modes[k // 2] if k % 2 == 0 else default_mode for k in range(count)]
    if noise is None:
        infos, gates = stream_gate_bits(bench, count, samples=GATE_BITS)
        mode.confirm(bench, infos, gates, modes=gate_modes)
    else:
        infos, gates = noisy_gates(bench, count, noise)
    models = []
    for k, det_mode in enumerate(measure_modes):
        info = infos[2 * k]
        bits = bench.checked_per_gate("prbs15", "epr4", [info])[0] // 2
        models.append((det_mode, bits, bench.measure_model("prbs15", "epr4", bits, [info])))

    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(60)
    bench.start(extra=mode.registers())
    windows(bench)
    s.push(data.stream_descriptor(count, errors=True, cookie=0x5A0))
    if noise is not None:
        post = capture_post(infos[:count], bench)
        s.push(data.scope_descriptor("equalized", "rise", 0, post, cookie=0x5A1))
    s.play()
    for k, (det_mode, bits, model) in enumerate(models):
        if k > 0:
            s.wait_line(infos[2 * k - 1].rise_cycle + 20)
        mode.push_measure(bench, "prbs15", "epr4", bits, cookie=0x5B0 + k, det_mode=det_mode)
        s.ring(k + 1, infos[2 * k].fall_cycle + RECORD_TIMEOUT)
        if noise is None:
            mode.expect_measure(bench, model, 0x5B0 + k, "DONE", det_mode=det_mode)
        else:
            number = s.next_record()
            s.expect_head(number, "measure", "DONE", 0x5B0 + k, 0, 0)
            s.rec(number, RESULT_MODE, det_mode)
            s.rec(number, RESULT_TAPS, scr.np_taps_word(*MODE_TAPS))
    s.ring(len(models) + 1, infos[-1].fall_cycle + RECORD_TIMEOUT)
    if noise is None:
        expect_streams(bench, build_dir, gates,
                       [stream_spec(count=count, record=len(models), cookie=0x5A0)])
        mode.write_records(build_dir)
    else:
        expect_exact(bench, build_dir, count, len(models), 0x5A0, len(models) + 1, 0x5A1,
                     post, [(m, MODE_TAPS if m == NP else (0, 0)) for m in gate_modes])
    s.rd("STATUS", 0, 0xF)
    s.wait_play()
    bench.notes.update(gate_modes=gate_modes, bits=[len(g.detected) for g in gates])
    return finish(bench, build_dir)


np_table(mode_change_case, {
    "np_mode_alternate_ml": (NP, (ML, ML, ML, ML)),
    "np_mode_alternate_np": (ML, (NP, NP, NP, NP)),
    "np_mode_mixed":        (NP, (ML, NP, ML, NP)),
})
test_table(mode_change_case, {"np_mode_exact": (NP, (ML, NP, ML), MODE_NOISE)})
check("np_mode_exact")(check_exact)


# ---------------------------------------------------------------------------
# Bit-exact decisions from the captured equalizer output
# ---------------------------------------------------------------------------
def exact_taps_case(build_dir, taps, commit_mode=NP):
    """NP gates with noise, decided bit for bit from their captured y (exact).

    The channel noise makes ML and NP decide differently, so the bits show
    the mode, the taps and the quantization, metric widths and tie rules of
    the detector. A first quiet gate commits the setup with a measure of
    commit_mode, whose error-free bits the model confirms. Three noisy gates
    64 cycles apart take NP mode and the taps from DEFAULTS, one stream holds
    their bits and one capture of the equalized probe their y, and a quiet
    gate after them lets the capture end. The check after the run decides
    each gate from its captured y with the model and compares every bit.
    """
    mode = Detector(*taps, det_mode=commit_mode)
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench, mode=mode)
    count = 3
    infos, _ = noisy_gates(bench, count, EXACT_NOISE)
    mode.confirm(bench, [first], [data.gate_bits(bench, first, "prbs15")], modes=[commit_mode])
    post = capture_post(infos[:count], bench)
    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(60)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(count, errors=True, cookie=0x630))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model, mode=mode)
    s.comment("the capture starts once the first gate's blocks have passed the probe")
    s.wait_line(first.fall_cycle + 500)
    s.push(data.scope_descriptor("equalized", "rise", 0, post, cookie=0x631))
    s.ring(3, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_exact(bench, build_dir, count, 1, 0x630, 2, 0x631, post, [(NP, taps)] * count)
    s.wait_play()
    bench.notes.update(differences=model_differences(bench, infos[:count], taps))
    return finish(bench, build_dir)


# Both taps at -2.0 commit in ML mode. Their NP decisions of the quiet EPR4
# gate change with half an LSB of noise on y, so no error count is certain.
EXACT_TAPS = {
    "np_exact_mild":           (STREAM_TAPS,),
    "np_exact_ends_low_high":  ((npml.TAP_MIN, npml.TAP_MAX),),
    "np_exact_ends_high_low":  ((npml.TAP_MAX, npml.TAP_MIN),),
    "np_exact_ends_low_low":   ((npml.TAP_MIN, npml.TAP_MIN), ML),
    "np_exact_ends_high_high": ((npml.TAP_MAX, npml.TAP_MAX),),
}
test_table(exact_taps_case, EXACT_TAPS)
for _name in EXACT_TAPS:
    check(_name)(check_exact)


# ---------------------------------------------------------------------------
# Corner cases
# ---------------------------------------------------------------------------
TAP_ENDS = ((npml.TAP_MIN, npml.TAP_MAX), (npml.TAP_MAX, npml.TAP_MIN),
            (npml.TAP_MAX, npml.TAP_MAX))


@np_test
def np_taps_ends(build_dir):
    """Taps at both ends of their range, -2.0 and +1.992, one NP measure each.

    Every pair is committed for its own measure, which owns one gate and
    ends DONE three quarters into its checked bits. A stream of the same gates checks the
    bits. The counters, the mode and the taps in the record are exact, and
    PRED_ERR is bounded by MSE. Both taps at -2.0 are left out here, because
    the model's own detector decides noiseless EPR4 wrongly with them, so
    that pair has no written bits to expect. np_exact_ends_low_low judges it
    from the captured y instead.
    """
    mode = Detector(*TAP_ENDS[0])
    bench = data_bench(3.0)
    s = bench.script
    infos, gates = stream_gate_bits(bench, len(TAP_ENDS), samples=GATE_BITS, gap_cycles=2000)
    for info, gate, taps in zip(infos, gates, TAP_ENDS):
        mode.confirm(bench, [info], [gate], modes=[NP], pairs=[taps])
    s.timeout(infos[-1].fall_cycle + 200000)
    bench.start(extra=mode.registers())
    windows(bench)
    s.push(data.stream_descriptor(len(infos), errors=True, cookie=0x5C0))
    s.play()
    for k, (info, taps) in enumerate(zip(infos, TAP_ENDS)):
        bits = bench.checked_per_gate("prbs15", "epr4", [info])[0] * 3 // 4
        model = bench.measure_model("prbs15", "epr4", bits, [info])
        if k > 0:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES)
            s.setup(mode.registers(taps))
            s.wr("CONTROL", 1)
        mode.push_measure(bench, "prbs15", "epr4", bits, cookie=0x5D0 + k, commit=True)
        s.ring(k + 1, info.fall_cycle + RECORD_TIMEOUT)
        mode.expect_measure(bench, model, 0x5D0 + k, "DONE", taps=taps)
        s.rd("CONTROL", 0)
    s.ring(len(infos) + 1, RECORD_TIMEOUT)
    expect_streams(bench, build_dir, gates,
                   [stream_spec(count=len(infos), record=len(infos), cookie=0x5C0)])
    mode.write_records(build_dir)
    s.wait_play()
    return finish(bench, build_dir)


# Gate lengths whose last block holds 1 to 7 samples and whose last window
# ends at different places in its 64 samples
DROP_LENGTHS = (4097, 4131, 4158, 4171, 4205, 4139, 4239, 4167)
DROP_FLIPS = (("flip", 700, 1), ("flip", 1900, 1), ("flip", 3100, 1))


@np_test
def np_gate_drop(build_dir):
    """NP gates that end in the middle of a block and of a window.

    The gates are 64 cycles apart at 3.6 Gb/s and take NP mode and the taps
    from DEFAULTS. The stream of every gate must hold the model's bits up to
    its last one.
    """
    mode = Detector(*MODE_TAPS)
    bench = data_bench(3.6, -0.002)
    s = bench.script
    first, commit_model = commit_gate(bench, mode=mode)
    infos, gates = [], []
    for k, length in enumerate(DROP_LENGTHS):
        info = bench.gate("prbs15", samples=length, edits=DROP_FLIPS, preamble=320,
                          gap_cycles=1500 if k == len(DROP_LENGTHS) - 1 else 64)
        infos.append(info)
        gates.append(data.gate_bits(bench, info, "prbs15"))
    mode.confirm(bench, infos, gates)
    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(60)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(len(infos), errors=True, cookie=0x5E0))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model, mode=mode)
    s.ring(2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_streams(bench, build_dir, gates, [stream_spec(count=len(infos), cookie=0x5E0)])
    mode.write_records(build_dir)
    s.wait_play()
    bench.notes.update(samples=[len(g.detected) for g in gates],
                       last_block=[len(g.detected) % 8 for g in gates])
    return finish(bench, build_dir)


@np_test
def np_erased_region(build_dir):
    """Erased media inside an NP gate: lock is lost and regained, no bit is lost.

    EPR4 has no response at DC, so erased media read as zero and the
    detector may decide either constant there. CHECKED, ERRORS, ENERGY and
    the events are therefore bounded as in erased_region, and the other
    counters are exact.
    """
    mode = Detector(*STREAM_TAPS)
    bench = data_bench(3.0)
    s = bench.script
    info = bench.gate("prbs15", samples=9000, edits=[("erase", 3000, 300, 0)])
    model = bench.measure_model("prbs15", "epr4", 0, [info])
    ranges = erased_ranges(model)
    s.timeout(info.fall_cycle + 100000)
    bench.start(extra=mode.registers())
    mode.push_measure(bench, "prbs15", "epr4", 0, cookie=0x5F0)
    s.play()
    s.wait_line(info.fall_cycle + DRAIN_CYCLES)
    s.push(scr.descriptor("abort", cookie=0x5F1))
    s.ring(2, RECORD_TIMEOUT)
    mode.expect_measure(bench, model, 0x5F0, "ABORTED", ranges=ranges)
    expect_abort(bench, 0x5F1)
    mode.write_records(build_dir)
    s.wait_play()
    bench.notes.update(bits=model.counter("BITS"), losses=model.gates[0].loss_bits,
                       locks=model.gates[0].lock_bits)
    return finish(bench, build_dir)


@np_test
def np_relock_burst(build_dir):
    """A burst of random bits forces loss of lock and relock in NP gates.

    The second gate slips by an insertion and a deletion. Decisions on this
    media are the written bits, so every counter is exact.
    """
    mode = Detector(*MODE_TAPS)
    bench = data_bench(3.0)
    s = bench.script
    infos = [bench.gate("prbs15", samples=8000, edits=[("burst", 1500, 400)]),
             bench.gate("prbs15", samples=9000,
                        edits=[("insert", 2000, 3), ("delete", 5000, 2)])]
    gates = [data.gate_bits(bench, info, "prbs15") for info in infos]
    mode.confirm(bench, infos, gates)
    model = bench.measure_model("prbs15", "epr4", 0, infos)
    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start(extra=mode.registers())
    mode.push_measure(bench, "prbs15", "epr4", 0, cookie=0x600)
    s.play()
    s.wait_line(infos[-1].fall_cycle + DRAIN_CYCLES)
    s.push(scr.descriptor("abort", cookie=0x601))
    s.ring(2, RECORD_TIMEOUT)
    mode.expect_measure(bench, model, 0x600, "ABORTED")
    expect_abort(bench, 0x601)
    mode.write_records(build_dir)
    s.wait_play()
    bench.notes.update(slips=[g.slips for g in model.gates],
                       losses=[g.loss_bits for g in model.gates])
    return finish(bench, build_dir)


def window_decisions(bench, info, y, taps):
    """Decisions of a gate whose window w takes the taps of block 8w of `taps`.

    That block starts the window and holds the first sample it decides. The
    taps in force then are those after the adaptation of earlier blocks,
    which the trajectory of the model gives one row a block.
    """
    decided = np.zeros(len(y), dtype=np.uint8)
    by_pair = {}
    for w in range((len(y) + npml.BLOCK - 1) // npml.BLOCK):
        row = min(8 * w, len(taps) - 1)
        by_pair.setdefault(tuple(int(v) for v in taps[row]), []).append(w)
    for pair, windows_of in by_pair.items():
        bits = decide(bench, info, y, pair)
        for w in windows_of:
            decided[w * npml.BLOCK:(w + 1) * npml.BLOCK] = bits[w * npml.BLOCK:(w + 1) * npml.BLOCK]
    return decided


def adaptive_errors(bench, mode, infos, gates):
    """Checked bits that the model decides wrongly with its own tap trajectory."""
    stimulus = mode.stimulus(bench)
    history = None
    wrong = 0
    for info, gate in zip(infos, gates):
        blocks = npml.blocks_of(acquiring_error(bench, stimulus, info, gate))
        taps, _, history = npml.predictor_adapt(blocks, mode.taps, mode.mu_shift, history)
        decided = window_decisions(bench, info, model_y(bench, stimulus, info), taps)
        checked = gate.checked == 1
        wrong += int(np.sum(decided[checked] != gate.detected[checked]))
    return wrong


def adapting_measure(build_dir, rate, freq_offset, mu_shift, taps, spread, cookie, exact):
    """An NP measure with adapting taps over three gates 64 cycles apart.

    The model adapts over the three gates as one command (taps carry over),
    with e from the reference bits and, until the zero-phase start's load,
    from T-samples at the free-running phase. The range of its trajectory,
    widened by `spread` units, bounds the taps in the record after the run,
    and PRED_ERR is held to the bound from MSE.

    With exact set the stream of the three gates is exact and so are the
    counters. Each engine takes its taps in the cycle it starts a window,
    which the model does not know. Every window is decided with one pair
    and independently of the others, so the bits do not hang on that cycle
    when every pair the taps can pass through gives the same decisions. The
    model confirms that each corner and the centre of the box decide every
    judged bit as written.

    Without it the step is large enough for the taps to reach pairs that
    decide some bits wrongly. The model decides each window with the taps
    of its trajectory at the window's first block, and ERRORS and the
    events may exceed the written flips by twice its count plus 16
    (bounded), CHECKED may fall short by two slip windows, and lock may be
    lost up to twice a gate.
    """
    mode = Detector(*taps, adapt=True, mu_shift=mu_shift, spread=spread)
    bench = data_bench(rate, freq_offset)
    s = bench.script
    first, commit_model = commit_gate(bench, mode=mode, pattern="prbs7")
    infos, gates = stream_gate_bits(bench, 3, samples=GATE_BITS)
    box = mode.trajectory(bench, infos, gates)
    model = bench.measure_model("prbs15", "epr4", 0, infos)
    ranges = None
    if exact:
        mode.confirm(bench, infos, gates, pairs=box_corners(*box), margin=False)
    else:
        extra = 2 * adaptive_errors(bench, mode, infos, gates) + 16
        checked = model.counter("CHECKED")
        slack = 2 * bench.setup.slip_window
        ranges = {"ERRORS": (model.counter("ERRORS"), model.counter("ERRORS") + extra),
                  "CHECKED": (checked - slack, checked),
                  "ENERGY": (0, model.counter("ENERGY")),
                  "LOCK_LOSS": (0, 2 * len(infos))}
        for k in range(16):
            ranges[f"EVENT_{k + 1}"] = (0, model.counters[10 + k] + extra)
        bench.notes["error_bound"] = extra
    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(60)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    if exact:
        s.push(data.stream_descriptor(3, errors=True, cookie=cookie))
    mode.push_measure(bench, "prbs15", "epr4", 0, cookie=cookie + 1)
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model, mode=mode)
    s.wait_line(infos[-1].fall_cycle + DRAIN_CYCLES)
    s.push(scr.descriptor("abort", cookie=cookie + 2))
    s.ring(4 if exact else 3, RECORD_TIMEOUT)
    if exact:
        number_stream = s.next_record()
    mode.expect_measure(bench, model, cookie + 1, "ABORTED", box=box, ranges=ranges)
    expect_abort(bench, cookie + 2)
    if exact:
        expect_streams(bench, build_dir, gates,
                       [stream_spec(count=3, record=number_stream, cookie=cookie)])
    mode.write_records(build_dir)
    s.wait_play()
    bench.notes.update(box=box, bits=model.counter("BITS"))
    return finish(bench, build_dir)


np_table(adapting_measure, {
    # R21
    "np_adapt_measure": (3.6, 0.002, NP_MU_SHIFT, ADAPT_TAPS, 12, 0x610, True),
    "np_adapt_fast":    (3.0, 0.0, 4, STREAM_TAPS, 12, 0x620, False),
})


@np_test
def np_measure_basic(build_dir):
    """EPR4 and PRBS7 over three NP gates with fixed taps, DONE in the third."""
    mode = Detector(*STREAM_TAPS)
    bench = data_bench(3.0)
    s = bench.script
    infos = [bench.gate("prbs7", samples=4300) for _ in range(3)]
    gates = [data.gate_bits(bench, info, "prbs7") for info in infos]
    mode.confirm(bench, infos, gates)
    per_gate = bench.checked_per_gate("prbs7", "epr4", infos)
    bits = sum(per_gate[:-1]) + per_gate[-1] // 2
    model = bench.measure_model("prbs7", "epr4", bits, infos)
    s.timeout(infos[-1].fall_cycle + 200000)
    bench.start(extra=mode.registers())
    mode.push_measure(bench, "prbs7", "epr4", bits, cookie=0x1234)
    s.play()
    s.ring(1, infos[-1].fall_cycle + RECORD_TIMEOUT)
    number = mode.expect_measure(bench, model, 0x1234, "DONE")
    s.wait_play()
    s.rd("STATUS", 0, 0x1)
    for index in range(checker.COUNTERS):
        s.livecnt(number, index)
    mode.write_records(build_dir)
    bench.notes.update(bits=bits, checked_per_gate=per_gate)
    return finish(bench, build_dir)
