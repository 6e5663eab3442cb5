# ---------------------------------------------------------------------------
# gen.py  Random read gate waveforms and the qualified gate
# ---------------------------------------------------------------------------

import os
import sys

import numpy as np

SEED = 20261222
CYCLES = 60000
GAP_MIN = 8
RISE_MIN = 40


def waveform(rng):
    """Reset and read gate of every cycle, in runs of random length."""
    reset = []
    gate = []
    level = int(rng.integers(0, 2))
    while len(gate) < CYCLES:
        pick = rng.random()
        if pick < 0.4:
            length = int(rng.integers(1, 12))
        elif pick < 0.8:
            length = int(rng.integers(1, 60))
        else:
            length = int(rng.integers(1, 301))
        gate += [level] * length
        reset += [0] * length
        level ^= 1
        # Resets in a gate, in a gap and back to back
        if rng.random() < 0.02:
            start = len(reset) - int(rng.integers(1, length + 1))
            for cycle in range(start, min(len(reset), start + int(rng.integers(1, 6)))):
                reset[cycle] = 1
    return np.array(reset[:CYCLES]), np.array(gate[:CYCLES])


def qualify(reset, gate):
    """The rule of the gate, cycle by cycle.

    The reset is synchronous, so the gate of a cycle in reset still follows
    the state from before it, and the reset clears the state at its end.
    """
    out = np.zeros(len(gate), dtype=np.int64)
    armed = False
    last_rise = None
    last_high = None
    for cycle, (held, pin) in enumerate(zip(reset, gate)):
        if pin and armed:
            if last_high == cycle - 1:
                out[cycle] = 1
            elif (last_high is None or last_high <= cycle - GAP_MIN - 1) and \
                    (last_rise is None or last_rise <= cycle - RISE_MIN):
                out[cycle] = 1
                last_rise = cycle
        if out[cycle]:
            last_high = cycle
        if not pin:
            armed = True
        if held:
            armed = False
            last_rise = None
            last_high = None
    return out


def main():
    build_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(build_dir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    reset, gate = waveform(rng)
    # The first cycles are in reset.
    reset[:4] = 1
    out = qualify(reset, gate)
    with open(os.path.join(build_dir, "stim.hex"), "w") as handle:
        handle.writelines(f"{(held << 2) | (pin << 1) | expected:x}\n"
                          for held, pin, expected in zip(reset, gate, out))
    with open(os.path.join(build_dir, "cycles.hex"), "w") as handle:
        handle.write(f"{CYCLES:08x}\n")
    rises = int(np.sum(np.diff(out) == 1))
    pins = int(np.sum(np.diff(gate) == 1))
    held = int(np.sum(gate & (1 - out) & (1 - reset)))
    print(f"gen: {CYCLES} cycles, {pins} pin rises, {rises} gates, {held} pin-high cycles held off")


if __name__ == "__main__":
    main()
