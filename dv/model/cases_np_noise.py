# ---------------------------------------------------------------------------
# cases_np_noise.py  NP streams of noisy gates against the captured y
# ---------------------------------------------------------------------------

import dataclasses
import json
import os

import numpy as np

import checker
import data
import npml
import script as scr
from bench import RECORD_TIMEOUT
from cases import check, finish, test_table
from cases_data import (CAPTURE_BASE, FLIPS, GATE_BITS, STREAM_BASE, STREAM_PREAMBLE,
                        data_bench, expect_commit, parse_stream, windows)
from cases_np_modes import (EXACT_FILLER, NP, Detector, capture_post, captured_samples, decide,
                            model_error, model_y)

# ADC noise in LSB rms on an amplitude of 100. ML then errs in about one
# bit of 100, and NP with the channel's own predictor decides tens of bits
# a gate otherwise than ML.
NOISE = {3.6: 12.0, 1.92: 15.0}

# Seven gates of 4,096 T-samples fill a capture of at most 32,768 samples,
# and 32,000 T-samples is the longest single gate it holds
CAPTURED_GATES = 7
LONG_CAPTURED_BITS = 32000

# Taps of the gates that commit their own, one pair a gate
GATE_TAPS = ((40, -24), (0, -64), (64, -32), (-32, -64), (16, -48), (-16, -32), (32, -96))
GATE_MEASURE_BITS = 128

PATTERN = "prbs15"
STREAM_COOKIE = 0x6A0
SCOPE_COOKIE = 0x6A1
MEASURE_COOKIE = 0x6B0
PLAN = "np_noise.json"

# Counters that depend on the decided bits alone
DECISION_COUNTERS = [name for name in checker.COUNTER_NAMES if name not in ("ENERGY", "MSE")]


# ---------------------------------------------------------------------------
# Model
# ---------------------------------------------------------------------------
def noisy_stream_gates(bench, count, samples, noise):
    """Noisy gates 64 cycles apart with flipped bits, then a quiet gate that ends a capture."""
    infos = []
    for k in range(count):
        flips = FLIPS if samples <= 4 * GATE_BITS else range(FLIPS[0], samples - 400, 4000)
        edits = [("flip", p + 37 * k, 1) for p in flips if p + 37 * k < samples - 400]
        infos.append(bench.gate(PATTERN, samples=samples, preamble=STREAM_PREAMBLE,
                                noise_rms=noise, edits=edits))
    infos.append(bench.gate(PATTERN, samples=EXACT_FILLER, gap_cycles=1500))
    return infos


def channel_taps(bench, stimulus, infos):
    """Register codes of the least-squares predictor of the gates' settled error."""
    errors = []
    for info in infos:
        y = model_y(bench, stimulus, info)
        errors.append(model_error(bench, info, y, data.gate_bits(bench, info, PATTERN))[400:-16])
    return npml.quantize_taps(*npml.least_squares_predictor(np.concatenate(errors)))


def model_spread(bench, stimulus, infos, setups):
    """Bits of each gate that the model decides otherwise with ML and with its neighbours' taps.

    Each gate is decided on the model's own y with its taps, with both taps
    zero and with the taps of the gates before and after it where those
    differ. A count of zero means that the gate cannot tell the two apart,
    so the case is refused.
    """
    rows = []
    for k, info in enumerate(infos):
        y = model_y(bench, stimulus, info)
        own = decide(bench, info, y, setups[k])
        written = np.asarray(bench.detected(info))
        row = {"written": int(np.sum(own != written)),
               "ml": int(np.sum(decide(bench, info, y, (0, 0)) != own))}
        for j in (k - 1, k + 1):
            if 0 <= j < len(infos) and tuple(setups[j]) != tuple(setups[k]):
                row[f"taps{j}"] = int(np.sum(decide(bench, info, y, setups[j]) != own))
        rows.append(row)
        zero = [key for key, value in row.items() if key != "written" and value == 0]
        if zero:
            raise ValueError(f"gate {k}: the model's decisions with taps {setups[k]} equal "
                             f"those of {zero}, so the case cannot tell them apart")
    return rows


