# ---------------------------------------------------------------------------
# gen.py  Stimulus and expected blocks for the noise-predictive detector test
# ---------------------------------------------------------------------------

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "detector_stream"))
import det_model as model
from det_stream import (CUSTOM, EPR4, FULL_RATE, PR4, Stream, bits_for, channel, generate,
                        merge_tail, random_target)

SEED = 20261221
ML, NP = 0, 1
TAP_LOW, TAP_HIGH = -256, 255

CORNERS = ((TAP_LOW, TAP_LOW), (TAP_HIGH, TAP_HIGH), (TAP_LOW, TAP_HIGH), (TAP_HIGH, TAP_LOW))


class NpStream(Stream):
    """Stream with a detector mode and predictor taps in every cycle."""

    STIM_DIGITS = 37

    def __init__(self, rng):
        self.mode = ML
        self.taps = (0, 0)
        self.tap_walk = None
        super().__init__(rng)

    def random_taps(self):
        return tuple(int(v) for v in self.rng.integers(TAP_LOW, TAP_HIGH + 1, 2))

    def context(self):
        return {"target": self.target, "mode": self.mode, "taps": self.taps}

    def new_gate(self, y, target):
        return {"y": y, "target": target, "mode": self.mode, "blocks": []}

    def walk(self, when, sent):
        if self.tap_walk == when and sent > 0:
            self.taps = self.random_taps()

    def move_context(self, ended):
        super().move_context(ended)
        if ended:
            self.mode = int(self.rng.integers(0, 2))
            self.taps = self.random_taps()
        else:
            self.mode = 1 - self.mode

    def gate(self, y, target, mode, taps, tap_walk=None, **options):
        """Send one gate with the tap pair in force from its start.

        tap_walk "cycle" draws new taps in every cycle and "block" in every
        cycle with a block. With ctx_early clear, target and mode move on
        right after the first block.
        """
        self.mode = mode
        self.taps = taps
        self.tap_walk = tap_walk
        super().gate(y, target, **options)
        self.tap_walk = None

    def window_taps(self, gate):
        """Taps of each window: those of the cycle of its start block."""
        starts = {}
        for number, (index, _, count) in enumerate(gate["blocks"]):
            if count == 0:
                continue
            if number % 8 == 0:
                starts[number // 8] = index
        if gate["mode"] == ML:
            return {k: (0, 0) for k in starts}
        return {k: self.cycles[index]["taps"] for k, index in starts.items()}

    def decide(self, gate):
        if gate["mode"] == ML:
            return super().decide(gate)
        received = sum(c for _, _, c in gate["blocks"])
        return model.detect_gate_np(gate["y"][:received], gate["target"], self.window_taps(gate))

    def context_word(self, cycle):
        word = (cycle["rst_n"] << 1) | cycle["mode"]
        for tap in cycle["taps"]:
            word = (word << 9) | (int(tap) & 0x1FF)
        return word


def colored(bits, target, sigma, rng):
    """Target output with noise coloured by 1 + 0.8 D + 0.3 D^2."""
    white = rng.normal(0.0, sigma, len(bits) + 2)
    noise = white[2:] + 0.8 * white[1:-1] + 0.3 * white[:-2]
    return np.clip(np.round(model.ideal(bits, target) + noise), -512, 511).astype(np.int64)


def check_noiseless(y, bits, target, taps, name):
    decided = model.detect_gate_np(y, target, [taps] * ((len(y) + 63) // 64))
    errors = int(np.sum(decided[8:] != bits[8:]))
    if errors:
        raise SystemExit(f"gen: NP model makes {errors} errors on noiseless {name} with taps {taps}")


def check_zero_taps(y, target):
    ml = model.detect_gate(y, target)
    np_bits = model.detect_gate_np(y, target, [(0, 0)] * ((len(y) + 63) // 64))
    if not np.array_equal(ml, np_bits):
        raise SystemExit(f"gen: NP with zero taps differs from ML for target {target}")


def build(rng):
    stream = NpStream(rng)

    # Noiseless NP gates, and the same at taps at both ends of the range,
    # where the whitened samples clip
    for target, name in ((PR4, "PR4"), (EPR4, "EPR4"), (CUSTOM, "custom")):
        for taps in ((79, -26), (-100, 40)) + CORNERS[:2]:
            bits = bits_for(int(rng.integers(1500, 2100)), rng)
            y = channel(bits, target, 0.0, rng)
            if taps not in CORNERS:
                check_noiseless(y, bits, target, taps, name)
            stream.gate(y, target, NP, taps)

    # Zero taps in NP mode decide as ML, clipped levels included
    for target in (EPR4, CUSTOM, (100, 37, -21, 5), (300, 200, -250, 150)):
        bits = bits_for(int(rng.integers(900, 1300)), rng)
        y = channel(bits, target, 30.0, rng)
        check_zero_taps(y, target)
        stream.gate(y, target, NP, (0, 0))
        stream.gate(y, target, ML, stream.random_taps())

    # Corner taps with full-scale samples and large targets
    for taps in CORNERS:
        for target in ((511, -512, 511, -512), (300, 200, -250, 150), EPR4):
            y = rng.integers(-512, 512, int(rng.integers(600, 900)))
            stream.gate(y, target, NP, taps)
    stream.gate(np.full(400, 511, dtype=np.int64), (508, 0, 0, 0), NP, (TAP_LOW, TAP_LOW))
    stream.gate(np.full(400, -512, dtype=np.int64), (508, 0, 0, 0), NP, (TAP_HIGH, TAP_LOW))

    # Taps that change in every cycle or every block
    for walk in ("cycle", "block", "cycle"):
        bits = bits_for(int(rng.integers(2000, 2600)), rng)
        stream.gate(colored(bits, EPR4, 20.0, rng), EPR4, NP, stream.random_taps(), tap_walk=walk)

    # Short gates ending in mid-block, slower rates
    for total in (0, 1, 7, 9, 31, 33, 61, 63, 65, 95, 97, 127, 129, 150, 191, 203):
        target = (PR4, EPR4, CUSTOM)[total % 3]
        mode = (NP, ML)[total % 2] if total % 5 else NP
        y = colored(bits_for(total, rng), target, 12.0, rng)
        stream.gate(y, target, mode, stream.random_taps(), rate=float(rng.choice([4.0, 5.3, FULL_RATE])),
                    gap=int(rng.integers(20, 70)), tap_walk="cycle")

    # Reset in mid-gate
    bits = bits_for(3000, rng)
    stream.gate(colored(bits, EPR4, 20.0, rng), EPR4, NP, (90, -30),
                reset_after=int(rng.integers(100, 300)))
    stream.idle(int(rng.integers(5, 40)))

    # ML and NP gates alternating at full rate, 64 cycles apart, with the
    # context moving on after the first block and taps moving per block
    for index in range(12):
        target = random_target(rng)
        sigma = float(rng.choice([0.0, 16.0, 22.0, 28.0]))
        bits = bits_for(int(rng.integers(4097, 4161)), rng)
        mode = (ML, NP)[index % 2]
        taps = (int(rng.integers(40, 100)), int(rng.integers(-40, 10)))
        stream.gate(colored(bits, target, sigma, rng), target, mode, taps, ctx_early=bool(index % 3),
                    tap_walk=("block" if index % 4 == 1 else None))

    merge_tail(stream, NP, (64, 32))
    return stream


def main():
    stream, cycles, blocks = generate(build, SEED)
    modes = sum(1 for gate in stream.gates if gate["mode"] == NP)
    print(f"gen: {cycles} cycles, {len(stream.gates)} gates ({modes} NP), {blocks} output blocks")


if __name__ == "__main__":
    main()
