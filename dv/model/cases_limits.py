# ---------------------------------------------------------------------------
# cases_limits.py  Top-level tests of gate spacing, abort and gain limits
# ---------------------------------------------------------------------------

import os

import numpy as np

import calibrate
import channel
import checker
import data
import gating
import npml
import script as scr
from bench import Bench, RECORD_TIMEOUT, nco_step
from cases import check, expect_abort, finish, test, test_table
from cases_ctx import END_LATENCY
from cases_data import (STREAM_BASE, STREAM_PREAMBLE, check_streams, commit_gate, data_bench,
                        expect_streams, stream_spec)
from cases_np_modes import decide, model_error, model_y

STATUS_GATE = 0x10
IRQ_OVERFLOW = 1 << 1
ABORTS_HELD = 4

# Rates and media speed of the gate spacing tests
FAST = (3.6, 0.002)
SLOW = (1.92, -0.002)
SECOND_GATE_CYCLES = 260
FLIP_SHARES = (0.45, 0.8)


# ---------------------------------------------------------------------------
# Gates as the instance sees them
# ---------------------------------------------------------------------------
def instance_gates(bench, infos, pattern="prbs15"):
    """Checker output of every gate the instance forms over the written sectors.

    Each gate of the instance lies inside the read gate of one sector, and
    a sector whose read gate forms no gate streams nothing.
    """
    spans = gating.instance_spans(bench.track)
    gates = []
    for info in infos:
        inside = [(r, f) for r, f in spans if info.rise_cycle <= r < info.fall_cycle]
        for rise, fall in inside:
            seen = gating.instance_info(bench, info, rise, fall)
            gates.append((seen, data.gate_bits(bench, seen, pattern)))
    return gates


def judge_from_care(build_dir, gates):
    """A gate without judged bits has only its count and trailer judged."""
    path = os.path.join(build_dir, "streams.npz")
    stored = dict(np.load(path))
    for k, gate in enumerate(gates):
        if not gate.care.any():
            stored[f"judge{k}"] = np.array([len(gate.detected)])
    np.savez(path, **stored)


def flip_edits(samples, preamble):
    data_bits = int(samples) - preamble - channel.SYNC_BITS
    return [("flip", int(share * data_bits), 1) for share in FLIP_SHARES
            if share * data_bits > 100]


def sector_after(bench, pattern, rise, cycles, preamble, **options):
    """A sector whose read gate rises at `rise`, its preamble as close as the last allows."""
    for lead in range(16, -64, -1):
        try:
            return bench.gate(pattern, cycles=cycles, rise_cycle=rise, preamble=preamble,
                              lead=lead, **options)
        except ValueError:
            continue
    raise RuntimeError(f"no room for a sector rising at cycle {rise}")