def decision_flags(setup, decided):
    """Error flags of the checker over one gate's decided bits."""
    result = checker.Measure(setup, PATTERN, "epr4", 0).gate(decided)
    flags = np.zeros(len(decided), dtype=np.uint8)
    if result.sync_index is not None:
        first = result.sync_index + 32
        flags[first:first + result.data_bits] = result.error_mask[:result.data_bits]
    return flags


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------
def noisy_stream_case(build_dir, rate, freq_offset, count, samples, own_taps):
    """NP decisions of noisy gates, streamed with error flags, judged from the captured y.

    A quiet gate commits the setup with an NP measure. The noisy gates
    follow 64 cycles apart, a stream holds their bits and error flags, and
    one capture of the equalized probe holds their y. A quiet gate after
    them lets the capture end. The port is ready on 60 % of cycles.

    Without own_taps every noisy gate takes NP mode and the channel's
    least-squares taps from DEFAULTS. With own_taps each noisy gate is owned
    by a measure of GATE_MEASURE_BITS that commits that gate's pair of
    GATE_TAPS. The host writes the next pair and SETUP_COMMIT once the gate
    before has committed, and the measure, queued behind the running one,
    is armed when that one ends early in its gate.

    The check after the run decides every gate from its captured y with the
    model's exact NPML path and compares every bit and error flag of the
    stream. It also requires that the ML decisions, and with own_taps the
    decisions with the neighbouring gates' taps, differ from them in the
    same y.
    """
    noise = NOISE[rate]
    bench = data_bench(rate, freq_offset)
    s = bench.script
    first = bench.gate(PATTERN, samples=4300, gap_cycles=1500)
    infos = noisy_stream_gates(bench, count, samples, noise)
    stimulus = Detector().stimulus(bench)
    if own_taps:
        setups = [GATE_TAPS[k % len(GATE_TAPS)] for k in range(count)]
    else:
        setups = [channel_taps(bench, stimulus, infos[:count])] * count
    spread = model_spread(bench, stimulus, infos[:count], setups)
    mode = Detector(*setups[0])
    mode.confirm(bench, [first], [data.gate_bits(bench, first, PATTERN)], modes=[NP])
    commit_model = commit_measure(bench, first, mode)
    post = capture_post(infos[:count], bench)

    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(60)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    if own_taps:
        s.setup({"NP_TAPS": scr.np_taps_word(*setups[0])})
        s.wr("CONTROL", 1)
    s.push(data.stream_descriptor(count, errors=True, cookie=STREAM_COOKIE))
    if own_taps:
        push_gate_measure(s, 0)
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model, mode=mode)
    s.comment("the capture starts once the commit gate's blocks have passed the probe")
    s.wait_line(first.fall_cycle + 500)
    s.push(data.scope_descriptor("equalized", "rise", 0, post, cookie=SCOPE_COOKIE))

    measures = []
    if own_taps:
        for k in range(count):
            if k + 1 < count:
                s.comment(f"taps of gate {k + 1} once gate {k} has committed its own")
                s.wait_line(infos[k].rise_cycle + 20)
                s.setup({"NP_TAPS": scr.np_taps_word(*setups[k + 1])})
                s.wr("CONTROL", 1)
                push_gate_measure(s, k + 1)
            s.ring(2 + k, infos[k].fall_cycle + RECORD_TIMEOUT)
            number = s.next_record()
            s.expect_head(number, "measure", "DONE", MEASURE_COOKIE + k, 0, 0)
            s.rec(number, scr.RESULT_DET_MODE, NP)
            s.rec(number, scr.RESULT_TAPS, scr.np_taps_word(*setups[k]))
            s.dump_record(number, f"gate_measure{k}.record")
            measures.append(k)

    stream_record = s.next_record()
    s.ring(stream_record + 1, infos[count - 1].fall_cycle + RECORD_TIMEOUT)
    s.expect_head(stream_record, "stream", "DONE", STREAM_COOKIE)
    s.expect_zero_counters(stream_record)
    s.dump_record(stream_record, "stream.record")
    beats = sum(len(bench.detected(info)) // 64 + 3 for info in infos[:count]) + 16
    s.dump_memory(STREAM_BASE, 4 * beats, "stream.dump")
    scope_record = s.next_record()
    s.ring(scope_record + 1, RECORD_TIMEOUT)
    data.expect_data_record(s, scope_record, "scope", "DONE", SCOPE_COOKIE,
                            address=CAPTURE_BASE, length=2 * post,
                            results=[0, post, None, None, None])
    s.dump_memory(CAPTURE_BASE, post // 2, "capture.dump")
    s.rd("STATUS", 0, 0xF)
    s.wait_play()

    plan = {"levels": list(checker.target_levels("epr4", bench.setup)),
            "setup": dataclasses.asdict(bench.setup), "taps": [list(t) for t in setups],
            "measure_bits": GATE_MEASURE_BITS if own_taps else 0, "measures": measures}
    with open(os.path.join(build_dir, PLAN), "w") as handle:
        json.dump(plan, handle, indent=1)
    open(os.path.join(build_dir, "check"), "w").close()
    bench.notes.update(noise=noise, taps=setups, post=post, model_spread=spread,
                       samples=[len(bench.detected(info)) for info in infos[:count]])
    return finish(bench, build_dir)


def commit_measure(bench, first, mode):
    """Setup, windows and the NP measure that commits them in the first gate, ending DONE there."""
    bits = bench.checked_per_gate(PATTERN, "epr4", [first])[0] // 2
    model = bench.measure_model(PATTERN, "epr4", bits, [first])
    bench.start(extra=mode.registers())
    windows(bench)
    mode.push_commit(bench, PATTERN, "epr4", bits, 0x0C00)
    return model


def push_gate_measure(s, k):
    words = scr.measure_words(PATTERN, "epr4", GATE_MEASURE_BITS, adapt=False, mode="np")
    s.push(scr.descriptor("measure", words, commit=True, cookie=MEASURE_COOKIE + k))


NOISY_STREAMS = {
    "np_noise_gates_high_fast": (3.6,   0.002, CAPTURED_GATES, GATE_BITS, False),
    "np_noise_gates_low_slow":  (1.92, -0.002, CAPTURED_GATES, GATE_BITS, False),
    "np_noise_long_high_fast":  (3.6,   0.002, 1, LONG_CAPTURED_BITS, False),
    "np_noise_long_low_slow":   (1.92, -0.002, 1, LONG_CAPTURED_BITS, False),
    "np_noise_taps_high_fast":  (3.6,   0.002, CAPTURED_GATES, GATE_BITS, True),
    "np_noise_taps_low_slow":   (1.92, -0.002, CAPTURED_GATES, GATE_BITS, True),
}
test_table(noisy_stream_case, NOISY_STREAMS)


# ---------------------------------------------------------------------------
# Check after the run
# ---------------------------------------------------------------------------
def record_value(words, index):
    return words[index] | ((words[index + 1] & 0xFFFF) << 32)


def judge_stream_record(errors, record, gates, used):
    if record is None or None in record[56:63]:
        errors.append("stream record not in memory")
        return
    total = sum(len(gate[0]) for gate in gates)
    if record_value(record, 59) != total:
        errors.append(f"stream record counts {record_value(record, 59)} bits, trailers {total}")
    if record[61] != len(gates) or record[62] != used:
        errors.append(f"stream record gates {record[61]} beats {record[62]}, memory holds "
                      f"{len(gates)} gates in {used} beats")
    if record[58] != 16 * used:
        errors.append(f"stream LENGTH {record[58]}, {16 * used} bytes written")
    if record[56] | ((record[57] & 0xFF) << 32) != STREAM_BASE:
        errors.append(f"stream ADDRESS {record[57]:02x}{record[56]:08x}")


def judge_measure(errors, run_dir, k, setup, bits, decided):
    """Counters of gate k's measure against the checker over the gate's decided bits."""
    words = scr.read_image(os.path.join(run_dir, f"gate_measure{k}.record"))
    if words is None or None in words[:64]:
        errors.append(f"measure of gate {k}: record not in memory")
        return
    model = checker.Measure(setup, PATTERN, "epr4", bits)
    model.gate(decided)
    wrong = []
    for name in DECISION_COUNTERS:
        seen = record_value(words, 4 + 2 * checker.COUNTER[name])
        if seen != model.counter(name) & checker.COUNTER_MAX:
            wrong.append(f"{name} {seen} (model {model.counter(name)})")
    if model.status != "DONE":
        errors.append(f"measure of gate {k}: the model's measure ends {model.status} in its gate")
    if wrong:
        errors.append(f"measure of gate {k}: " + ", ".join(wrong))
    print(f"check: measure of gate {k}: CHECKED {model.counter('CHECKED')} ERRORS "
          f"{model.counter('ERRORS')}, {len(wrong)} counters differ")


def check_noisy_stream(gen_dir, run_dir):
    """Every streamed bit and error flag against the model's decisions on the captured y.

    Gate k's y starts in the capture after the blocks of the gates before
    it, a gate of N samples taking N // 8 + 1 probe cycles.
    """
    errors = []
    with open(os.path.join(gen_dir, PLAN)) as handle:
        plan = json.load(handle)
    levels = tuple(plan["levels"])
    fields = dict(plan["setup"])
    fields["custom_target"] = tuple(fields["custom_target"])
    setup = checker.Setup(**fields)
    setups = [tuple(t) for t in plan["taps"]]
    words = scr.read_image(os.path.join(run_dir, "stream.dump"))
    gates, used = parse_stream(words)
    samples = captured_samples(scr.read_image(os.path.join(run_dir, "capture.dump")))
    if len(gates) != len(setups):
        errors.append(f"stream holds {len(gates)} gates, {len(setups)} expected")
    if any(w is not None for w in words[4 * used:]):
        errors.append("words written after the last trailer")
    judge_stream_record(errors, scr.read_image(os.path.join(run_dir, "stream.record")), gates,
                        used)

    start = 0
    for k, ((bits, flags, trailer, filled), taps) in enumerate(zip(gates, setups)):
        count = len(bits)
        y = samples[start:start + count]
        if len(y) < count or None in y:
            errors.append(f"gate {k}: the capture does not hold its {count} samples")
            break
        y = np.asarray(y, dtype=np.int64)
        if trailer[1] or trailer[2] != k:
            errors.append(f"gate {k}: trailer flags {trailer[1]} number {trailer[2]}")
        if not filled:
            errors.append(f"gate {k}: partial last beat not filled with zeros")

        def decided_with(pair):
            return npml.npml_detect(y, levels, pair[0] / npml.TAP_UNIT, pair[1] / npml.TAP_UNIT,
                                    exact=True)

        decided = decided_with(taps)
        expected_flags = decision_flags(setup, decided)
        wrong_bits = np.nonzero(decided != bits)[0]
        wrong_flags = np.nonzero(expected_flags != flags)[0]
        others = {"ml": decided_with((0, 0))}
        for j in (k - 1, k + 1):
            if 0 <= j < len(setups) and setups[j] != taps:
                others[f"taps of gate {j}"] = decided_with(setups[j])
        spread = {name: int(np.sum(other != decided)) for name, other in others.items()}
        print(f"check: gate {k} taps {taps[0]} {taps[1]}: {count} bits, {len(wrong_bits)} bits "
              f"and {len(wrong_flags)} flags differ from the model, "
              f"{int(expected_flags.sum())} flags set, other decisions differ in {spread}")
        if len(wrong_bits) or len(wrong_flags):
            first = min(list(wrong_bits[:1]) + list(wrong_flags[:1]))
            seen = {name: int(np.sum(other != bits)) for name, other in others.items()}
            errors.append(f"gate {k} (taps {taps[0]} {taps[1]}): {len(wrong_bits)} of {count} "
                          f"bits and {len(wrong_flags)} error flags differ from the model's "
                          f"decisions on the captured y, first at bit {first}, and the "
                          f"streamed bits differ from the other decisions in {seen}")
        for name, value in spread.items():
            if value == 0:
                errors.append(f"gate {k}: decisions with {name} equal those with taps {taps}, "
                              "so the gate cannot tell them apart")
        if k in plan["measures"]:
            judge_measure(errors, run_dir, k, setup, plan["measure_bits"], decided)
        start += 8 * (count // 8 + 1)
    return errors


for _name in NOISY_STREAMS:
    check(_name)(check_noisy_stream)
