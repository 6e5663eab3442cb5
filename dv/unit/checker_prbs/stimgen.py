# ---------------------------------------------------------------------------
# stimgen.py  Gate streams and expected records for the checker benches
# ---------------------------------------------------------------------------
"""Lays gates out in cycles, runs the model and writes the bench files."""

import os
import random

import chk_model as cm

PREAMBLE = [1, 1, 0, 0]


def mark_bits(mark, flips=()):
    bits = [(mark >> (31 - t)) & 1 for t in range(32)]
    for t in flips:
        bits[t] ^= 1
    return bits


def preamble(length):
    return [PREAMBLE[i % 4] for i in range(length)]


def sector(ctx, data, pre=40, flips=()):
    """Preamble, mark and data as written on the media."""
    return preamble(pre) + mark_bits(ctx.sync_mark, flips) + list(data)


def insert_bits(data, at, count, rng):
    return data[:at] + [rng.randint(0, 1) for _ in range(count)] + data[at:]


def delete_bits(data, at, count):
    return data[:at] + data[at + count:]


def flip_burst(data, at, count, rng, mode="random"):
    out = list(data)
    for k in range(at, min(at + count, len(out))):
        if mode == "zero":
            out[k] = 0
        elif mode == "one":
            out[k] = 1
        elif mode == "invert":
            out[k] ^= 1
        else:
            out[k] = rng.randint(0, 1)
    return out


class Bench:
    """Collects gates, lays them out in cycles and writes the files."""

    def __init__(self, seed, gap_prob=0.08):
        self.rng = random.Random(seed)
        self.gates = []
        self.gap_prob = gap_prob
        self.user_words = [self.rng.getrandbits(32) for _ in range(128)]
        self.resets = []

    def add(self, bits, ctx, idle=None, reset_at=None):
        """reset_at cuts the gate at that block with a reset of a few cycles."""
        self.gates.append(dict(bits=list(bits), ctx=ctx, idle=idle, reset_at=reset_at))

    def build(self, outdir):
        rng = self.rng
        stim = []
        exp_sync = []
        exp_chk = []
        contexts = []
        chk_map = []
        state = cm.CheckerState()
        tag = 0
        cycle = 0

        def emit(word):
            nonlocal cycle
            stim.append(word)
            cycle += 1

        for _ in range(4):
            emit(0 | (1 << 16))
        for gi, g in enumerate(self.gates):
            ctx = g["ctx"]
            contexts.append(ctx)
            records, pos0 = cm.gate_records(g["bits"], ctx, tag, state, self.user_words)
            g["pos0"] = pos0
            g["records"] = records
            idle = g["idle"] if g["idle"] is not None else rng.randint(0, 3)
            for _ in range(idle):
                emit((1 << 16) | (gi << 24))
            in_cycles = []
            cut = g["reset_at"]
            for bi, rec in enumerate(records):
                if cut is not None and bi == cut:
                    break
                while rng.random() < self.gap_prob and bi > 0:
                    emit((1 << 16) | (gi << 24))
                word = (rec["bits"] | (rec["count"] << 8) | (rec["tag"] << 12)
                        | (rec["last"] << 13) | (rec["first"] << 14) | (1 << 15)
                        | (1 << 16) | (gi << 24))
                in_cycles.append(cycle)
                emit(word)
            if cut is not None:
                r0 = cycle + rng.randint(0, 4)
                while cycle < r0:
                    emit((1 << 16) | (gi << 24))
                for _ in range(3):
                    emit(gi << 24)
                r1 = cycle
                keep = [i for i, c in enumerate(in_cycles)
                        if not (r0 - cm.CHK_LATENCY + 1 <= c <= r1 - 1)]
                keep_sync = [i for i, c in enumerate(in_cycles)
                             if not (r0 - cm.SYNC_LATENCY + 1 <= c <= r1 - 1)]
            else:
                keep = list(range(len(in_cycles)))
                keep_sync = keep
            for i in keep_sync:
                exp_sync.append((in_cycles[i] + cm.SYNC_LATENCY,
                                 cm.pack(records[i], cm.SBLK_FIELDS)))
            for i in keep:
                exp_chk.append((in_cycles[i] + cm.CHK_LATENCY,
                                cm.pack(records[i], cm.CBLK_FIELDS)))
                chk_map.append("%d gate %d block %d" % (len(chk_map), gi, i))
            tag ^= 1
        for _ in range(20):
            emit((1 << 16) | ((len(self.gates) - 1) << 24))

        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "stim.hex"), "w") as f:
            for w in stim:
                f.write("%08x\n" % w)
        with open(os.path.join(outdir, "ctx.hex"), "w") as f:
            for c in contexts:
                f.write("%s\n" % pack_ctx(c))
        with open(os.path.join(outdir, "exp_sync.hex"), "w") as f:
            for cyc, v in exp_sync:
                f.write("%08x%024x\n" % (cyc, v))
        with open(os.path.join(outdir, "exp_chk.hex"), "w") as f:
            for cyc, v in exp_chk:
                f.write("%08x%024x\n" % (cyc, v))
        with open(os.path.join(outdir, "map.txt"), "w") as f:
            f.write("\n".join(chk_map) + "\n")
        with open(os.path.join(outdir, "mem.hex"), "w") as f:
            for w in self.user_words:
                f.write("%08x\n" % w)
        with open(os.path.join(outdir, "meta.hex"), "w") as f:
            f.write("%08x\n%08x\n%08x\n%08x\n" % (len(stim), len(exp_sync), len(exp_chk),
                                                len(contexts)))
        return exp_chk


CTX_FIELDS = [
    ("average", 1), ("pattern", 3), ("verify_len", 16), ("slip_window", 16), ("slip_threshold", 16),
    ("lock_fail_bits", 32), ("cmd_first", 1), ("user_len", 13), ("sync_mark", 32),
    ("sync_tolerance", 5), ("sync_start", 16), ("sync_length", 16), ("measure", 1),
    ("bits_limit", 48), ("event_gap", 5),
]


def pack_ctx(ctx):
    value = 0
    for name, w in CTX_FIELDS:
        value = (value << w) | (getattr(ctx, name) & ((1 << w) - 1))
    return "%064x" % value
