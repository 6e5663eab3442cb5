# ---------------------------------------------------------------------------
# cases_ctx.py  Top-level tests of a short gate before a committing gate
# ---------------------------------------------------------------------------

import json
import os
from dataclasses import asdict, replace

import numpy as np

import channel
import checker
import data
import script as scr
from bench import Bench, RECORD_TIMEOUT
from cases import check, finish, test_table
from cases_data import check_streams, expect_streams, parse_stream, stream_spec, windows

# Second sync mark, far from the first and from the preamble
MARK_B = 0xE3592B4F

# Cycles from a measure's ending bit at the ADC to its end at the statistics
# unit. The interface does not give this latency, so the value lies in the
# span that abort_measure_end sweeps, and the tests log CHECKED at the short
# gate's rise to show that the first measure still counts there.
END_LATENCY = 292

# Cycles after the short gate's rise at which the first measure should end
END_AFTER_RISE = 24

PATTERN_ONE = "prbs7"
PATTERN_TWO = "prbs9"


# ---------------------------------------------------------------------------
# Setups and media
# ---------------------------------------------------------------------------
def setups(kind, base):
    """Setup A of the first measure and setup B that the second commits."""
    first = replace(base, verify_len=8)
    if kind == "sync":
        second = replace(first, sync_mark=MARK_B, sync_start=200, sync_length=160,
                         verify_len=40)
    else:
        first = replace(first, event_gap=2, slip_window=64, slip_threshold=1)
        second = replace(first, event_gap=12, slip_window=512, slip_threshold=6,
                         lock_fail_bits=60000)
    return first, second


def checker_values(bench, setup):
    saved = bench.setup
    bench.setup = setup
    values = bench.checker_registers()
    bench.setup = saved
    return values


def short_flips(kind, samples):
    """Single flips in the short gate's data, checked under setup A.

    In the checker case the first flips lie within one slip window, so
    setup A loses lock there and setup B does not.
    """
    if samples < 300:
        return (28, 31, 34, 44) if kind == "stats" else (28, 36, 44)
    if kind == "stats":
        return (60, 63, 66, 150, 153, 240)
    return (60, 120, 180, 240)


def whole_flips(kind):
    """Flips in the first half of the whole gate's data."""
    if kind == "stats":
        return (300, 304, 308, 700, 703, 1100, 1106, 1112, 1500)
    return (300, 700, 1100, 1500)


def ending_bits(bench, info, pattern, setup, line):
    """Checked bits after which a measure over info ends about at line."""
    probe = checker.Measure(setup, pattern, info.target, 0, user=bench.user)
    result = probe.gate(bench.detected(info))
    positions = np.nonzero(result.checked_mask)[0]
    times = bench.track.bit_times()
    lines = times[info.data_bit + positions] // channel.LANES + END_LATENCY
    bits = int(np.searchsorted(lines, line, side="right"))
    if bits <= 0 or bits >= len(positions):
        raise RuntimeError(f"no checked bit of the first gate ends near line {line}")
    return bits


def judge_none(build_dir, gate, length):
    """Moves the stream check's first judged bit of a gate past its end."""
    path = os.path.join(build_dir, "streams.npz")
    stored = dict(np.load(path))
    stored[f"judge{gate}"] = np.array([length])
    np.savez(path, **stored)


def checker_flags(detected, setup, pattern):
    """Error flags of the checker over a gate's detected bits, and the mark."""
    model = checker.Measure(setup, pattern, "epr4", 0)
    result = model.gate(np.asarray(detected, dtype=np.uint8))
    flags = np.zeros(len(detected), dtype=np.uint8)
    if result.sync_index is not None:
        first = result.sync_index + 32
        flags[first:first + result.data_bits] = result.error_mask[:result.data_bits]
    return flags, result.sync_index


