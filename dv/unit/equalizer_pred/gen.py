# ---------------------------------------------------------------------------
# gen.py  Noise predictor taps and prediction error, cycle by cycle
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_equalizer_pred into the folder given.

The model applies the predictor rule of the Noise-Predictive Detection
section to error blocks that arrive with the spacing of a short error stage,
and keeps the predictor's cycle timing: a gate's first block at the filter
queues its context and may load taps, which the detector sees two cycles
later, the error stage takes the context and any loaded taps with the gate's
first error block, eps leaves PRED_LATENCY cycles after its error block, and
the step of a block is in force for error blocks from STEP_LATENCY cycles
after it. The last gates rise so close together that eight of them wait
between the filter and the error stage.
"""

import os
import random
import sys

SEED = 11
LANES = 8
ORDER = 2
FRAC = 16
TAP_MIN, TAP_MAX = -256, 255
ACC_MIN, ACC_MAX = TAP_MIN << FRAC, ((TAP_MAX + 1) << FRAC) - 1
E_MIN, E_MAX = -2048, 2047
PRED_LATENCY = 2
STEP_LATENCY = 5
EPOCHS = 16
QUEUE_DEPTH = 8
SHOW_LATENCY = 2
DELAY = 24          # filter to error stage, in cycles, short of the real one
SPACE = (3, 12)     # cycles between a gate's last error block and the next
                    # first block at the filter of the same tag
CLOSE_SPACE = (3, 5)  # cycles between first blocks at the filter of close
                      # gates, which puts up to eight gates in the queue
CLOSE_GATES = 160


def sgn(x):
    return (x > 0) - (x < 0)


def mask(value, bits):
    return value & ((1 << bits) - 1)


# ---------------------------------------------------------------------------
# Predictor rule
# ---------------------------------------------------------------------------
def prediction_error(taps, window, count):
    """eps(k) for lanes 0 to count - 1, window[m] = e(m - ORDER)."""
    eps = [0] * LANES
    for k in range(count):
        e = window[ORDER + k]
        pred = taps[0] * window[ORDER + k - 1] + taps[1] * window[ORDER + k - 2]
        eps[k] = e - (pred >> 7)
    return eps


def tap_step(eps, window, count, mu_shift):
    """Accumulator steps of one block, before saturation."""
    steps = []
    for i in range(1, ORDER + 1):
        d = sum(sgn(eps[k]) * window[ORDER + k - i] for k in range(count))
        steps.append((d << FRAC) >> mu_shift)
    return steps


def saturate(acc):
    return max(ACC_MIN, min(ACC_MAX, acc))


# ---------------------------------------------------------------------------
# Cycle model
# ---------------------------------------------------------------------------
class Predictor:
    def __init__(self):
        self.epoch = 0
        self.pend_taps = [0, 0]
        self.queue = []
        self.err_ctx = dict(np=0, adapt=0, mu=0, epoch=0)
        self.acc = [0, 0]
        self.show_pend = 0
        self.show_taps = [0, 0]
        self.hist = [0, 0]
        self.eps_out = {}
        self.steps = {}
        self.applied = 0
        self.dropped = 0
        self.most_queued = 0

    def taps(self):
        return [a >> FRAC for a in self.acc]

    def output(self, c):
        taps = self.show_taps if self.show_pend else self.taps()
        return list(taps), self.eps_out.get(c)

    def clock(self, c, filt, err):
        acc = list(self.acc)
        err_ctx = self.err_ctx
        hist = list(self.hist)

        # error block of this cycle, with the context of its own gate
        head = None
        if err is not None and err["first"]:
            head = self.queue.pop(0)
            err_ctx = dict(np=head["np"], adapt=head["adapt"], mu=head["mu"],
                           epoch=head["epoch"])
        load = head is not None and head["load"]
        if err is not None:
            source = head["taps"] if load else self.taps()
            taps = source if err_ctx["np"] else [0, 0]
            window = ([0, 0] if err["first"] else self.hist) + err["error"]
            eps = prediction_error(taps, window, err["count"])
            self.eps_out[c + PRED_LATENCY] = dict(err, eps=eps)
            if err_ctx["adapt"]:
                self.steps[c + STEP_LATENCY - 1] = (err_ctx["epoch"],
                                                   tap_step(eps, window, err["count"],
                                                            err_ctx["mu"]))
            hist = window[LANES:]

        # a load wins over a step, and steps of the gates before it are dropped
        step = self.steps.pop(c, None)
        if step is not None:
            step_epoch, delta = step
            if step_epoch == self.err_ctx["epoch"] and not load:
                acc = [saturate(a + d) for a, d in zip(self.acc, delta)]
                self.applied += 1
            else:
                self.dropped += 1
        if load:
            acc = [t << FRAC for t in head["taps"]]

        # the detector sees the last loaded taps until the error stage has them
        self.show_pend = int(self.epoch != self.err_ctx["epoch"])
        self.show_taps = list(self.pend_taps)

        if filt is not None:
            np_mode = filt["mode"] == 1
            if filt["load"]:
                self.epoch = (self.epoch + 1) % EPOCHS
                self.pend_taps = list(filt["taps"])
            self.queue.append(dict(np=int(np_mode),
                                   adapt=int(np_mode and filt["adapt"] and not filt["freeze"]),
                                   mu=filt["mu"], load=filt["load"], taps=list(filt["taps"]),
                                   epoch=self.epoch))
            self.most_queued = max(self.most_queued, len(self.queue))
            assert len(self.queue) <= QUEUE_DEPTH

        self.acc, self.err_ctx, self.hist = acc, err_ctx, hist


# ---------------------------------------------------------------------------
# Stimulus
# ---------------------------------------------------------------------------
def error_lanes(rng, style, count, state):
    lanes = []
    for _ in range(count):
        if style == "random":
            v = rng.randint(E_MIN, E_MAX)
        elif style == "full":
            v = rng.choice((E_MIN, E_MAX, E_MIN + 1, E_MAX - 1, 0))
        elif style == "coloured":
            # e(k) = w(k) + 0.9 w(k-1): a predictor with p1 near 0.5 whitens it
            w = rng.randint(-300, 300)
            v = w + (9 * state[0]) // 10
            state[0] = w
        elif style == "alternating":
            state[0] = -state[0] if state[0] else 900
            v = state[0] + rng.randint(-50, 50)
        elif style == "small":
            v = rng.randint(-3, 3)
        else:
            v = 0
        lanes.append(max(E_MIN, min(E_MAX, v)))
    return lanes + [0] * (LANES - count)


def plan_gates(rng):
    """Commands of gates: (load taps or None, gate settings...)."""
    gates = []

    def gate(load, mode, adapt=1, freeze=0, mu=4, blocks=None, style="random", dense=True):
        gates.append(dict(load=load, mode=mode, adapt=adapt, freeze=freeze, mu=mu,
                          blocks=blocks or rng.randint(6, 40), style=style, dense=dense))

    def rand_taps():
        return [rng.choice((rng.randint(TAP_MIN, TAP_MAX), TAP_MIN, TAP_MAX, 0))
                for _ in range(ORDER)]

    # large steps drive both taps into both ends
    gate([0, 0], 1, mu=0, style="full", blocks=30)
    gate(None, 1, mu=0, style="alternating", blocks=30)
    gate(None, 1, mu=1, style="random", blocks=30)
    gate([TAP_MAX, TAP_MIN], 1, mu=0, style="random", blocks=20, dense=False)
    # modes alternate within one command, the taps carry over an ML gate
    gate([20, -10], 1, mu=6, style="coloured")
    gate(None, 0, mu=6, style="random")
    gate(None, 1, mu=6, style="coloured")
    gate(None, 0, mu=2, style="full")
    gate(None, 1, mu=3, style="alternating", dense=False)
    # freeze and adapt clear hold the taps, eps still uses them
    gate([64, -32], 1, freeze=1, mu=0, style="random")
    gate(None, 1, adapt=0, mu=0, style="full")
    gate(None, 1, adapt=1, freeze=1, mu=0, style="coloured")
    gate(None, 1, mu=12, style="coloured", blocks=80)
    # loads between gates whose tails are still in the error stage
    for k in range(40):
        gate(rand_taps() if rng.random() < 0.5 else None, rng.choice((0, 1, 1)),
             adapt=int(rng.random() < 0.8), freeze=int(rng.random() < 0.15),
             mu=rng.choice((0, 1, 3, 7, 10, 16, 20, 31)),
             style=rng.choice(("random", "full", "coloured", "alternating", "small", "zero")),
             dense=rng.random() < 0.6)
    # short gates whose loads land on sets with steps still in flight
    for k in range(24):
        gate(rand_taps(), 1, mu=rng.randint(0, 6), blocks=rng.randint(1, 3), style="full")
    # a slow walk towards the whitening taps of the coloured error
    gate([0, 0], 1, mu=14, style="coloured", blocks=400)
    return gates


def plan_close(rng):
    """Short gates that rise close together, eight of them in flight."""
    gates = []
    for _ in range(CLOSE_GATES):
        load = None
        if rng.random() < 0.5:
            load = [rng.choice((rng.randint(TAP_MIN, TAP_MAX), TAP_MIN, TAP_MAX, 0))
                    for _ in range(ORDER)]
        gates.append(dict(load=load, mode=rng.choice((0, 1, 1, 1)),
                          adapt=int(rng.random() < 0.8), freeze=int(rng.random() < 0.1),
                          mu=rng.choice((0, 1, 2, 4, 8)), blocks=rng.randint(1, 4),
                          style=rng.choice(("random", "full", "coloured", "alternating")),
                          dense=True))
    return gates


def place_blocks(rng, err, g, c, tag):
    """Error blocks of one gate from cycle c on, returns the last one's cycle."""
    state = [0]
    for b in range(g["blocks"]):
        last = b == g["blocks"] - 1
        count = rng.randint(0, LANES - 1) if last else LANES
        err[c] = dict(first=int(b == 0), last=int(last), tag=tag, count=count,
                      checked=rng.getrandbits(LANES),
                      error=error_lanes(rng, g["style"], count, state))
        if not last:
            c += 1 if g["dense"] and rng.random() < 0.9 else rng.randint(2, 9)
    return c


