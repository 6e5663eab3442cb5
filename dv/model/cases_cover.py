# ---------------------------------------------------------------------------
# cases_cover.py  Top-level tests for coverage holes
# ---------------------------------------------------------------------------

import channel
import checker
import data
import script as scr
from bench import CUSTOM_TARGET, DRAIN_CYCLES, RECORD_TIMEOUT, Bench
from cases import expect_abort, finish, test, user_pattern
from cases_average import (build_levels, level_samples, levels_for, plan_gates, push_average,
                           run_model, start_exact)
from cases_data import CAPTURE_BASE, commit_gate, data_bench, expect_commit

AVERAGE_CLIENT = 3
AVERAGE_BASE = 0x33_0000_0000
AVERAGE_WINDOW = 0x0001_0000
BUS_ERROR_FLAG = 0x2
SCOPE_PRE = 8
SCOPE_POST = 8
SCOPE_BATCH = 12

# Level of the level trigger on each probe. A bits-probe sample is 64 for a
# valid lane whose detected bit is 0 and 65 for a 1, so 65 rising is
# crossed in the preamble of every gate.
SCOPE_LEVEL = {"adc": 1, "frontend": 1, "interpolated": 1, "equalized": 1, "error": 1,
               "bits": 65, "timing": 1, "offset": 1}


def expect_ended(bench, opcode, status, cookie, flags=0, flags_mask=0xF07):
    number = bench.script.next_record()
    bench.script.expect_head(number, opcode, status, cookie, flags, flags_mask)
    return number


def average_window(bench):
    data.window_writes(bench.script, AVERAGE_CLIENT, AVERAGE_BASE, AVERAGE_WINDOW)


