# ---------------------------------------------------------------------------
# cases_fit.py  Top-level tests of the zero-phase start's fit
# ---------------------------------------------------------------------------

import copy
import os

import numpy as np

import channel
import data
import script as scr
import timing_fit
from bench import RECORD_TIMEOUT, nco_step
from cases import check, finish, test
from cases_data import (CAPTURE_BASE, HISTO_BASE, STREAM_PREAMBLE, commit_gate, data_bench,
                        expect_commit, fixed_loops, push_scope_between, signed)

# Cycles from a window's last T-sample to the first T-sample its correction moves
SPANS = (timing_fit.SPAN_CYCLES,)

# Distance in T that every count decision of a gate keeps from its boundary
COUNT_MARGIN = 0.04

# Agreement in T of the first correction seen at the NCO phase with the model's
FIRST_CORRECTION_BOUND = 0.06

PROBE_SAMPLES = 1024
PLACEMENT_TRIES = 80
END_SLACKS = (0.5, 0.3, 0.7, 0.2, 0.8)


# ---------------------------------------------------------------------------
# Gates whose T-sample count the fit decides with margin
# ---------------------------------------------------------------------------
def fit_models(bench, info):
    """Fit of a gate for every span, keyed by span."""
    return {span: data.fit_instants(bench, info, span=span) for span in SPANS}


def settled_gate(bench, pattern, cycles, load=None, **kwargs):
    """A gate of about `cycles` cycles whose count the fit decides with margin.

    Each try places the gate's last T-instant another fraction of a T
    before its end, or makes the gate a cycle longer, so that it samples
    another starting phase. The gate's corrections must skip no T-instant,
    so that its count never hangs on a skip decision of the instance. With
    load given as (low, high) the first correction must also move the NCO
    by low to high T.
    """
    saved = copy.deepcopy(bench.track)
    for extra in range(PLACEMENT_TRIES):
        slack = END_SLACKS[extra % len(END_SLACKS)]
        info = bench.gate(pattern, cycles=cycles + extra // len(END_SLACKS), end_slack=slack,
                          **kwargs)
        models = fit_models(bench, info)
        counts = {len(m.times) for m in models.values()}
        margin = min(m.margin for m in models.values())
        moves = [abs(float(timing_fit.wrap(m.corrections[0].value))) if m.corrections else 0.0
                 for m in models.values()]
        loaded = load is None or (load[0] <= min(moves) and max(moves) <= load[1])
        skipped = any(c.skipped for m in models.values() for c in m.corrections)
        if len(counts) == 1 and margin >= COUNT_MARGIN and loaded and not skipped:
            return info, models
        bench.track = copy.deepcopy(saved)
    raise ValueError(f"no gate of {cycles} cycles keeps a count margin of {COUNT_MARGIN} T")


def loaded_gate(bench, pattern, cycles, **kwargs):
    """A settled gate whose first correction moves the NCO by 0.15 to 0.35 T."""
    return settled_gate(bench, pattern, cycles, load=(0.15, 0.35), **kwargs)


def short_cycles(bench, samples):
    return int(round(samples * bench.config.nominal_period / channel.LANES))


# ---------------------------------------------------------------------------
# NCO phase of the timing probe
# ---------------------------------------------------------------------------
CYCLE_UNITS = channel.LANES << 28


