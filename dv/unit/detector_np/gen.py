# ---------------------------------------------------------------------------
# gen.py  Stimulus and expected blocks for the noise-predictive detector test
# ---------------------------------------------------------------------------

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "detector_stream"))
import det_model as model

LATENCY = 256
GAP = 64
FULL_RATE = 7.52
SEED = 20261221
ML, NP = 0, 1
TAP_LOW, TAP_HIGH = -256, 255

PR4 = (64, 0, -64, 0)
EPR4 = (64, 64, -64, -64)
CUSTOM = (48, 40, -24, -16)
CORNERS = ((TAP_LOW, TAP_LOW), (TAP_HIGH, TAP_HIGH), (TAP_LOW, TAP_HIGH), (TAP_HIGH, TAP_LOW))


class Stream:
    """Cycle-by-cycle input, context, taps and reset, with the gates sent."""

    def __init__(self, rng):
        self.rng = rng
        self.cycles = []
        self.gates = []
        self.tag = 0
        self.target = EPR4
        self.mode = ML
        self.taps = (0, 0)
        self.idle(8)

    def random_taps(self):
        return tuple(int(v) for v in self.rng.integers(TAP_LOW, TAP_HIGH + 1, 2))

    def push(self, rst_n, block):
        self.cycles.append({"rst_n": rst_n, "target": self.target, "mode": self.mode,
                            "taps": self.taps, "block": block})

    def idle(self, count, reset=False):
        for _ in range(count):
            self.push(0 if reset else 1, None)

    def gate(self, y, target, mode, taps, rate=FULL_RATE, gap=GAP, ctx_early=True,
             tap_walk=None, reset_after=None):
        """Send one gate as blocks of eight.

        taps is the tap pair in force from the gate's start; tap_walk "cycle"
        draws new taps in every cycle and "block" in every cycle with a block.
        With ctx_early clear, target and mode move on right after the first
        block.
        """
        y = np.asarray(y, dtype=np.int64)
        total = len(y)
        full = total // 8
        blocks = [(8 * j, 8) for j in range(full)] + [(8 * full, total - 8 * full)]
        self.target = target
        self.mode = mode
        self.taps = taps
        gate = {"y": y, "target": target, "mode": mode, "blocks": []}
        acc = self.rng.uniform(0.0, 8.0)
        sent = 0
        while sent < len(blocks):
            if reset_after is not None and sent == reset_after:
                break
            if tap_walk == "cycle" and sent > 0:
                self.taps = self.random_taps()
            acc += rate
            if acc < 8.0:
                self.push(1, None)
                continue
            acc -= 8.0
            if tap_walk == "block" and sent > 0:
                self.taps = self.random_taps()
            first_sample, count = blocks[sent]
            index = len(self.cycles)
            self.push(1, {"first": sent == 0, "last": sent == len(blocks) - 1, "tag": self.tag,
                          "count": count, "lanes": y[first_sample:first_sample + count]})
            gate["blocks"].append((index, first_sample, count))
            if sent == 0 and not ctx_early:
                self.target = tuple(int(v) for v in self.rng.integers(-200, 200, 4))
                self.mode = 1 - mode
            sent += 1
        self.gates.append(gate)
        self.tag ^= 1
        if reset_after is not None:
            self.idle(int(self.rng.integers(0, 5)))
            self.idle(3, reset=True)
            return
        # Move context and taps on to values the detector must not use.
        late = int(self.rng.integers(1, max(2, gap)))
        self.idle(late)
        self.target = tuple(int(v) for v in self.rng.integers(-200, 200, 4))
        self.mode = int(self.rng.integers(0, 2))
        self.taps = self.random_taps()
        self.idle(gap - late)

    def window_taps(self, gate):
        """Taps of each window: those of the cycle of its start block."""
        starts = {}
        for number, (index, _, count) in enumerate(gate["blocks"]):
            if count == 0:
                continue
            if number == 0:
                starts[0] = index
            elif number % 8 == 4:
                starts[(number + 4) // 8] = index
        if gate["mode"] == ML:
            return {k: (0, 0) for k in starts}
        return {k: self.cycles[index]["taps"] for k, index in starts.items()}

    def decide(self, gate):
        received = sum(c for _, _, c in gate["blocks"])
        y = gate["y"][:received]
        if gate["mode"] == ML:
            return model.detect_gate(y, gate["target"])
        return model.detect_gate_np(y, gate["target"], self.window_taps(gate))

    def expected(self):
        count = len(self.cycles) + LATENCY + 8
        resets = np.array([c["rst_n"] == 0 for c in self.cycles] + [False] * (LATENCY + 8))
        before = np.concatenate([[0], np.cumsum(resets)])
        out = [None] * count
        for gate in self.gates:
            decided = self.decide(gate)
            for index, first_sample, samples in gate["blocks"]:
                block = self.cycles[index]["block"]
                leave = index + LATENCY
                if before[leave] - before[index + 1] != 0:
                    continue
                bits = 0
                for lane in range(samples):
                    bits |= int(decided[first_sample + lane]) << lane
                out[leave] = (block, bits)
        return out


def bits_for(count, rng):
    return rng.integers(0, 2, count)


def channel(bits, target, sigma, rng):
    return model.equalized(bits, target, sigma, rng)[1]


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
    stream = Stream(rng)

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
        choice = int(rng.integers(0, 3))
        if choice == 2:
            target = tuple(int(v) for v in rng.integers(-96, 97, 4))
            target = (int(rng.integers(40, 120)),) + target[1:]
        else:
            target = (PR4, EPR4)[choice]
        sigma = float(rng.choice([0.0, 16.0, 22.0, 28.0]))
        bits = bits_for(int(rng.integers(4097, 4161)), rng)
        mode = (ML, NP)[index % 2]
        taps = (int(rng.integers(40, 100)), int(rng.integers(-40, 10)))
        stream.gate(colored(bits, target, sigma, rng), target, mode, taps, ctx_early=bool(index % 3),
                    tap_walk=("block" if index % 4 == 1 else None))

    # A run whose survivors do not merge within the tail
    y = np.zeros(224, dtype=np.int64)
    y[159] = -128
    stream.gate(y, PR4, NP, (64, 32))
    stream.idle(LATENCY + 16)
    return stream


def pack(stream):
    stim = []
    for cycle in stream.cycles:
        word = (cycle["rst_n"] << 1) | cycle["mode"]
        for tap in cycle["taps"]:
            word = (word << 9) | (int(tap) & 0x1FF)
        for tap in cycle["target"]:
            word = (word << 10) | (int(tap) & 0x3FF)
        block = cycle["block"]
        hdr = 0
        lanes = [0] * 8
        if block is not None:
            hdr = (1 << 7) | (int(block["first"]) << 6) | (int(block["last"]) << 5) \
                | (block["tag"] << 4) | block["count"]
            for lane, value in enumerate(block["lanes"]):
                lanes[lane] = int(value) & 0x3FF
        word = (word << 8) | hdr
        for lane in range(7, -1, -1):
            word = (word << 10) | lanes[lane]
        stim.append(word)
    expect = []
    for entry in stream.expected()[:len(stim)]:
        if entry is None:
            expect.append(0)
            continue
        block, bits = entry
        hdr = (1 << 7) | (int(block["first"]) << 6) | (int(block["last"]) << 5) \
            | (block["tag"] << 4) | block["count"]
        expect.append((hdr << 8) | bits)
    return stim, expect


def main():
    build_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(build_dir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    stream = build(rng)
    stim, expect = pack(stream)
    with open(os.path.join(build_dir, "stim.hex"), "w") as handle:
        handle.writelines(f"{word:037x}\n" for word in stim)
    with open(os.path.join(build_dir, "expect.hex"), "w") as handle:
        handle.writelines(f"{word:04x}\n" for word in expect)
    with open(os.path.join(build_dir, "cycles.hex"), "w") as handle:
        handle.write(f"{len(stim):08x}\n")
    blocks = sum(1 for word in expect if word >> 15)
    modes = sum(1 for gate in stream.gates if gate["mode"] == NP)
    print(f"gen: {len(stim)} cycles, {len(stream.gates)} gates ({modes} NP), {blocks} output blocks")


if __name__ == "__main__":
    main()