def filter_block(g, tag):
    return dict(tag=tag, load=g["load"] is not None, taps=g["load"] or [0, 0],
                mode=g["mode"], adapt=g["adapt"], freeze=g["freeze"], mu=g["mu"])


def main(outdir):
    rng = random.Random(SEED)
    gates = plan_gates(rng)

    filt = {}
    err = {}
    tag = 0
    f_cycle = 8
    last_err = [-100, -100]
    prev_last = 0
    for g in gates:
        f_cycle = max(f_cycle, last_err[tag] + rng.randint(*SPACE))
        filt[f_cycle] = filter_block(g, tag)
        c = place_blocks(rng, err, g, max(f_cycle + DELAY, prev_last + 1), tag)
        last_err[tag] = c
        prev_last = c
        # the next gate reaches the filter while this one is still in the
        # error stage, as a gate does after a short gap
        f_cycle = max(f_cycle + 1, c - DELAY + rng.randint(0, DELAY + 4))
        tag ^= 1

    # close gates draw from their own generator, so the gates above keep
    # their stimulus. A gate enters only after the gate eight before it has
    # left the queue.
    close_rng = random.Random(SEED + 1)
    firsts = []
    for g in plan_close(close_rng):
        if len(firsts) >= QUEUE_DEPTH:
            f_cycle = max(f_cycle, firsts[-QUEUE_DEPTH] + 1)
        filt[f_cycle] = filter_block(g, tag)
        c = max(f_cycle + DELAY, prev_last + 1)
        firsts.append(c)
        prev_last = place_blocks(close_rng, err, g, c, tag)
        f_cycle += close_rng.randint(*CLOSE_SPACE)
        tag ^= 1
    cycles = max(max(err), max(filt)) + 16

    model = Predictor()
    exp = []
    seen_max = [0, 0]
    seen_min = [0, 0]
    for c in range(cycles):
        taps, eps = model.output(c)
        exp.append((taps, eps))
        for i in range(ORDER):
            seen_max[i] |= taps[i] == TAP_MAX
            seen_min[i] |= taps[i] == TAP_MIN
        model.clock(c, filt.get(c), err.get(c))

    assert all(seen_max) and all(seen_min), (seen_max, seen_min)
    assert model.applied > 500 and model.dropped > 0, (model.applied, model.dropped)
    assert model.most_queued == QUEUE_DEPTH, model.most_queued

    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "stim.hex"), "w") as f:
        for c in range(cycles):
            fv = 0
            if c in filt:
                x = filt[c]
                fv = (1 << 28) | (x["tag"] << 27) | (int(x["load"]) << 26) | (x["mode"] << 25)
                fv |= (x["adapt"] << 24) | (x["freeze"] << 23) | (x["mu"] << 18)
                fv |= (mask(x["taps"][1], 9) << 9) | mask(x["taps"][0], 9)
            ev = 0
            if c in err:
                x = err[c]
                ev = (1 << 7) | (x["first"] << 6) | (x["last"] << 5) | (x["tag"] << 4) | x["count"]
                ev = (ev << 8) | x["checked"]
                for k in reversed(range(LANES)):
                    ev = (ev << 12) | mask(x["error"][k], 12)
            f.write("%08x%032x\n" % (fv, ev))
    with open(os.path.join(outdir, "exp.hex"), "w") as f:
        for taps, eps in exp:
            tv = (mask(taps[1], 9) << 16) | mask(taps[0], 9)
            pv = 0
            if eps is not None:
                pv = (1 << 7) | (eps["first"] << 6) | (eps["last"] << 5) | (eps["tag"] << 4)
                pv = (pv | eps["count"]) << 8 | eps["checked"]
                for k in reversed(range(LANES)):
                    pv = (pv << 15) | mask(eps["eps"][k], 15)
            f.write("%08x%040x\n" % (tv, pv))
    with open(os.path.join(outdir, "meta.hex"), "w") as f:
        f.write("%08x\n" % cycles)
    print("gen: %d gates, %d cycles, %d steps applied, %d dropped, %d gates queued at most, "
          "written to %s" % (len(gates) + CLOSE_GATES, cycles, model.applied, model.dropped,
                             model.most_queued, outdir))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/test/gen/equalizer_pred")
