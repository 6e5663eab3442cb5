# ---------------------------------------------------------------------------
# gen.py  Stimulus and expected blocks for the detector stream test
# ---------------------------------------------------------------------------

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import det_model as model
from det_stream import (CUSTOM, EPR4, FULL_RATE, PR4, Stream, bits_for, channel, generate,
                        merge_tail, random_target)

SEED = 20240611


def check_noiseless(y, bits, target, name):
    decided = model.detect_gate(y, target)
    errors = int(np.sum(decided[8:] != bits[8:]))
    if errors:
        raise SystemExit(f"gen: model makes {errors} errors on noiseless {name}")


def build(rng):
    stream = Stream(rng)

    # Noiseless gates on the three targets
    for target, name in ((PR4, "PR4"), (EPR4, "EPR4"), (CUSTOM, "custom")):
        bits = bits_for(int(rng.integers(4097, 4161)), rng)
        y = channel(bits, target, 0.0, rng)
        check_noiseless(y, bits, target, name)
        stream.gate(y, target)

    # Short and partial gates, slow rates, count-0 closing blocks
    for total in (0, 1, 7, 8, 9, 31, 32, 33, 40, 63, 64, 65, 95, 96, 97, 127, 128, 129, 191, 200):
        target = (PR4, EPR4, CUSTOM)[total % 3]
        y = channel(bits_for(total, rng), target, 12.0, rng)
        stream.gate(y, target, rate=float(rng.choice([4.0, 5.3, FULL_RATE])), gap=int(rng.integers(20, 70)))

    # Full-scale samples and clipped levels
    for target in ((300, 200, -250, 150), (511, -512, 511, -512), (-512, 511, 400, -300)):
        y = rng.integers(-512, 512, int(rng.integers(700, 1100)))
        stream.gate(y, target, rate=FULL_RATE)
    stream.gate(np.zeros(300, dtype=np.int64), EPR4)
    stream.gate(np.full(300, 511, dtype=np.int64), (508, 0, 0, 0))

    # Reset in mid-traffic
    bits = bits_for(4120, rng)
    stream.gate(channel(bits, EPR4, 30.0, rng), EPR4, reset_after=int(rng.integers(100, 400)))
    stream.idle(int(rng.integers(5, 40)))

    # Back-to-back gates at full rate with changing targets
    for index in range(12):
        target = random_target(rng)
        sigma = float(rng.choice([0.0, 20.0, 36.0, 45.0]))
        bits = bits_for(int(rng.integers(4097, 4161)), rng)
        stream.gate(channel(bits, target, sigma, rng), target, ctx_early=bool(index % 2))
    merge_tail(stream)
    return stream


def main():
    stream, cycles, blocks = generate(build, SEED)
    print(f"gen: {cycles} cycles, {len(stream.gates)} gates, {blocks} output blocks")


if __name__ == "__main__":
    main()