# ---------------------------------------------------------------------------
# Test
# ---------------------------------------------------------------------------
def short_commit_case(build_dir, kind, short_samples, opening_gap=64):
    """A short gate of measure M1, then 64 cycles later a gate that M2 commits.

    M1 commits setup A at its first, whole gate and reaches its bits late in
    that gate, so it still owns the short gate at its rise and ends before
    the gate after it, which M2 owns and at which M2 commits setup B. Its
    end falls before the short gate's first block reaches the statistics
    unit, so the short gate is counted by no measure. A stream owns the
    short gate and the whole gate, and its error flags show that the short
    gate was synchronized and checked with setup A. opening_gap is the gap
    in cycles between the first gate and the short gate.
    """
    bench = Bench(rate=1.92, pw50=2.0, freq_offset=-0.002)
    first_setup, second_setup = setups(kind, bench.setup)
    bench.setup = first_setup
    s = bench.script
    preamble = 64 if short_samples < 300 else 256
    mark_two = MARK_B if kind == "sync" else True

    opening = bench.gate(PATTERN_ONE, samples=4600, gap_cycles=opening_gap,
                         edits=[("flip", p, 1) for p in (500, 800, 1100)])
    short = bench.gate(PATTERN_ONE, samples=short_samples, preamble=preamble, gap_cycles=64,
                       edits=[("flip", p, 1) for p in short_flips(kind, short_samples)])
    whole = bench.gate(PATTERN_TWO, samples=4300, gap_cycles=1500, sync=mark_two,
                       edits=[("flip", p, 1) for p in whole_flips(kind)])

    bits_one = ending_bits(bench, opening, PATTERN_ONE, first_setup,
                           short.rise_cycle + END_AFTER_RISE)
    model_one = bench.measure_model(PATTERN_ONE, "epr4", bits_one, [opening, short, whole],
                                    setup=first_setup)
    bits_two = bench.checked_per_gate(PATTERN_TWO, "epr4", [whole], setup=second_setup)[0] // 2
    model_two = bench.measure_model(PATTERN_TWO, "epr4", bits_two, [whole], setup=second_setup)
    if model_one.status != "DONE" or model_one.counter("GATES") != 1:
        raise RuntimeError(f"M1 ends {model_one.status} after {model_one.counter('GATES')} gates")
    if model_two.status != "DONE" or model_two.gates[0].sync_index is None:
        raise RuntimeError(f"M2 ends {model_two.status}")

    # Stream view of both gates. The short gate's flags are judged after the
    # run against its own detected bits, because it ends before the timing
    # has settled, so the stream check judges none of its bits.
    short_bits = data.gate_bits(bench, short, PATTERN_ONE, setup=first_setup)
    if short_bits.sync_index is None or not short_bits.error.any():
        raise RuntimeError("the short gate has no checked error under setup A")
    under_b = data.gate_bits(bench, short, PATTERN_ONE, setup=second_setup)
    if np.array_equal(under_b.error, short_bits.error):
        raise RuntimeError("setup B gives the short gate the same error flags")
    whole_bits = data.gate_bits(bench, whole, PATTERN_TWO, setup=second_setup)
    under_a = checker.find_sync(bench.detected(whole), first_setup)

    s.timeout(whole.fall_cycle + 100000)
    bench.start()
    windows(bench)
    bench.push_measure(PATTERN_ONE, "epr4", bits_one, cookie=0xC10, adapt=False)
    s.play()

    s.comment("M1 has committed setup A, setup B goes to the shadow copy for M2")
    s.wait_line(opening.rise_cycle + 20)
    s.rd("CONTROL", 0)
    s.setup(checker_values(bench, second_setup))
    s.wr("CONTROL", 1)
    s.push(data.stream_descriptor(2, errors=True, cookie=0xC1F))
    bench.push_measure(PATTERN_TWO, "epr4", bits_two, cookie=0xC11, adapt=False, commit=True)

    s.comment("M1 still counts at the short gate's rise, which commits nothing")
    s.wait_line(short.rise_cycle)
    s.live(checker.COUNTER["CHECKED"])
    s.wait_line(short.fall_cycle)
    s.rd("CONTROL", 1)
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_measure(model_one, 0xC10, "DONE")

    s.comment("M2 commits setup B at the whole gate")
    s.wait_line(whole.rise_cycle + 20)
    s.rd("CONTROL", 0)
    s.ring(2, whole.fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model_two, 0xC11, "DONE")
    s.ring(3, whole.fall_cycle + RECORD_TIMEOUT)
    expect_streams(bench, build_dir, [short_bits, whole_bits],
                   [stream_spec(count=2, record=2, cookie=0xC1F)])
    judge_none(build_dir, 0, len(short_bits.detected))
    s.rd("STATUS", 0, 0xF)
    s.wait_play()
    with open(os.path.join(build_dir, "short_gate.json"), "w") as handle:
        json.dump({"pattern": PATTERN_ONE, "own": asdict(first_setup),
                   "next": asdict(second_setup)}, handle)

    bench.notes.update(
        bits_one=bits_one, bits_two=bits_two,
        short_cycles=short.fall_cycle - short.rise_cycle,
        short_sync_a=short_bits.sync_index, short_sync_b=under_b.sync_index,
        short_flags_a=int(short_bits.error.sum()), short_flags_b=int(under_b.error.sum()),
        whole_sync_a=under_a, whole_sync_b=model_two.gates[0].sync_index,
        lock_loss_two=model_two.counter("LOCK_LOSS"),
        events_two=[model_two.counter(f"EVENT_{k + 1}") for k in range(4)])
    return finish(bench, build_dir)


