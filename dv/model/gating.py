# ---------------------------------------------------------------------------
# gating.py  Read gate as the instance sees it
# ---------------------------------------------------------------------------

from dataclasses import replace

import numpy as np

import channel

LOW_CYCLES = 8
RISE_SPACING = 40


def instance_gate(read_gate, seen_low=True):
    """Gate of the instance in every cycle, from i_read_gate.

    The gate rises in a cycle with i_read_gate high once it has been low
    for LOW_CYCLES cycles and its previous rise lies RISE_SPACING cycles or
    more back, and falls with i_read_gate. seen_low False holds it low until
    i_read_gate has been low once, as after a reset during a gate.
    """
    read_gate = np.asarray(read_gate, dtype=np.uint8)
    out = np.zeros(len(read_gate), dtype=np.uint8)
    low_run = LOW_CYCLES
    last_rise = None
    opened = False
    for cycle, level in enumerate(read_gate):
        if not level:
            seen_low = True
        if opened:
            opened = bool(level)
        elif level and seen_low and low_run >= LOW_CYCLES \
                and (last_rise is None or cycle - last_rise >= RISE_SPACING):
            opened = True
            last_rise = cycle
        out[cycle] = opened
        low_run = 0 if opened else low_run + 1
    return out


def gate_spans(gate):
    """(rise, fall) cycles of every gate of a per-cycle gate array."""
    gate = np.concatenate([[0], np.asarray(gate, dtype=np.int8), [0]])
    edges = np.diff(gate)
    return list(zip(np.nonzero(edges == 1)[0].tolist(), np.nonzero(edges == -1)[0].tolist()))


def instance_spans(track):
    """Gates of the instance over a track's read gates, as (rise, fall) pairs."""
    stimulus_gate = np.zeros(track.total_cycles(), dtype=np.uint8)
    for info in track.gates:
        stimulus_gate[info.rise_cycle:info.fall_cycle] = 1
    return gate_spans(instance_gate(stimulus_gate))


def instance_info(bench, info, rise, fall):
    """GateInfo of a written sector over the instance's gate from rise to fall.

    The bit cells are those whose T-instants fall in the gate's samples,
    and the preamble counts from no earlier than 16 bits before the
    instance's rise, because the timing acquisition starts there.
    """
    times = bench.sample_times(info)
    first = int(np.searchsorted(times, rise * channel.LANES, side="left"))
    last = int(np.searchsorted(times, fall * channel.LANES, side="left")) - 1
    return replace(info, rise_cycle=rise, fall_cycle=fall, first_sample_bit=first,
                   last_sample_bit=last, preamble_bit=max(info.preamble_bit, first - 16),
                   data_end_bit=min(info.data_end_bit, last + 1))