# ---------------------------------------------------------------------------
# Short gaps between two gates
# ---------------------------------------------------------------------------
def gap_short_case(build_dir, rate, freq_offset, first_cycles, gap):
    """A stream of two gates, the second rising `gap` cycles after the first falls.

    The instance opens the second gate only once its gate has been low for
    eight cycles, so the T-samples of the read gate before then belong to
    no gate. The second sector's preamble holds 320 bits from that rise on.
    """
    bench = data_bench(rate, freq_offset)
    s = bench.script
    first, commit_model = commit_gate(bench)
    period = bench.config.bit_period
    one = bench.gate("prbs15", cycles=first_cycles, preamble=STREAM_PREAMBLE,
                     edits=flip_edits(first_cycles * channel.LANES / period, STREAM_PREAMBLE),
                     gap_cycles=gap)
    rise = one.fall_cycle + gap
    late = max(0, one.fall_cycle + gating.LOW_CYCLES - rise)
    preamble = STREAM_PREAMBLE + int(np.ceil(late * channel.LANES / period))
    samples = SECOND_GATE_CYCLES * channel.LANES / period
    two = sector_after(bench, "prbs15", rise, SECOND_GATE_CYCLES, preamble,
                       edits=flip_edits(samples - preamble, 0), gap_cycles=1500)
    seen = instance_gates(bench, [one, two])
    if len(seen) != 2:
        raise RuntimeError(f"the instance forms {len(seen)} gates, 2 expected")
    gates = [gate for _, gate in seen]
    model = data.StreamModel(errors=True, gates=2)
    for gate in gates:
        model.gate(gate)

    s.timeout(two.fall_cycle + 200000)
    s.axi_ready(60)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(2, errors=True, cookie=0x5A1))
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_measure(commit_model, 0x0C00, "DONE")
    s.comment("STATUS.GATE low between the read gates until the gate has been low eight cycles")
    if late >= 4:
        s.wait_line(one.fall_cycle + late // 2 + 2)
        s.add("rd_now", scr.hex_word(scr.REG["STATUS"]), scr.hex_word(0, 32),
              scr.hex_word(STATUS_GATE, 32), scr.OKAY)
    s.wait_line(seen[1][0].rise_cycle + 40)
    s.add("rd_now", scr.hex_word(scr.REG["STATUS"]), scr.hex_word(STATUS_GATE, 32),
          scr.hex_word(STATUS_GATE, 32), scr.OKAY)
    s.ring(2, two.fall_cycle + RECORD_TIMEOUT)
    expect_streams(bench, build_dir, gates, [stream_spec(count=2, cookie=0x5A1)])
    s.rd("STATUS", 0, 0xF)
    s.wait_play()
    bench.notes.update(read_gate_rise=rise, gate_rise=seen[1][0].rise_cycle,
                       bits=[len(g.detected) for g in gates],
                       errors=[int(g.error.sum()) for g in gates], beats=model.beats)
    return finish(bench, build_dir)


GAP_SHORT = {
    "gap_short_1":    FAST + (125, 1),
    "gap_short_4":    FAST + (107, 4),
    "gap_short_7":    FAST + (129, 7),
    "gap_short_8":    FAST + (118, 8),
    "gap_short_slow": SLOW + (125, 1),
}
test_table(gap_short_case, GAP_SHORT)
for _name in GAP_SHORT:
    check(_name)(check_streams)


# ---------------------------------------------------------------------------
# Gates rising every 40 cycles on constant input
# ---------------------------------------------------------------------------
RISES = 12
RISE_CYCLES = 40


def free_count(cycles, step):
    """T-instants of a gate of `cycles` cycles with the NCO free-running from its first sample."""
    span = cycles * channel.LANES * (1 << 28)
    return -(-span // step)


def gap_rises_case(build_dir, high):
    """A stream of twelve gates rising every 40 cycles, high `high` cycles each.

    The input is zero from before the first of them, so no window of the
    zero-phase start has a tone, the loop sees no error and the NCO
    free-runs from each gate's first sample. Each gate then streams as many
    bits as its T-instants, and no bit is checked, so every flag is zero.
    """
    bench = data_bench(*FAST[:1], freq_offset=0.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    stimulus, _ = channel.build_stimulus(bench.track)
    start = first.fall_cycle + 1500
    rises = [start + RISE_CYCLES * k for k in range(RISES)]
    total = rises[-1] + high + 1500
    samples = np.zeros(total * channel.LANES, dtype=np.int16)
    samples[:len(stimulus.samples)] = stimulus.samples
    samples[(first.fall_cycle + 300) * channel.LANES:] = 0
    gate = np.zeros(total, dtype=np.uint8)
    gate[:len(stimulus.gate)] = stimulus.gate
    for rise in rises:
        gate[rise:rise + high] = 1
    bench.stimulus_override = channel.Stimulus(samples=samples, gate=gate,
                                               index=np.zeros(total, dtype=np.uint8),
                                               valid=np.ones(total, dtype=np.uint8))
    spans = [span for span in gating.gate_spans(gating.instance_gate(gate)) if span[0] >= start]
    step = nco_step(bench.config.rate_gbps)
    counts = [free_count(fall - rise, step) for rise, fall in spans]

    s.timeout(total + 100000)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(len(spans), errors=True, cookie=0x5B1))
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_measure(commit_model, 0x0C00, "DONE")
    s.ring(2, total + RECORD_TIMEOUT)
    number = s.next_record()
    s.expect_head(number, "stream", "DONE", 0x5B1)
    s.expect_zero_counters(number)
    s.rec(number, data.RECORD_RESULT + 2, len(spans))
    s.dump_memory(STREAM_BASE, 4 * (sum(counts) // 64 + 64), "rises.dump")
    s.wait_play()
    np.savez(os.path.join(build_dir, "rises.npz"), counts=np.array(counts))
    open(os.path.join(build_dir, "check"), "w").close()
    bench.notes.update(stream_gates=len(spans), spans=[f - r for r, f in spans], counts=counts)
    return finish(bench, build_dir)


def check_rises(gen_dir, run_dir):
    """Every gate's trailer at the count of its free-running T-instants, give or take one."""
    counts = [int(c) for c in np.load(os.path.join(gen_dir, "rises.npz"))["counts"]]
    words = scr.read_image(os.path.join(run_dir, "rises.dump"))
    errors = []
    beat = 0
    seen = []
    for number, count in enumerate(counts):
        found = None
        for bits in (count, count - 1, count + 1):
            at = beat + -(-bits // 64)
            trailer = words[4 * at:4 * at + 4]
            if trailer == [bits, 0, number, 0]:
                found = (bits, at)
                break
        if found is None:
            errors.append(f"gate {number}: no trailer for {count - 1} to {count + 1} bits")
            break
        bits, at = found
        flags = words[4 * beat:4 * at]
        if any(w is None for w in flags) or any(flags[4 * b + 2] or flags[4 * b + 3]
                                                for b in range(at - beat)):
            errors.append(f"gate {number}: error flags set or beats missing")
        seen.append(bits)
        beat = at + 1
    if not errors and any(w is not None for w in words[4 * beat:]):
        errors.append("words written after the last trailer")
    print(f"check: trailers count {seen}, model {counts}")
    return errors


test_table(gap_rises_case, {"gap_rises_36": (36,), "gap_rises_32": (32,)})
check("gap_rises_36")(check_rises)
check("gap_rises_32")(check_rises)


# ---------------------------------------------------------------------------
# Gates at the spacing limit
# ---------------------------------------------------------------------------
@test
def gap_limit(build_dir):
    """Gates of random length, each low eight cycles or rising 40 after the last.

    Every gate obeys the spacing rule, so the instance forms each one as
    i_read_gate draws it. Gates too short for the preamble's settling are
    judged by their count and trailer only.
    """
    rng = np.random.default_rng(40)
    bench = data_bench(*FAST)
    s = bench.script
    first, commit_model = commit_gate(bench)
    period = bench.config.bit_period
    rise = first.fall_cycle + 1500
    infos = []
    for k in range(14):
        cycles = int(rng.choice([20, 26, 32])) if k % 3 == 1 else int(rng.integers(60, 160))
        gap = max(gating.LOW_CYCLES, RISE_CYCLES - cycles)
        samples = cycles * channel.LANES / period
        fits = samples > STREAM_PREAMBLE + 48 + channel.SYNC_BITS + 32
        preamble = STREAM_PREAMBLE if fits else 64
        infos.append(bench.gate("prbs15", cycles=cycles, rise_cycle=rise, preamble=preamble,
                                ends_in_preamble=not fits, gap_cycles=gap, tail_bits=8,
                                edits=flip_edits(samples, preamble) if fits else ()))
        rise += cycles + gap
    seen = instance_gates(bench, infos)
    spans = [(info.rise_cycle, info.fall_cycle) for info in infos]
    if [(g.rise_cycle, g.fall_cycle) for g, _ in seen] != spans:
        raise RuntimeError("the gates at the limit are not formed as drawn")
    gates = [gate for _, gate in seen]

    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(60)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(len(gates), errors=True, cookie=0x5C1))
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_measure(commit_model, 0x0C00, "DONE")
    s.ring(2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_streams(bench, build_dir, gates, [stream_spec(count=len(gates), cookie=0x5C1)])
    judge_from_care(build_dir, gates)
    s.wait_play()
    bench.notes.update(cycles=[f - r for r, f in spans], bits=[len(g.detected) for g in gates])
    return finish(bench, build_dir)


check("gap_limit")(check_streams)


# ---------------------------------------------------------------------------
# Abort limit
# ---------------------------------------------------------------------------
@test
def abort_refused(build_dir):
    """Aborts behind a record that waits for ring space, the one beyond four refused.

    The DESC_ERROR record fills the one-record ring. The first abort's own
    record is handed to the record writer, which waits for space, and the
    next four stay counted, so the sixth is refused. Each RING_RD step lets
    one record through, and a counted abort is released as its record is
    handed over.
    """
    bench = Bench()
    s = bench.script
    s.timeout(400000)
    bench.start(slots=1)
    s.wr("IRQ_ENABLE", IRQ_OVERFLOW)
    s.push(scr.descriptor(0, cookie=0x6E0))
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_plain(0, "DESC_ERROR", 0x6E0, 1)

    s.comment("one abort handed over and four counted, the sixth refused")
    for k in range(ABORTS_HELD + 1):
        bench.push_abort(0x6A0 + k)
        s.print(f"abort {k + 1} answered")
    s.rd("IRQ_STATUS", 0, IRQ_OVERFLOW)
    s.rd("STATUS", 0x40, 0x40)
    s.push(scr.descriptor("abort", cookie=0x6AF), scr.SLVERR)
    s.print("abort 6 answered")
    s.rd("IRQ_STATUS", IRQ_OVERFLOW, IRQ_OVERFLOW)
    s.idle(2)
    s.irq(1)
    s.wr("IRQ_STATUS", IRQ_OVERFLOW)
    s.rd("QUEUE_STATUS", 0x200)
    s.idle(200)
    s.rd("RING_WR", 1)

    s.comment("records follow one slot at a time, in order")
    s.wr("RING_RD", 1)
    s.ring(2, RECORD_TIMEOUT)
    expect_abort(bench, 0x6A0)
    s.comment("the released place takes another abort")
    s.idle(50)
    bench.push_abort(0x6B0)
    for number in range(2, ABORTS_HELD + 3):
        s.wr("RING_RD", number)
        s.ring(number + 1, RECORD_TIMEOUT)
        s.idle(100)
        s.rd("RING_WR", number + 1)
        cookie = 0x6A0 + number - 1 if number <= ABORTS_HELD + 1 else 0x6B0
        expect_abort(bench, cookie)
    s.wr("RING_RD", ABORTS_HELD + 3)
    s.idle(400)
    s.rd("RING_WR", ABORTS_HELD + 3)
    s.rd("STATUS", 0, 0x4F)
    s.rd("IRQ_STATUS", 0, IRQ_OVERFLOW)
    s.nowrite(scr.RING_BASE + scr.RECORD_BYTES, scr.RECORD_BYTES)
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Target gain beyond the sample range
# ---------------------------------------------------------------------------
# Share of the detector's clipped level that the taps aim at. At the full
# level the front end's 10-bit output clips on the data of a PR4 channel at
# 1.92 Gb/s and the model no longer decides every bit as written.
CLIPPED_AIM = 0.6

# The MM error grows with the product of slicer level and sample, and at the
# clipped levels it is about eight times that of EPR4 at the reset gain, so
# the loop gains are lowered by 2^-3 to keep the loop's designed bandwidth.
LOOP_SHIFT = 3


def clipped_levels(target, setup, aim=CLIPPED_AIM):
    """Target whose smallest nonzero level reaches `aim` of the detector's clipped level.

    The detector rounds every level to a step of 8 and clips it to 63
    steps. Where the gain takes a level beyond that, every nonzero level is
    decided as 63 steps, so the taps are aimed at the levels scaled to put
    the smallest nonzero one near it, and the larger ones saturate the
    equalizer output.
    """
    levels = checker.target_levels(target, setup)
    index = np.arange(8, 16)
    raw = np.abs(sum(g * (2 * ((index >> (3 - j)) & 1) - 1) for j, g in enumerate(levels)))
    if (int(raw.max()) + 4) >> 3 <= npml.Y_LIMIT:
        return tuple(levels)
    scale = aim * 8 * npml.Y_LIMIT / int(raw[raw > 0].min())
    return tuple(int(round(g * min(scale, 1.0))) for g in levels)


def lowered_loop_gains(shift):
    """TR_GAIN at its reset value with each of the four gains lowered by 2^-shift."""
    value = scr.SETUP_RESET["TR_GAIN"]
    for field in range(4):
        value += shift << (8 * field)
    return value


def target_gain_case(build_dir, target, gain, rate, freq_offset=0.0, pw50=None, aim=CLIPPED_AIM,
                     data_bits=2500, pattern="prbs9"):
    """A measure with TARGET_GAIN beyond the sample range, taps fixed at the clipped levels.

    The detector takes levels clipped to the sample range, and the error
    stage and the timing slicer clip the levels of the full gain to the
    equalizer output range. The model confirms that its bit-exact detector
    decides every bit of the gate as written, and the counters follow, with
    ENERGY from the clipped yhat and MSE within a quarter of the model's
    sum. With a frequency offset the zero-phase start leaves a residual
    step error that only the loop takes out, and the gate is long enough
    for a loop without error to slip or lose lock in it.
    """
    setup = checker.Setup(custom_target=(96, 32, -96, -32), target_gain=gain)
    if pw50 is None:
        pw50 = 2.0 if rate < 2.5 else 2.5
    bench = Bench(rate=rate, pw50=pw50, target=target, setup=setup, freq_offset=freq_offset)
    aimed = clipped_levels(target, setup, aim)
    bench._calibration[target] = calibrate.calibrate(bench.config, aimed)
    s = bench.script
    info = bench.gate(pattern, samples=data_bits + 256 + 48 + channel.SYNC_BITS,
                      gap_cycles=1500)
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    gate = data.gate_bits(bench, info, pattern)
    y = model_y(bench, stimulus, info)
    decided = decide(bench, info, y, (0, 0))
    bits = bench.checked_per_gate(pattern, target, [info])[0] - 200
    model = bench.measure_model(pattern, target, bits, [info])
    judged = np.nonzero(gate.care)[0]
    judged = judged[judged < gate.sync_index + 32 + model.gates[0].end + 64]
    wrong = int(np.sum(decided[judged] != gate.detected[judged]))
    if wrong:
        raise RuntimeError(f"the model decides {wrong} bits otherwise at gain {gain}")
    e = model_error(bench, info, y, gate)
    checked = np.nonzero(gate.checked)[0][:bits]
    mse = int(np.sum(e[checked] ** 2))

    s.timeout(info.fall_cycle + 100000)
    bench.start(extra={"TR_GAIN": lowered_loop_gains(LOOP_SHIFT)})
    bench.push_measure(pattern, target, bits, cookie=0x7C0, adapt=False)
    s.play()
    s.ring(1, info.fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model, 0x7C0, "DONE",
                         ranges={"MSE": (int(0.75 * mse), int(1.25 * mse) + 1)})
    s.wait_play()
    bench.notes.update(aimed=aimed, bits=bits, energy=model.counter("ENERGY"), mse=mse)
    return finish(bench, build_dir)


test_table(target_gain_case, {
    "target_gain_high": ("pr4", 593, 1.92),
    "target_gain_epr4": ("epr4", 700, 1.92),
})

# Readback 0.2 % off the nominal rate over a long gate. PR4 at 3.6 Gb/s runs
# on PW50/T = 2.0 with the taps at the full clipped level, because at that
# density a level well below the detector's leaves too little margin.
TRACK_BITS = 40000
test_table(target_gain_case, {
    "target_gain_track_pr4_high_fast":  ("pr4",  593, 3.6,   0.002, 2.0, 1.0,         TRACK_BITS),
    "target_gain_track_pr4_low_fast":   ("pr4",  593, 1.92,  0.002, 2.0, CLIPPED_AIM, TRACK_BITS),
    "target_gain_track_epr4_high_fast": ("epr4", 700, 3.6,   0.002, 2.5, CLIPPED_AIM, TRACK_BITS),
    "target_gain_track_epr4_low_slow":  ("epr4", 700, 1.92, -0.002, 2.0, CLIPPED_AIM, TRACK_BITS),
})


# ---------------------------------------------------------------------------
# LOCK_FAIL by bits, then an abort
# ---------------------------------------------------------------------------
LOCK_BITS = 291
ABORT_AFTER = 250


@test
def lock_fail_abort(build_dir):
    """A measure meets LOCK_FAIL at its 291st unlocked bit, and a later abort keeps it.

    The data are random, so the checker never locks. The abort is written
    about 250 cycles after the limit bit has left the checker, while the
    gate is still open, and must leave the record LOCK_FAIL with BITS at
    the limit.
    """
    setup = checker.Setup(custom_target=(96, 32, -96, -32), sync_fail=0, lock_fail=0,
                          no_progress=0, lock_fail_bits=LOCK_BITS)
    bench = Bench(rate=FAST[0], pw50=2.5, setup=setup)
    s = bench.script
    info = bench.gate("prbs15", samples=8000 + 256 + channel.SYNC_BITS + 16,
                      edits=[("burst", 0, 8000)], gap_cycles=1500)
    model = bench.measure_model("prbs15", "epr4", 0, [info])
    if model.status != "LOCK_FAIL" or model.counter("BITS") != LOCK_BITS:
        raise RuntimeError(f"the model ends {model.status} after {model.counter('BITS')} bits")
    limit = bench.track.bit_times()[info.data_bit + LOCK_BITS - 1] // channel.LANES
    line = int(limit) + END_LATENCY + ABORT_AFTER
    if line > info.fall_cycle - 200:
        raise RuntimeError("the abort falls after the gate")

    s.timeout(info.fall_cycle + 100000)
    bench.start()
    bench.push_measure("prbs15", "epr4", 0, cookie=0x7D0)
    s.play()
    s.wait_line(line)
    s.rd("STATUS", STATUS_GATE, STATUS_GATE)
    bench.push_abort(0x7D1)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_measure(model, 0x7D0, "LOCK_FAIL")
    expect_abort(bench, 0x7D1)
    s.wait_play()
    bench.notes.update(limit_cycle=int(limit), abort_line=line, fall=info.fall_cycle)
    return finish(bench, build_dir)