def free_phases(step, count):
    """NCO phase P of cycles 0 to count - 1 of a gate without corrections, 28 fraction bits."""
    phases = [0]
    for _ in range(count):
        p = phases[-1]
        taken = -(-(CYCLE_UNITS - p) // step)
        phases.append(p + taken * step - CYCLE_UNITS)
    return phases


def window_cycle(step, sample):
    """Gate cycle holding T-sample `sample` of the free-running NCO."""
    return (sample * step) // CYCLE_UNITS


def probe_rows(run_dir, name):
    words = scr.read_image(os.path.join(run_dir, name))
    if any(w is None for w in words):
        return None
    samples = []
    for w in words:
        samples.extend([w & 0xFFFF, w >> 16])
    return np.asarray(samples, dtype=np.int64).reshape(-1, channel.LANES)


def judge_probe(rows, step, free_cycles, load=None):
    """Errors of one gate's timing capture.

    The NCO phase must follow nco_step from P = 0 and the integrator must
    stay zero for free_cycles cycles. With load given as (cycle of the
    third window's last T-sample, values by span), the first cycle whose
    T-instants leave the free-running phase must lie the span after that
    cycle, and the move must equal the model's correction modulo T.
    """
    phase = [signed(int(r[3]) | (int(r[4]) << 16) | ((int(r[5]) & 3) << 32), 34)
             for r in rows]
    integral = [signed(int(r[1]) | (int(r[2]) << 16), 32) for r in rows]
    free = free_phases(step, len(phase) + 1)
    if phase[0] == free[0]:
        lead = 0
    elif phase[0] == free[1]:
        lead = 1
    else:
        return [f"NCO phase {phase[0] / 2.0 ** 28:.6f} in the first gate cycle, neither 0 nor "
                f"the next block's {free[1] / 2.0 ** 28:.6f}"], None
    errors = []
    for c in range(free_cycles - lead):
        if phase[c] != free[c + lead] or integral[c] != 0:
            errors.append(f"cycle {c + lead}: NCO phase {phase[c] / 2.0 ** 28:.6f} and "
                          f"integrator {integral[c]}, free-running "
                          f"{free[c + lead] / 2.0 ** 28:.6f} and 0")
            break
    if load is None or errors:
        return errors, None
    third, values = load
    moved = next((c for c in range(len(phase)) if phase[c] != free[c + lead]), None)
    if moved is None:
        return [f"the NCO phase never leaves the free-running one in {len(phase)} cycles"], None

    # P leaves out the correction register, so a correction that moves the
    # T-instants of cycle n shows in the phase of cycle n + 1
    span = moved + lead - 1 - third
    if span not in values:
        return [f"first correction in cycle {moved + lead - 1}, {span} cycles after the "
                f"third window's last T-sample (expected {max(SPANS)})"], span
    seen = (phase[moved] - free[moved + lead]) / float(step)
    miss = float(timing_fit.wrap(seen + values[span]))
    print(f"check: first correction {span} cycles after the third window, "
          f"{float(timing_fit.wrap(-seen)):+.4f} T (model {values[span]:+.4f} T)")
    if abs(miss) > FIRST_CORRECTION_BOUND:
        errors.append(f"first correction moves the NCO by {float(timing_fit.wrap(-seen)):+.4f} T, "
                      f"the model {values[span]:+.4f} T, both modulo T")
    return errors, span


def expect_timing_capture(bench, number, cookie, offset, name):
    s = bench.script
    data.expect_data_record(s, number, "scope", "DONE", cookie, address=CAPTURE_BASE + offset,
                            length=2 * PROBE_SAMPLES, results=[0, PROBE_SAMPLES, 0, 0, 0])
    s.dump_memory(CAPTURE_BASE + offset, PROBE_SAMPLES // 2, name)


def load_of(models, step):
    third = window_cycle(step, timing_fit.FIT_START + 3 * timing_fit.WINDOW - 1)
    values = {span: timing_fit.wrap(m.corrections[0].value) for span, m in models.items()}
    return third, values


# ---------------------------------------------------------------------------
# Gate that ends inside the fit
# ---------------------------------------------------------------------------
@test
def fit_short_gate(build_dir):
    """A gate that ends inside the fit, then a whole gate, at 3.6 Gb/s +0.03 %.

    The short gate ends after some corrections and before the last window.
    A histogram of each gate counts its T-samples, exactly as the model's
    fit gives them. The timing probe of the whole gate shows the NCO on its
    step from P = 0 with the integrator at zero up to the third window, so
    nothing of the short gate's fit carried over, and then the first
    correction within 10 cycles and at the model's phase.
    """
    bench = data_bench(3.6, 0.0003)
    s = bench.script
    step = nco_step(bench.config.rate_gbps)
    first, commit_model = commit_gate(bench, extra=fixed_loops(bench))
    short, short_models = settled_gate(bench, "prbs15", short_cycles(bench, 200),
                                       ends_in_preamble=True, gap_cycles=1500)
    whole, whole_models = loaded_gate(bench, "prbs15", short_cycles(bench, 4300),
                                      preamble=STREAM_PREAMBLE, gap_cycles=1500)
    short_count = len(short_models[timing_fit.SPAN_CYCLES].times)
    whole_count = len(whole_models[timing_fit.SPAN_CYCLES].times)
    reached = len(short_models[timing_fit.SPAN_CYCLES].corrections)
    s.timeout(whole.fall_cycle + 200000)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.histo_descriptor("interpolated", 1, 0, 128, length=data.HISTO_BYTES,
                                 cookie=0x900))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.ring(2, short.fall_cycle + RECORD_TIMEOUT)
    data.expect_data_record(s, 1, "histo", "DONE", 0x900, address=HISTO_BASE,
                            length=data.HISTO_BYTES, results=[short_count, 0, 1, 0, 0])
    push_scope_between(bench, short, "timing", "rise", 0, PROBE_SAMPLES,
                       length=2 * PROBE_SAMPLES, cookie=0x901)
    s.push(data.histo_descriptor("interpolated", 1, 0, 128, offset=data.HISTO_BYTES,
                                 length=data.HISTO_BYTES, cookie=0x902))
    s.ring(3, whole.rise_cycle + RECORD_TIMEOUT)
    expect_timing_capture(bench, 2, 0x901, 0, "timing.dump")
    s.ring(4, whole.fall_cycle + RECORD_TIMEOUT)
    data.expect_data_record(s, 3, "histo", "DONE", 0x902, address=HISTO_BASE + data.HISTO_BYTES,
                            length=data.HISTO_BYTES, results=[whole_count, 0, 1, 0, 0])
    s.wait_play()
    third, values = load_of(whole_models, step)
    np.savez(os.path.join(build_dir, "fit.npz"), step=np.array([step]),
             free=np.array([third + 1]), third=np.array([third]),
             spans=np.array(list(values)), values=np.array(list(values.values())))
    open(os.path.join(build_dir, "check"), "w").close()
    bench.notes.update(short_count=short_count, short_corrections=reached,
                       short_bits=len(bench.detected(short)), whole_count=whole_count,
                       whole_bits=len(bench.detected(whole)), first_correction={k: round(float(v), 4) for k, v in values.items()})
    return finish(bench, build_dir)


def stored_load(stored):
    values = dict(zip((int(v) for v in stored["spans"]), (float(v) for v in stored["values"])))
    return int(stored["third"][0]), values


@check("fit_short_gate")
def check_fit_short_gate(gen_dir, run_dir):
    stored = np.load(os.path.join(gen_dir, "fit.npz"))
    rows = probe_rows(run_dir, "timing.dump")
    if rows is None:
        return ["timing capture incomplete"]
    errors, _ = judge_probe(rows, int(stored["step"][0]), int(stored["free"][0]),
                            stored_load(stored))
    return errors


# ---------------------------------------------------------------------------
# Erased preamble
# ---------------------------------------------------------------------------
@test
def fit_erased_preamble(build_dir):
    """A gate over an erased preamble loads no phase, at 2.7 Gb/s -0.03 %.

    Every window of the fit lies on DC-erased media, so none has a usable
    tone. The timing probe shows the NCO on its step from P = 0, with the
    integrator at zero, through the cycle of the fit's last T-sample. A
    whole gate after it, on the same probe, leaves the free-running phase
    within 10 cycles of its third window by the model's correction, so the
    probe would show a load.
    """
    bench = data_bench(2.7, -0.0003)
    s = bench.script
    step = nco_step(bench.config.rate_gbps)
    first, commit_model = commit_gate(bench, extra=fixed_loops(bench))
    erased = bench.gate("prbs15", samples=4300, preamble=STREAM_PREAMBLE, preamble_level=0,
                        gap_cycles=1500)
    whole, whole_models = loaded_gate(bench, "prbs15", short_cycles(bench, 4300),
                                      preamble=STREAM_PREAMBLE, gap_cycles=1500)
    weak = data.fit_weak_windows(bench, erased)
    if len(weak) != min(timing_fit.FIT_LEN // timing_fit.WINDOW, timing_fit.MAX_WINDOWS):
        raise ValueError("the erased preamble leaves a window with transitions")
    s.timeout(whole.fall_cycle + 200000)
    s.play()
    for k, (previous, info) in enumerate(((first, erased), (erased, whole))):
        push_scope_between(bench, previous, "timing", "rise", 0, PROBE_SAMPLES,
                           offset=2 * PROBE_SAMPLES * k, length=2 * PROBE_SAMPLES,
                           cookie=0x910 + k)
        if k == 0:
            s.ring(1, RECORD_TIMEOUT)
            expect_commit(bench, commit_model)
        s.ring(k + 2, info.rise_cycle + RECORD_TIMEOUT)
        expect_timing_capture(bench, k + 1, 0x910 + k, 2 * PROBE_SAMPLES * k,
                              f"timing{k}.dump")
    s.wait_play()
    last = timing_fit.FIT_START + timing_fit.FIT_LEN - 1
    third, values = load_of(whole_models, step)
    np.savez(os.path.join(build_dir, "fit.npz"), step=np.array([step]),
             erased_free=np.array([window_cycle(step, last) + 1]),
             free=np.array([third + 1]), third=np.array([third]),
             spans=np.array(list(values)), values=np.array(list(values.values())))
    open(os.path.join(build_dir, "check"), "w").close()
    bench.notes.update(erased_free_cycles=window_cycle(step, last) + 1, first_correction={k: round(float(v), 4) for k, v in values.items()})
    return finish(bench, build_dir)


@check("fit_erased_preamble")
def check_fit_erased_preamble(gen_dir, run_dir):
    stored = np.load(os.path.join(gen_dir, "fit.npz"))
    step = int(stored["step"][0])
    errors = []
    for k in range(2):
        rows = probe_rows(run_dir, f"timing{k}.dump")
        if rows is None:
            errors.append(f"gate {k}: timing capture incomplete")
            continue
        if k == 0:
            found, _ = judge_probe(rows, step, int(stored["erased_free"][0]))
        else:
            found, _ = judge_probe(rows, step, int(stored["free"][0]), stored_load(stored))
        errors.extend(f"{'erased' if k == 0 else 'whole'} gate: {e}" for e in found)
    return errors


# ---------------------------------------------------------------------------
# Gate dropping inside the fit, then a measured gate
# ---------------------------------------------------------------------------
def drop_case(build_dir, short_samples, gap_cycles):
    """One measure over a gate of short_samples T and a whole gate gap_cycles later."""
    bench = data_bench(1.92, -0.002)
    s = bench.script
    first, commit_model = commit_gate(bench, extra=fixed_loops(bench))
    short, short_models = settled_gate(bench, "prbs15", short_cycles(bench, short_samples),
                                       ends_in_preamble=True, gap_cycles=gap_cycles)
    whole, whole_models = settled_gate(bench, "prbs15", short_cycles(bench, 4300),
                                       preamble=STREAM_PREAMBLE, gap_cycles=1500)
    per_gate = bench.checked_per_gate("prbs15", bench.target, [whole])[0]
    bits = per_gate // 2
    model = bench.measure_model("prbs15", bench.target, bits, [short, whole])
    count = len(short_models[timing_fit.SPAN_CYCLES].times) + \
        len(whole_models[timing_fit.SPAN_CYCLES].times)
    s.timeout(whole.fall_cycle + 200000)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    bench.push_measure("prbs15", bench.target, bits, cookie=0x920, adapt=False)
    s.push(data.histo_descriptor("interpolated", 2, 0, 128, length=data.HISTO_BYTES,
                                 cookie=0x921))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.ring(2, whole.fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model, 0x920, "DONE")
    s.ring(3, whole.fall_cycle + RECORD_TIMEOUT)
    data.expect_data_record(s, 2, "histo", "DONE", 0x921, address=HISTO_BASE,
                            length=data.HISTO_BYTES, results=[count, 0, 2, 0, 0])
    s.wait_play()
    bench.notes.update(count=count, short_corrections=len(
        short_models[timing_fit.SPAN_CYCLES].corrections), bits=bits,
        sync_miss=model.counter("SYNC_MISS"))
    return finish(bench, build_dir)


@test
def fit_drop_then_measure(build_dir):
    """A gate that drops inside the fit and a whole gate 64 cycles later, at 1.92 Gb/s -0.2 %.

    One measure owns both gates: the short one ends before its mark, a sync
    miss, and the whole one is measured exactly. A histogram of both gates
    counts their T-samples, exactly as the model's fit of each gives them.
    """
    return drop_case(build_dir, 150, 64)

