# ---------------------------------------------------------------------------
# gen.py  Detector gates at the minimum spacing of the read gate
# ---------------------------------------------------------------------------

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "detector_stream"))
from det_stream import EPR4, LATENCY, PR4, Stream, bits_for, channel, generate, random_target

SEED = 20261222
RATE = 7.5 * 1.002
GAP_MIN = 8
RISE_MIN = 40
MAX_CYCLES = 60000


class GateStream(Stream):
    """Gates given by their read gate at the pin, high and low in cycles."""

    def __init__(self, rng):
        super().__init__(rng)
        self.last_rise = None
        self.acc = rng.uniform(0.0, 1.0)

    def pin_gate(self, high, target, sigma=12.0, constant=None):
        """One gate of `high` cycles at RATE, its rise as early as the rule allows.

        Full blocks enter in the cycle that completes them and the last block,
        with the samples left over, in the first cycle after the gate.
        """
        if self.last_rise is not None:
            self.idle(max(0, self.last_rise + RISE_MIN - len(self.cycles)))
        self.last_rise = len(self.cycles)
        per_cycle = []
        for _ in range(high):
            self.acc += RATE
            per_cycle.append(int(self.acc))
            self.acc -= per_cycle[-1]
        total = sum(per_cycle)
        if constant is None:
            y = channel(bits_for(total, self.rng), target, sigma, self.rng)
        else:
            y = np.full(total, constant, dtype=np.int64)
        self.target = target
        gate = self.new_gate(y, target)
        received = 0
        sent = 0
        for cycle in range(high + 1):
            if cycle < high:
                received += per_cycle[cycle]
                ready = received // 8 > sent
                count = 8
            else:
                ready = True
                count = received - 8 * sent
            if not ready:
                self.push(1, None)
                continue
            index = len(self.cycles)
            self.push(1, {"first": sent == 0, "last": cycle == high, "tag": self.tag,
                          "count": count, "lanes": y[8 * sent:8 * sent + count]})
            gate["blocks"].append((index, 8 * sent, count))
            sent += 1
        self.gates.append(gate)
        self.tag ^= 1
        # The read gate was low in the cycle of the last block.
        self.idle(GAP_MIN - 1)


def build(rng):
    stream = GateStream(rng)

    # The failing cases at the spacing limit: a gate of 125 cycles before a
    # long one, gates of 107 to 129 cycles, and twelve gates of 32 cycles
    # rising every 40 with constant input.
    stream.pin_gate(125, EPR4)
    stream.pin_gate(260, EPR4)
    for high in range(107, 130):
        stream.pin_gate(high, random_target(rng))
    for _ in range(12):
        stream.pin_gate(32, EPR4, constant=100)
    stream.idle(200)

    # Periodic gates at the lengths with the least engine margin
    for high in (31, 35, 43, 47, 48, 142, 145):
        for _ in range(14):
            stream.pin_gate(high, (PR4, EPR4)[high % 2])
        stream.idle(200)

    # Random lengths of 1 to 300 cycles, short gates more often
    while len(stream.cycles) < MAX_CYCLES - 2000:
        if rng.random() < 0.4:
            high = int(rng.integers(1, 40))
        else:
            high = int(rng.integers(1, 301))
        stream.pin_gate(high, random_target(rng), sigma=float(rng.choice([0.0, 12.0, 30.0])))
    stream.idle(LATENCY + 16)
    return stream


def main():
    stream, cycles, blocks = generate(build, SEED)
    print(f"gen: {cycles} cycles, {len(stream.gates)} gates, {blocks} output blocks")


if __name__ == "__main__":
    main()
