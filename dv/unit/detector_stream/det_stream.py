# ---------------------------------------------------------------------------
# det_stream.py  Cycle stream and expected blocks of the detector tests
# ---------------------------------------------------------------------------

import os
import sys

import numpy as np

import det_model as model

LATENCY = 256
GAP = 64
FULL_RATE = 7.52

PR4 = (64, 0, -64, 0)
EPR4 = (64, 64, -64, -64)
CUSTOM = (48, 40, -24, -16)


class Stream:
    """Cycle-by-cycle input, context and reset, with the gates sent."""

    STIM_DIGITS = 33

    def __init__(self, rng):
        self.rng = rng
        self.cycles = []
        self.gates = []
        self.tag = 0
        self.target = EPR4
        self.idle(8)

    def context(self):
        return {"target": self.target}

    def push(self, rst_n, block):
        self.cycles.append({"rst_n": rst_n, "block": block, **self.context()})

    def idle(self, count, reset=False):
        for _ in range(count):
            self.push(0 if reset else 1, None)

    def new_gate(self, y, target):
        return {"y": y, "target": target, "blocks": []}

    def walk(self, when, sent):
        """Context change inside a gate, at "cycle" or "block" steps."""

    def move_context(self, ended):
        """New context once the first block or the whole gate has gone."""
        self.target = tuple(int(v) for v in self.rng.integers(-200, 200, 4))

    def gate(self, y, target, rate=FULL_RATE, gap=GAP, ctx_early=True, reset_after=None):
        """Send one gate as blocks of eight; optionally reset after some blocks.

        With ctx_early clear the context moves on right after the first block.
        """
        y = np.asarray(y, dtype=np.int64)
        total = len(y)
        full = total // 8
        blocks = [(8 * j, 8) for j in range(full)] + [(8 * full, total - 8 * full)]
        self.target = target
        gate = self.new_gate(y, target)
        acc = self.rng.uniform(0.0, 8.0)
        sent = 0
        while sent < len(blocks):
            if reset_after is not None and sent == reset_after:
                break
            self.walk("cycle", sent)
            acc += rate
            if acc < 8.0:
                self.push(1, None)
                continue
            acc -= 8.0
            self.walk("block", sent)
            first_sample, count = blocks[sent]
            index = len(self.cycles)
            self.push(1, {"first": sent == 0, "last": sent == len(blocks) - 1, "tag": self.tag,
                          "count": count, "lanes": y[first_sample:first_sample + count]})
            gate["blocks"].append((index, first_sample, count))
            if sent == 0 and not ctx_early:
                self.move_context(ended=False)
            sent += 1
        self.gates.append(gate)
        self.tag ^= 1
        if reset_after is not None:
            self.idle(int(self.rng.integers(0, 5)))
            self.idle(3, reset=True)
            return
        # Move the context on to values the detector must not use.
        late = int(self.rng.integers(1, max(2, gap)))
        self.idle(late)
        self.move_context(ended=True)
        self.idle(gap - late)

    def decide(self, gate):
        received = sum(c for _, _, c in gate["blocks"])
        return model.detect_gate(gate["y"][:received], gate["target"])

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

    def context_word(self, cycle):
        """Stimulus bits above the target, reset on top."""
        return cycle["rst_n"]


def merge_tail(stream, *context):
    """A PR4 null run whose survivors do not merge within the tail, and the drain.

    Its best final state is odd, so the traceback must start from the best
    state.
    """
    y = np.zeros(224, dtype=np.int64)
    y[159] = -128
    stream.gate(y, PR4, *context)
    stream.idle(LATENCY + 16)


def bits_for(count, rng):
    return rng.integers(0, 2, count)


def channel(bits, target, sigma, rng):
    return model.equalized(bits, target, sigma, rng)[1]


def random_target(rng):
    """PR4, EPR4 or a custom target with a positive main tap."""
    choice = int(rng.integers(0, 3))
    if choice != 2:
        return (PR4, EPR4)[choice]
    target = tuple(int(v) for v in rng.integers(-96, 97, 4))
    return (int(rng.integers(40, 120)),) + target[1:]


def header(block):
    return (1 << 7) | (int(block["first"]) << 6) | (int(block["last"]) << 5) \
        | (block["tag"] << 4) | block["count"]


def pack(stream):
    stim = []
    for cycle in stream.cycles:
        word = stream.context_word(cycle)
        for tap in cycle["target"]:
            word = (word << 10) | (int(tap) & 0x3FF)
        block = cycle["block"]
        hdr = 0
        lanes = [0] * 8
        if block is not None:
            hdr = header(block)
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
        expect.append((header(block) << 8) | bits)
    return stim, expect


def write(build_dir, stream):
    """stim.hex, expect.hex and cycles.hex; returns the output block count."""
    os.makedirs(build_dir, exist_ok=True)
    stim, expect = pack(stream)
    with open(os.path.join(build_dir, "stim.hex"), "w") as handle:
        handle.writelines(f"{word:0{stream.STIM_DIGITS}x}\n" for word in stim)
    with open(os.path.join(build_dir, "expect.hex"), "w") as handle:
        handle.writelines(f"{word:04x}\n" for word in expect)
    with open(os.path.join(build_dir, "cycles.hex"), "w") as handle:
        handle.write(f"{len(stim):08x}\n")
    return len(stim), sum(1 for word in expect if word >> 15)


def generate(build, seed):
    """Stream of build(rng) written to the folder named on the command line."""
    build_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    stream = build(np.random.default_rng(seed))
    cycles, blocks = write(build_dir, stream)
    return stream, cycles, blocks