# Short gates of 150 and 600 T-samples
#
# The 150 T-sample gates follow the first gate by 200 cycles, because with
# 64 the first gate's end, the short gate and the rise of the whole gate all
# lie within about 170 cycles, which short_commit_close runs on its own.
SHORT_COMMIT = {
    "short_commit_sync":      ("sync", 150, 200),
    "short_commit_sync_600":  ("sync", 600),
    "short_commit_stats":     ("stats", 150, 200),
    "short_commit_stats_600": ("stats", 600),
    "short_commit_close":     ("sync", 150, 64),
}
test_table(short_commit_case, SHORT_COMMIT)


def positions(flags):
    return [int(i) for i in np.nonzero(flags)[0]]


def check_short_commit(gen_dir, run_dir):
    """The stream as check_streams judges it, and the short gate's flags.

    The flags of the short gate must be those of the checker with setup A
    over the gate's streamed bits, which setup B must not give.
    """
    errors = check_streams(gen_dir, run_dir)
    with open(os.path.join(gen_dir, "short_gate.json")) as handle:
        plan = json.load(handle)
    own = checker.Setup(**plan["own"])
    following = checker.Setup(**plan["next"])
    words = scr.read_image(os.path.join(run_dir, "stream0.dump"))
    gates, _ = parse_stream(words, True)
    if not gates:
        return errors + ["short gate: not in the stream region"]
    bits, flags = gates[0][0], gates[0][1]
    expected, mark = checker_flags(bits, own, plan["pattern"])
    other, other_mark = checker_flags(bits, following, plan["pattern"])
    seen = positions(flags)
    print(f"check: short gate mark {mark} under setup A, {other_mark} under setup B; flags "
          f"seen {seen}, setup A {positions(expected)}, setup B {positions(other)}")
    if mark is None or np.array_equal(expected, other):
        errors.append("short gate: its streamed bits do not tell setup A from setup B")
    if not np.array_equal(flags, expected):
        which = " (those of setup B)" if np.array_equal(flags, other) else ""
        errors.append(f"short gate: error flags at {seen}{which}, setup A gives "
                      f"{positions(expected)}")
    return errors


for _name in SHORT_COMMIT:
    check(_name)(check_short_commit)