def committed_gates(bench, count):
    """The commit gate and count PRBS15 gates after it, played up to the commit record."""
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500) for _ in range(count)]
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    s.ring(1, first.fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    return first, infos


# ---------------------------------------------------------------------------
# Scope
# ---------------------------------------------------------------------------
@test
def cover_scope_matrix(build_dir):
    """Every probe with every trigger, each scope ending DONE with post samples from T0."""
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench, slots=64)
    plan = [(probe, trigger) for probe in data.PROBE for trigger in data.TRIGGER]
    edits = [("flip", 1500, 1), ("flip", 3000, 1)]
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=300, edits=edits)
             for _ in range(2 * len(plan) + 4)]
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    s.ring(1, first.fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    pushed = 0
    for start in range(0, len(plan), SCOPE_BATCH):
        batch = plan[start:start + SCOPE_BATCH]
        for k, (probe, trigger) in enumerate(batch):
            s.push(data.scope_descriptor(probe, trigger, SCOPE_PRE, SCOPE_POST,
                                         level=SCOPE_LEVEL[probe], position=2000,
                                         cookie=0x900 + start + k))
        pushed += len(batch)
        s.ring(1 + pushed, infos[-1].fall_cycle)
        for k, _ in enumerate(batch):
            number = bench.script.next_record()
            data.expect_data_record(s, number, "scope", "DONE", 0x900 + start + k,
                                    address=CAPTURE_BASE,
                                    results=[(0, SCOPE_PRE), SCOPE_POST, None, (0, 7), 0])
    bench.notes["scopes"] = len(plan)
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Aborts
# ---------------------------------------------------------------------------
@test
def cover_abort_armed(build_dir):
    """Every data command aborted while armed, and one of each queued behind them flushed.

    The gates played after the abort end on the 15th of the 16 detector
    engines, counted in 64-bit windows from the start of a gate.
    """
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    average_window(bench)
    for samples in (5000, 5030):
        bench.gate("prbs15", samples=samples, gap_cycles=300)
    s.timeout(first.fall_cycle + 200000)
    s.play()
    s.ring(1, first.fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.wait_line(first.fall_cycle + 100)
    s.push(scr.descriptor("average", [0 | (1 << 4), 1 | (1 << 16), 0, 0, 0], cookie=0xA00))
    s.push(data.scope_descriptor("adc", "rise", 64, 64, cookie=0xA01, wait_index=True))
    s.push(data.stream_descriptor(1, cookie=0xA02))
    s.push(data.histo_descriptor("adc", 1, cookie=0xA03))
    s.push(scr.descriptor("average", [0 | (1 << 4), 1 | (1 << 16), 0, 0, 0], cookie=0xA05))
    s.push(data.stream_descriptor(1, cookie=0xA06))
    s.push(data.histo_descriptor("adc", 1, cookie=0xA07))
    s.idle(100)
    s.rd("STATUS", 0xF, 0xF)
    s.rd("QUEUE_STATUS", 3, 0x1F)
    bench.push_abort(0xA04)
    s.ring(9, RECORD_TIMEOUT)
    for opcode, cookie in (("average", 0xA00), ("scope", 0xA01), ("stream", 0xA02),
                           ("histo", 0xA03)):
        expect_ended(bench, opcode, "ABORTED", cookie)
    for opcode, cookie in (("average", 0xA05), ("stream", 0xA06), ("histo", 0xA07)):
        expect_ended(bench, opcode, "FLUSHED", cookie)
    expect_abort(bench, 0xA04)
    s.rd("STATUS", 0, 0xF)
    s.wait_play()
    return finish(bench, build_dir)


@test
def cover_histo_aborts(build_dir):
    """A histo aborted between its gates and one aborted in its readout on a slow port."""
    bench = data_bench(3.0)
    s = bench.script
    first, infos = committed_gates(bench, 4)

    s.comment("abort between the gates of a histo")
    s.wait_line(first.fall_cycle + 100)
    s.push(data.histo_descriptor("adc", 3, cookie=0xA10))
    s.wait_line(infos[0].fall_cycle + 400)
    s.rd("STATUS", 0x8, 0x8)
    bench.push_abort(0xA11)
    s.ring(3, RECORD_TIMEOUT)
    expect_ended(bench, "histo", "ABORTED", 0xA10)
    expect_abort(bench, 0xA11)

    s.comment("abort in the readout, the port taking a beat on 2 % of cycles")
    s.push(data.histo_descriptor("adc", 1, cookie=0xA12))
    s.wait_line(infos[1].fall_cycle - 50)
    s.axi_ready(2)
    s.wait_line(infos[1].fall_cycle + 600)
    s.rd("STATUS", 0x8, 0x8)
    bench.push_abort(0xA13)
    s.axi_ready(100)
    s.ring(5, RECORD_TIMEOUT)
    expect_ended(bench, "histo", "ABORTED", 0xA12)
    expect_abort(bench, 0xA13)
    s.wait_play()
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Bus errors on data bursts
# ---------------------------------------------------------------------------
@test
def cover_bus_errors(build_dir):
    """An error response on the first data burst of a scope, a histo and a stream."""
    bench = data_bench(3.0)
    s = bench.script
    first, infos = committed_gates(bench, 4)
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    plan = [("scope on the ADC probe, gate rise trigger", "scope",
             data.scope_descriptor("adc", "rise", 64, 64, cookie=0xA20)),
            ("histo of the ADC over one gate", "histo",
             data.histo_descriptor("adc", 1, cookie=0xA21)),
            ("stream of one gate", "stream",
             data.stream_descriptor(1, cookie=0xA22))]
    previous = first
    for k, (comment, opcode, words) in enumerate(plan):
        s.wr("IRQ_STATUS", 0x3F)
        s.comment(comment)
        s.wait_line(previous.fall_cycle + 100)
        s.push(words)
        s.axi_error(0)
        s.ring(k + 2, infos[k].fall_cycle + RECORD_TIMEOUT)
        expect_ended(bench, opcode, "BUS_ERROR", 0xA20 + k, BUS_ERROR_FLAG, BUS_ERROR_FLAG)
        s.rd("IRQ_STATUS", 0x8, 0x8)
        previous = infos[k]
    s.wait_play()
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Measures
# ---------------------------------------------------------------------------
@test
def cover_pattern_targets(build_dir):
    """A measure with every pattern and every target, each DONE within its own gate."""
    user = user_pattern(777, seed=13)
    setup = checker.Setup(custom_target=CUSTOM_TARGET, user_len=len(user))
    bench = Bench(rate=2.4, pw50=2.2, user=user, setup=setup)
    s = bench.script
    plan = [(pattern, target) for pattern in checker.PATTERN_CODE
            for target in ("pr4", "epr4", "custom")]
    infos = [bench.gate(pattern, samples=4300, gap_cycles=1200, target=target)
             for pattern, target in plan]
    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start(target=plan[0][1])
    s.play()
    for k, ((pattern, target), info) in enumerate(zip(plan, infos)):
        bits = bench.checked_per_gate(pattern, target, [info])[0] // 2
        model = bench.measure_model(pattern, target, bits, [info])
        if k > 0:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES // 2)
            s.setup(bench.channel_registers(target))
            s.wr("CONTROL", 1)
        bench.push_measure(pattern, target, bits, cookie=0xB00 + k, adapt=k % 2 == 0,
                           commit=True)
        s.ring(k + 1, info.fall_cycle + RECORD_TIMEOUT)
        bench.expect_measure(model, 0xB00 + k, "DONE")
        bench.notes[f"measure_{k}"] = f"{pattern} {target} bits {bits}"
    s.wait_play()
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Averages
# ---------------------------------------------------------------------------
AVERAGE_LENGTHS = [150, 137, 171, 149, 160, 143, 155, 168]


def one_phase_average(seed):
    """Level gates of PRBS7 ending with the gate in which a one-phase average ends DONE."""
    plan = plan_gates(AVERAGE_LENGTHS, levels_for(len(AVERAGE_LENGTHS), seed))
    bench, infos, _ = build_levels({}, "prbs7", plan)
    model = run_model(bench, "prbs7", 1, 2, infos, level_samples)
    if model.status != "DONE":
        raise RuntimeError(f"model ends {model.status}, DONE intended")
    bench, infos, _ = build_levels({}, "prbs7", plan, len(model.gates))
    return bench, infos


@test
def cover_average_bus_error(build_dir):
    """A one-phase average whose first output burst has an error response ends BUS_ERROR."""
    bench, infos = one_phase_average(7)
    s = bench.script
    s.timeout(infos[-1].fall_cycle + 200000)
    start_exact(bench)
    s.wr("IRQ_STATUS", 0x3F)
    push_average(bench, "prbs7", 2, 1, cookie=0xC10)
    s.axi_error(0)
    s.play()
    s.ring(1, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_ended(bench, "average", "BUS_ERROR", 0xC10, BUS_ERROR_FLAG, BUS_ERROR_FLAG)
    s.rd("IRQ_STATUS", 0x8, 0x8)
    s.wait_play()
    return finish(bench, build_dir)


@test
def cover_average_abort_output(build_dir):
    """An average aborted while its output waits for a port that takes nothing."""
    bench, infos = one_phase_average(9)
    s = bench.script
    s.timeout(infos[-1].fall_cycle + 200000)
    start_exact(bench)
    push_average(bench, "prbs7", 2, 1, cookie=0xC20)
    s.axi_ready(0)
    s.play()
    s.wait_play()
    s.idle(6000)
    s.rd("STATUS", 1, 1)
    bench.push_abort(0xC21)
    s.axi_ready(100)
    s.ring(2, RECORD_TIMEOUT)
    expect_ended(bench, "average", "ABORTED", 0xC20)
    expect_abort(bench, 0xC21)
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Stream
# ---------------------------------------------------------------------------
@test
def cover_stream_abort_between(build_dir):
    """A stream of three gates aborted after its first gate, while no gate is open."""
    bench = data_bench(3.0)
    s = bench.script
    first, infos = committed_gates(bench, 3)
    s.wait_line(first.fall_cycle + 100)
    s.push(data.stream_descriptor(3, cookie=0xA30))
    s.wait_line(infos[0].fall_cycle + 600)
    s.rd("STATUS", 0x4, 0x14)
    bench.push_abort(0xA31)
    s.ring(3, RECORD_TIMEOUT)
    expect_ended(bench, "stream", "ABORTED", 0xA30)
    expect_abort(bench, 0xA31)
    s.wait_play()
    return finish(bench, build_dir)
