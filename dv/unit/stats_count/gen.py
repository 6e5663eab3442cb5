# ---------------------------------------------------------------------------
# gen.py  Statistics counters, events, exact stop and saturation
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_stats_count into the folder given.

The block stream is synthetic but keeps the shape the checker emits: data
lanes run to the end of the gate from position 0, checked lanes form one run
inside them, and a loss of lock falls on the last checked lane. A lock
failure falls on an unchecked data lane, at or before a lock declared in the
same block.
"""

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "checker_prbs"))

import chk_model as cm  # noqa: E402
import stimgen as sg  # noqa: E402

SEED = 5
LANES = 8
ERR_LATENCY = 3
PRED_LATENCY = 2    # error block to prediction error block
UPDATE = 8          # cycles from i_chk to the counter update edge
EVENT_CLASSES = 16
NUM_COUNTERS = 26
(BITS, CHECKED, ERRORS, SLIPS, SLIP_NET, SYNC_MISS, LOCK_LOSS, GATES, ENERGY, MSE,
 EVENT_1) = range(11)
PRED_ERR = NUM_COUNTERS     # counter 26, read live beside the record's block
NUM_LIVE = NUM_COUNTERS + 1
UNRESOLVED = NUM_LIVE       # the sticky slip flag, kept beside the counters


# ---------------------------------------------------------------------------
# Block stream
# ---------------------------------------------------------------------------
def make_gate(rng, tag, nblocks, style, fail_rate=0.0):
    blocks = []
    miss = style == "miss"
    sync_block = rng.randint(4, 6)
    j0 = rng.randrange(LANES)
    locked = False
    burst = rng.choice((0.02, 0.1, 0.3, 0.6))
    last_count = rng.randint(0, 7)
    for bi in range(nblocks):
        last = bi == nblocks - 1
        count = last_count if last else LANES
        b = dict(valid=1, first=int(bi == 0), last=int(last), tag=tag, count=count,
                 bits=rng.getrandbits(8) & ((1 << count) - 1), data=0, checked=0, error=0,
                 locked=0, position=0, sync_found=0, sync_miss=0, lock_loss=0, lock_fail=0,
                 lock_fail_lane=0, slip=0, slip_size=0, slip_unresolved=0, lock_lane=None)
        if miss:
            if last:
                b["sync_miss"] = 1
        elif bi >= sync_block:
            lo = j0 if bi == sync_block else 0
            b["sync_found"] = int(bi == sync_block)
            for j in range(lo, count):
                b["data"] |= 1 << j
            if lo < count:
                start = lo
                end = count - 1
                if not locked and style != "nolock" and rng.random() < 0.35:
                    a = rng.randint(lo, count - 1)
                    b["lock_lane"] = a
                    b["locked"] = 1
                    locked = True
                    start = a + 1
                    if rng.random() < 0.5:
                        b["slip"] = 1
                        if rng.random() < 0.2:
                            b["slip_unresolved"] = 1
                        else:
                            b["slip_size"] = rng.randint(-8, 8)
                elif locked:
                    b["locked"] = 1
                if locked and start <= end:
                    if rng.random() < 0.06:
                        end = rng.randint(start, end)
                        b["lock_loss"] = 1
                        locked = False
                    for j in range(start, end + 1):
                        b["checked"] |= 1 << j
                        if rng.random() < burst:
                            b["error"] |= 1 << j
            elif locked:
                b["locked"] = 1
            top = count - 1 if b["lock_lane"] is None else b["lock_lane"]
            lanes = [j for j in range(lo, top + 1) if not (b["checked"] >> j) & 1]
            if lanes and rng.random() < fail_rate:
                b["lock_fail"] = 1
                b["lock_fail_lane"] = rng.choice(lanes)
        blocks.append(b)
    return blocks


def slip_gate(rng, tag, nblocks, size):
    """Every block relocks with the same slip, for SLIP_NET saturation."""
    blocks = make_gate(rng, tag, nblocks, "plain")
    for b in blocks[6:]:
        if b["lock_lane"] is None:
            b["lock_lane"] = 0
        b["slip"] = 1
        b["slip_unresolved"] = 0
        b["slip_size"] = size
    return blocks


# ---------------------------------------------------------------------------
# Model
# ---------------------------------------------------------------------------
class Counters:
    def __init__(self, width):
        self.width = width
        self.clear()

    def clear(self):
        self.value = [0] * NUM_LIVE
        self.sat = [0] * NUM_LIVE
        self.unresolved = 0

    def add(self, i, inc):
        if inc == 0 or self.sat[i]:
            return
        if i == SLIP_NET:
            hi = (1 << (self.width - 1)) - 1
            lo = -(1 << (self.width - 1))
            v = self.value[i] + inc
            if v > hi or v < lo:
                self.value[i] = hi if v > hi else lo
                self.sat[i] = 1
            else:
                self.value[i] = v
        else:
            top = (1 << self.width) - 1
            v = self.value[i] + inc
            if v > top:
                self.value[i] = top
                self.sat[i] = 1
            else:
                self.value[i] = v

    def word(self):
        vals = [v & ((1 << 48) - 1) for v in self.value]
        sat = 0
        for i, s in enumerate(self.sat):
            sat |= s << i
        return sat, vals


class Stats:
    """The statistics section, one block at a time."""

    def __init__(self, width):
        self.cnt = Counters(width)
        self.done = False
        self.left = 0
        self.open = False
        self.first_err = 0
        self.last_err = 0
        self.index = 0
        self.gap = 0
        self.gate_acc = [0, 0, 0]
        self.cut_stops = 0
        self.fail_stops = 0
        self.fail_cuts = 0
        self.fail_slips = 0

    def close(self, inc):
        if self.open:
            length = min(self.last_err - self.first_err + 1, EVENT_CLASSES)
            inc[EVENT_1 + length - 1] += 1
            self.open = False

    def block(self, b, e, ctx):
        """Increments of one block, the clear flag, meas_done and the summary."""
        inc = [0] * (NUM_LIVE + 1)
        clear = b["first"] and ctx.measure and ctx.cmd_first
        if clear:
            self.done = False
            self.left = ctx.bits_limit
        if b["first"]:
            self.open = False
            self.gate_acc = [0, 0, 0]
        self.gate_acc[0] |= b["sync_found"]
        self.gate_acc[1] |= b["locked"]
        self.gate_acc[2] |= b["lock_fail"]
        summary = None
        if b["last"] and (ctx.measure or ctx.average):
            summary = (ctx.measure,) + tuple(self.gate_acc)
        stop = False
        if ctx.measure and not self.done:
            inc[GATES] += b["first"]
            inc[SYNC_MISS] += b["sync_miss"]
            gap = ctx.event_gap
            last_checked = max([j for j in range(LANES) if (b["checked"] >> j) & 1], default=-1)
            stop_lane = None
            failed = False
            for j in range(LANES):
                if stop or failed:
                    break
                if (b["data"] >> j) & 1:
                    inc[BITS] += 1
                if (b["checked"] >> j) & 1:
                    inc[CHECKED] += 1
                    inc[ENERGY] += e["yhat"][j] ** 2
                    inc[MSE] += e["error"][j] ** 2
                    inc[PRED_ERR] += e["eps"][j] ** 2
                    if (b["error"] >> j) & 1:
                        inc[ERRORS] += 1
                        if not self.open:
                            self.open = True
                            self.first_err = self.index
                        self.last_err = self.index
                        self.gap = 0
                    elif self.open:
                        self.gap += 1
                    if self.open and self.gap >= gap:
                        self.close(inc)
                    self.index += 1
                    if ctx.bits_limit:
                        self.left -= 1
                        if self.left == 0:
                            stop = True
                            stop_lane = j
                # the failing bit is counted, then nothing after it
                if b["lock_fail"] and j == b["lock_fail_lane"]:
                    failed = True
                    stop_lane = j
                # a relock counts after its own bit
                if j == b["lock_lane"] and not (stop or failed):
                    if b["slip"] and (b["slip_unresolved"] or b["slip_size"]):
                        inc[SLIPS] += 1
                    if b["slip"] and not b["slip_unresolved"]:
                        inc[SLIP_NET] += b["slip_size"]
                    if b["slip"] and b["slip_unresolved"]:
                        inc[UNRESOLVED] = 1
            if b["lock_loss"] and (not (stop or failed) or stop_lane >= last_checked):
                inc[LOCK_LOSS] += 1
            if stop or failed or b["lock_loss"] or b["last"]:
                self.close(inc)
            if stop:
                self.done = True
                self.cut_stops += int(stop_lane != last_checked)
            if failed:
                self.done = True
                self.fail_stops += 1
                self.fail_cuts += int(stop_lane < max(j for j in range(LANES)
                                                      if (b["data"] >> j) & 1))
                self.fail_slips += int(b["slip"] and stop_lane == b["lock_lane"])
        return inc, clear, stop, summary


# ---------------------------------------------------------------------------
# Packing
# ---------------------------------------------------------------------------
def pack_eblk(b, e):
    v = (b["valid"] << 7) | (b["first"] << 6) | (b["last"] << 5) | (b["tag"] << 4) | b["count"]
    v = (v << 8) | b["checked"]
    v = (v << 1) | b["locked"]
    for j in reversed(range(LANES)):
        v = (v << 12) | (e["yhat"][j] & 0xFFF)
    for j in reversed(range(LANES)):
        v = (v << 12) | (e["error"][j] & 0xFFF)
    return v


def pack_pblk(b, e):
    v = (b["valid"] << 7) | (b["first"] << 6) | (b["last"] << 5) | (b["tag"] << 4) | b["count"]
    v = (v << 8) | b["checked"]
    for j in reversed(range(LANES)):
        v = (v << 15) | (e["eps"][j] & 0x7FFF)
    return v


def main(outdir):
    rng = random.Random(SEED)

    # gates with their contexts
    plan = []
    tag = 0

    def add(blocks, ctx, idle=None, stop_after=None):
        nonlocal tag
        for b in blocks:
            b["tag"] = tag
        plan.append(dict(blocks=blocks, ctx=ctx, idle=idle, stop_after=stop_after))
        tag ^= 1

    def measure(nb_gates, limit, gap, width_hint="", slip=None, fail_rate=0.0):
        for g in range(nb_gates):
            ctx = cm.Context(measure=1, cmd_first=int(g == 0), bits_limit=limit, event_gap=gap)
            if slip is not None:
                blocks = slip_gate(rng, 0, rng.randint(300, 340), slip)
            else:
                style = "miss" if rng.random() < 0.1 else "plain"
                blocks = make_gate(rng, 0, rng.randint(8, 60), style, fail_rate)
            add(blocks, ctx, idle=rng.choice((0, 0, 1, 3)))

    for gap in (0, 1, 2, 3, 4, 7, 15, 31):
        measure(rng.randint(3, 8), 0, gap)
    for k in range(12):
        measure(rng.randint(2, 6), rng.randint(1, 900), rng.randint(0, 31))
    # lock failures end the count at their lane, before or after a bits limit
    for k in range(36):
        limit = rng.choice((0, 0, rng.randint(1, 400)))
        measure(rng.randint(2, 4), limit, rng.randint(0, 8),
                fail_rate=rng.choice((0.01, 0.05, 0.2)))
    # a gate without a measure between measures counts nothing
    add(make_gate(rng, 0, 20, "plain", 0.2), cm.Context(measure=0, cmd_first=0, event_gap=4))
    measure(3, 0, 5)
    # average gates have summaries and count nothing
    for k in range(3):
        add(make_gate(rng, 0, rng.randint(10, 30), ("plain", "miss", "nolock")[k], 0.1),
            cm.Context(measure=0, average=1, cmd_first=int(k == 0), event_gap=4))
    measure(2, 0, 3)
    # gates without lock with gates without a mark among them
    rule_first = len(plan)
    for k, style in enumerate(("nolock", "miss", "nolock", "miss", "miss", "nolock")):
        ctx = cm.Context(measure=1, cmd_first=int(k == 0), bits_limit=0, event_gap=4)
        add(make_gate(rng, 0, rng.randint(10, 20), style), ctx, idle=1)
    rule_last = len(plan)
    rule_expect = 3
    # i_stop in the middle of a measure
    measure(3, 0, 3)
    plan[-1]["stop_after"] = 9
    measure(2, 0, 2)
    # SLIP_NET to both ends of the narrow counters
    measure(1, 0, 4, slip=8)
    measure(1, 0, 4, slip=-8)
    measure(4, 0, 4)
    # a long measure that fills the narrow BITS and CHECKED counters
    measure(30, 0, 6)

    # cycles
    stim = []
    contexts = []
    models = {48: Stats(48), 12: Stats(12)}
    expect = {48: [], 12: []}
    halt = {48: False, 12: False}
    pending = []     # (update_cycle, width, inc, clear, stop, summary)
    rule_summaries = []
    stops = set()
    for _ in range(4):
        stim.append(dict(b=None, ctx=0, stop=0))
    for gi, g in enumerate(plan):
        contexts.append(g["ctx"])
        for _ in range(g["idle"] or 0):
            stim.append(dict(b=None, ctx=gi, stop=0))
        for bi, b in enumerate(g["blocks"]):
            while rng.random() < 0.1 and bi > 0:
                stim.append(dict(b=None, ctx=gi, stop=0))
            e = dict(yhat=[rng.choice((rng.randint(-2048, 2047), -2048, 2047, 0))
                           for _ in range(LANES)],
                     error=[rng.choice((rng.randint(-2048, 2047), -2048, 5, 0))
                            for _ in range(LANES)],
                     eps=[rng.choice((rng.randint(-16384, 16383), -16384, 16383, 10240,
                                      rng.randint(-40, 40), 0))
                          for _ in range(LANES)])
            cycle = len(stim)
            stim.append(dict(b=b, e=e, ctx=gi, stop=0))
            if g["stop_after"] is not None and bi == g["stop_after"]:
                stops.add(cycle + 2)
            for w, m in models.items():
                inc, clear, stop, summary = m.block(b, e, g["ctx"])
                if w == 48 and summary is not None and rule_first <= gi < rule_last:
                    rule_summaries.append(summary)
                pending.append((cycle + UPDATE, w, inc, clear, stop, summary))
    for _ in range(24):
        stim.append(dict(b=None, ctx=len(plan) - 1, stop=0))
    for c in stops:
        stim[c]["stop"] = 1

    # counter updates edge by edge, with i_stop freezing until the next clear
    by_cycle = {}
    for item in pending:
        by_cycle.setdefault((item[0], item[1]), []).append(item)
    for w, m in models.items():
        for x in range(len(stim) + UPDATE + 2):
            stop_now = x < len(stim) and stim[x]["stop"]
            clearing = any(item[3] for item in by_cycle.get((x, w), []))
            hold = (halt[w] and not clearing) or stop_now
            changed = False
            done = 0
            summary = None
            clear_now = False
            for (_, _, inc, clear, stop, summ) in by_cycle.get((x, w), []):
                if clear:
                    m.cnt.clear()
                    clear_now = True
                    changed = True
                if not hold:
                    for i, v in enumerate(inc[:NUM_LIVE]):
                        if v:
                            m.cnt.add(i, v)
                            changed = True
                    if inc[UNRESOLVED] and not m.cnt.unresolved:
                        m.cnt.unresolved = 1
                        changed = True
                    done = int(stop)
                if summ is not None:
                    summary = summ
            if stop_now:
                halt[w] = True
            elif clear_now:
                halt[w] = False
            if changed or done or summary is not None:
                sat, vals = m.cnt.word()
                expect[w].append((x + 1, done | (m.cnt.unresolved << 1), summary, sat, vals))

    # coverage of the event classes and saturation
    seen = [0] * EVENT_CLASSES
    for rec in expect[48]:
        for k in range(EVENT_CLASSES):
            seen[k] = max(seen[k], rec[4][EVENT_1 + k])
    assert all(seen), seen
    assert any(rec[3] >> SLIP_NET & 1 for rec in expect[12])
    assert any(rec[1] & 1 for rec in expect[48])
    # the unresolved slip flag is set, and a later measure start clears it
    flags = [rec[1] >> 1 & 1 for rec in expect[48]]
    assert 1 in flags and 0 in flags[flags.index(1):], "unresolved slip flag not covered"
    assert any(rec[2] is not None and not rec[2][0] for rec in expect[48]), "no average summary"
    # a gate without a mark neither counts toward nor breaks the run of gates
    # without lock, which the dispatcher counts from these summaries
    run = 0
    for summary in rule_summaries:
        measured, found, locked, failed = summary
        assert not (locked or failed) or found, summary
        if found:
            run = 0 if locked else run + 1
    assert run == rule_expect, (run, rule_expect)
    assert models[48].cut_stops > 0
    assert models[48].fail_stops > 15 and models[48].fail_cuts > 5, models[48].fail_stops
    assert models[48].fail_slips > 0
    assert any(rec[3] >> BITS & 1 for rec in expect[12])
    # PRED_ERR saturates in the narrow counters, and a later measure clears it
    sat_pred = [rec[3] >> PRED_ERR & 1 for rec in expect[12]]
    assert 1 in sat_pred and 0 in sat_pred[sat_pred.index(1):], "PRED_ERR saturation not covered"

    assert len(plan) <= 256, "the gate index of stim.hex has eight bits"
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "stim.hex"), "w") as f:
        for s in stim:
            if s["b"] is None:
                chk = 0
            else:
                chk = cm.pack(s["b"], cm.CBLK_FIELDS)
            f.write("%02x%01x%024x\n" % (s["ctx"], s["stop"], chk))
    # the error block of each block follows it by ERR_LATENCY cycles
    eblk = [0] * len(stim)
    for c, s in enumerate(stim):
        if s["b"] is not None and c + ERR_LATENCY < len(stim):
            eblk[c + ERR_LATENCY] = pack_eblk(s["b"], s["e"])
    with open(os.path.join(outdir, "eblk.hex"), "w") as f:
        for v in eblk:
            f.write("%064x\n" % v)
    # and the prediction error block follows that by PRED_LATENCY cycles
    pblk = [0] * len(stim)
    for c, s in enumerate(stim):
        if s["b"] is not None and c + ERR_LATENCY + PRED_LATENCY < len(stim):
            pblk[c + ERR_LATENCY + PRED_LATENCY] = pack_pblk(s["b"], s["e"])
    with open(os.path.join(outdir, "pblk.hex"), "w") as f:
        for v in pblk:
            f.write("%040x\n" % v)
    with open(os.path.join(outdir, "ctx.hex"), "w") as f:
        for c in contexts:
            f.write("%s\n" % sg.pack_ctx(c))
    for w in (48, 12):
        with open(os.path.join(outdir, "exp%d.hex" % w), "w") as f:
            for (x, done, summary, sat, vals) in expect[w]:
                summ = 0
                if summary is not None:
                    summ = (0x10 | (summary[0] << 3) | (summary[1] << 2) | (summary[2] << 1)
                            | summary[3])
                f.write("%08x%02x%02x%08x%s\n" % (x, done, summ, sat,
                                                  "".join("%012x" % v for v in reversed(vals))))
    with open(os.path.join(outdir, "meta.hex"), "w") as f:
        f.write("%08x\n%08x\n%08x\n%08x\n" % (len(stim), len(expect[48]), len(expect[12]),
                                            len(contexts)))
    print("gen: %d gates, %d cycles written to %s" % (len(plan), len(stim), outdir))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/chk/stats_count")
