# ---------------------------------------------------------------------------
# gen.py  Histogram of every source, clamping, saturation and readout
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_histo_bins into the folder given.

The model follows the histogram section of the interface specification and
the histogram unit note. Only the selected source carries the gates of a
command, and the other sources carry unrelated traffic that must be ignored.
An abort in cycle a ends counting with the samples at the source inputs up to
cycle a - 1, or a - 3 for ADC samples.
"""

import os
import random
import sys

SEED = 23
LANES = 8
WINDOW = 0x10000
WINDOW_BEATS = WINDOW // 16
SENTINEL = (1 << 128) - 1 - 0x5A5A
NARROW = 4
DONE, ABORTED, BUS_ERROR = 0, 1, 8
ADC, FE, INTERP, EQ, ERROR = range(5)
WIDTH = {ADC: 8, FE: 10, INTERP: 10, EQ: 10, ERROR: 12}
BLOCK_SOURCES = (INTERP, EQ, ERROR)


def empty_cycle(own, ctag):
    return dict(adc_gate=0, adc_valid=0, adc=[0] * LANES, fe_valid=0, fe_gate=0, fe_start=0,
                fe=[0] * LANES, blk={s: None for s in BLOCK_SOURCES}, own=own, ctag=ctag,
                arm=None, abort=0, stall=0, rst=0)


class Stim:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.cyc = []
        self.own = 0
        self.ctag = 0
        self.cmds = []
        self.cmd_tag = 0
        self.junk_gate = {ADC: 0, FE: 0}
        self.junk_in_gate = {s: False for s in BLOCK_SOURCES}
        self.source = ADC
        self.abort_due = False

    def now(self):
        return len(self.cyc)

    def sample(self, src):
        rng = self.rng
        w = WIDTH[src]
        lo, hi = -(1 << (w - 1)), (1 << (w - 1)) - 1
        r = rng.random()
        if r < 0.05:
            return lo
        if r < 0.1:
            return hi
        if r < 0.6:
            return rng.randint(lo, hi)
        return max(lo, min(hi, int(rng.gauss(0, (hi - lo) / 10))))

    def junk(self, cy):
        """Traffic on the sources the current command does not read."""
        rng = self.rng
        for src in (ADC, FE):
            if src == self.source:
                continue
            if rng.random() < 0.02:
                self.junk_gate[src] ^= 1
        if self.source != ADC:
            cy["adc_gate"] = self.junk_gate[ADC]
            cy["adc_valid"] = int(rng.random() < 0.9)
            cy["adc"] = [self.sample(ADC) for _ in range(LANES)]
        if self.source != FE:
            prev = self.cyc[-1]["fe_gate"] if self.cyc else 0
            cy["fe_gate"] = self.junk_gate[FE]
            cy["fe_start"] = int(cy["fe_gate"] and not prev)
            cy["fe_valid"] = int(rng.random() < 0.9)
            cy["fe"] = [self.sample(FE) for _ in range(LANES)]
        for src in BLOCK_SOURCES:
            if src == self.source or rng.random() < 0.1:
                continue
            first = int(not self.junk_in_gate[src])
            last = int(rng.random() < 0.05)
            self.junk_in_gate[src] = not last
            cy["blk"][src] = dict(first=first, last=last, tag=0,
                                  count=rng.randint(0, 7) if last else LANES,
                                  lanes=[self.sample(src) for _ in range(LANES)])

    def idle(self, n):
        for _ in range(n):
            cy = empty_cycle(self.own, self.ctag)
            self.junk(cy)
            self.cyc.append(cy)

    def arm(self, source, shift, offset, gates, offset_region, inject=0):
        cmd = dict(source=source, shift=shift, offset=offset, gates=gates,
                   region=offset_region, tag=self.cmd_tag, inject=inject,
                   delay=self.rng.randint(1, 8), index=len(self.cmds))
        self.cmd_tag ^= 1
        self.cmds.append(cmd)
        self.source = source
        self.idle(1)
        self.cyc[-1]["arm"] = cmd["index"]
        return cmd

    def abort(self):
        self.idle(1)
        self.cyc[-1]["abort"] = 1

    def abort_next(self):
        """An abort in the next cycle of the gate being laid out."""
        self.abort_due = True

    def put(self, cy):
        if self.abort_due:
            cy["abort"] = 1
            self.abort_due = False
        self.cyc.append(cy)

    def adc_lanes(self, fixed):
        """ADC lanes, lane 0 held at fixed and the others kept off it."""
        lanes = [self.sample(ADC) for _ in range(LANES)]
        if fixed is not None:
            lanes = [fixed] + [min(v, fixed - 1) for v in lanes[1:]]
        return lanes

    def gate(self, length, own, ctag, prev_own=None, cut=None, resume=None, fixed=None):
        """One gate of `length` cycles or blocks on the current source."""
        rng = self.rng
        src = self.source
        if src == ADC:
            # the context of the previous gate holds until two cycles after
            # the rise, so a unit that reads it early takes the wrong gate
            self.own, self.ctag = (1 - own, ctag ^ 1) if prev_own is None else prev_own
            self.idle(rng.randint(4, 8))
            for k in range(length):
                if k == cut:
                    if resume is None:
                        break
                    resume()
                if k == 2:
                    self.own, self.ctag = own, ctag
                cy = empty_cycle(self.own, self.ctag)
                self.junk(cy)
                cy["adc_gate"] = 1
                cy["adc_valid"] = int(rng.random() < 0.9)
                cy["adc"] = self.adc_lanes(fixed)
                self.put(cy)
            self.idle(1)
        elif src == FE:
            self.own, self.ctag = own, ctag
            self.idle(rng.randint(2, 6))
            for k in range(length):
                if k == cut:
                    if resume is None:
                        break
                    resume()
                cy = empty_cycle(self.own, self.ctag)
                self.junk(cy)
                cy["fe_gate"] = 1
                cy["fe_start"] = int(k == 0)
                cy["fe_valid"] = int(rng.random() < 0.9)
                cy["fe"] = [self.sample(FE) for _ in range(LANES)]
                self.put(cy)
            self.idle(1)
        else:
            self.own, self.ctag = own, ctag
            self.idle(rng.randint(4, 12))
            for k in range(length):
                if k == cut:
                    if resume is None:
                        break
                    resume()
                while k > 0 and rng.random() < 0.07:
                    self.idle(1)
                cy = empty_cycle(self.own, self.ctag)
                self.junk(cy)
                last = int(k == length - 1)
                cy["blk"][src] = dict(first=int(k == 0), last=last, tag=0,
                                      count=rng.randint(0, 7) if last else LANES,
                                      lanes=[self.sample(src) for _ in range(LANES)])
                self.put(cy)

    def stall(self, start, length, percent=100):
        for c in range(start, min(start + length, len(self.cyc))):
            self.cyc[c]["stall"] = int(self.rng.random() * 100 < percent)

    def reset(self, n):
        self.idle(n)
        for c in self.cyc[-n:]:
            c["rst"] = 1


# ---------------------------------------------------------------------------
# Model
# ---------------------------------------------------------------------------
def bin_of(s, shift, offset):
    return max(0, min(255, (s >> shift) + offset))


def source_events(st, src):
    """Per cycle: (start, end, samples) of the source as the unit sees it."""
    out = []
    prev_adc = 0
    prev_fe = 0
    armed = 0
    for cy in st.cyc:
        start = end = False
        samples = []
        if cy["rst"]:
            armed = 0
            prev_adc = 0
            prev_fe = 0
            out.append((False, False, []))
            continue
        if src == ADC:
            gate = cy["adc_gate"] and armed
            start = bool(gate and not prev_adc)
            end = bool(prev_adc and not gate)
            if gate and cy["adc_valid"]:
                samples = list(cy["adc"])
            prev_adc = gate
            if not cy["adc_gate"]:
                armed = 1
        elif src == FE:
            start = bool(cy["fe_start"])
            end = bool(prev_fe and not cy["fe_gate"])
            if cy["fe_valid"] and cy["fe_gate"]:
                samples = list(cy["fe"])
            prev_fe = cy["fe_gate"]
        else:
            b = cy["blk"][src]
            if b is not None:
                start = bool(b["first"])
                end = bool(b["last"])
                samples = b["lanes"][:b["count"]]
        out.append((start, end, samples))
    return out


def run_model(st):
    records = []
    images = {32: {}, NARROW: {}}
    events = {s: source_events(st, s) for s in range(5)}
    ncyc = len(st.cyc)
    arms = [k for k in range(ncyc) if st.cyc[k]["arm"] is not None]
    for a in arms:
        cm = st.cmds[st.cyc[a]["arm"]]
        src = cm["source"]
        lag = 2 if src == ADC else 0
        ev = events[src]
        counts = [0] * 256
        samples = 0
        started = 0
        ended = 0
        taking = False
        status = None
        for u in range(a + 1, ncyc):
            # the source of cycle c reaches the counting stage in cycle u,
            # with the context of cycle c (ADC: c + 2)
            if st.cyc[u]["rst"]:
                status = "reset"
                break
            if st.cyc[u - 1]["abort"] and u - 1 > a:
                status = ABORTED
                break
            c = u - 1 - lag
            start, end, smp = ev[c]
            take = taking
            if start:
                ctx = st.cyc[c + lag]
                take = bool(ctx["own"] and ctx["ctag"] == cm["tag"])
                if take:
                    started += 1
            if take:
                for s in smp:
                    counts[bin_of(s, cm["shift"], cm["offset"])] += 1
                    samples += 1
            taking = take and not end
            if take and end:
                ended += 1
                if ended == cm["gates"]:
                    status = DONE
                    break
        if status == DONE:
            # the readout needs 64 cycles in which the DMA takes beats
            free = 0
            for v in range(u + 6, ncyc):
                if st.cyc[v]["rst"]:
                    status = "reset"
                    break
                if st.cyc[v]["abort"]:
                    assert free == 0, "abort in mid-readout cannot be predicted"
                    status = ABORTED
                    break
                free += not st.cyc[v]["stall"]
                if free >= 80:
                    break
        if status == "reset":
            continue
        assert status is not None, "command %d never ends" % cm["index"]
        if status == DONE and cm["inject"]:
            status = BUS_ERROR
        written = status != ABORTED
        for width, image in images.items():
            top = (1 << width) - 1
            if written:
                base = cm["region"] >> 4
                for k in range(64):
                    v = 0
                    for j in range(4):
                        v |= min(counts[4 * k + j], top) << (32 * j)
                    image[base + k] = v
        records.append(dict(index=cm["index"], status=status, samples=samples, gates=started,
                            bytes=1024 if written else 0, error=cm["inject"],
                            counts=counts))
    return images, records


# ---------------------------------------------------------------------------
# Scenarios
# ---------------------------------------------------------------------------
def build():
    st = Stim(SEED)
    rng = st.rng
    st.idle(10)
    region = [0]

    def next_region():
        r = region[0]
        region[0] += 0x400
        return r

    def histo(source, shift, offset, gates, owned, inject=0, stall=None, gap=64, fixed=None):
        """owned lists the gate plan: 1 owned, 0 unowned, 2 the other tag."""
        c = st.arm(source, shift, offset, gates, next_region(), inject)
        st.idle(30)
        for kind in owned:
            length = rng.randint(40, 160) if source in (ADC, FE) else rng.randint(30, 150)
            if kind == 1:
                st.gate(length, 1, c["tag"], fixed=fixed)
            elif kind == 0:
                st.gate(length, 0, c["tag"])
            else:
                st.gate(length, 1, c["tag"] ^ 1)
            st.idle(gap)
        mark = st.now()
        st.idle(700)
        if stall is not None:
            st.stall(mark, 700, stall)
        return c

    # every source, clamping at both ends, foreign and unowned gates between
    histo(ADC, 0, 128, 3, (1, 0, 1, 2, 1, 1))
    histo(ADC, 0, 200, 2, (1, 1), stall=50)
    histo(FE, 2, 100, 2, (2, 1, 0, 1), stall=30)
    histo(INTERP, 1, 128, 2, (1, 0, 1))
    histo(EQ, 0, -300, 1, (0, 1), stall=70)
    histo(ERROR, 3, 200, 2, (1, 2, 1))
    histo(ERROR, 0, 128, 1, (1,))
    histo(INTERP, 15, 5, 1, (1,))
    histo(FE, 0, 511, 1, (1,))
    histo(EQ, 4, -512, 1, (1,))
    # the same source right after, so its bins must have been cleared
    histo(ERROR, 0, 128, 2, (1, 1), stall=20)
    # many samples in few bins, so the narrow bins saturate
    histo(ADC, 6, 2, 2, (1, 1))
    # one lane alone fills bin 255, so a lane that wraps shows
    histo(ADC, 0, 128, 1, (1,), fixed=127)
    # a bus error
    histo(INTERP, 2, 60, 1, (1,), inject=1)

    # abort in mid-gate, then the same source again
    c = st.arm(ADC, 0, 128, 3, next_region())
    st.idle(30)
    st.gate(100, 1, c["tag"])
    st.idle(64)
    st.gate(150, 1, c["tag"], cut=70, resume=st.abort_next)
    st.idle(200)
    histo(ADC, 0, 128, 1, (1,))

    # abort in mid-gate on a block source
    c = st.arm(ERROR, 1, 128, 2, next_region())
    st.idle(30)
    st.gate(100, 1, c["tag"], cut=50, resume=st.abort_next)
    st.idle(200)
    histo(ERROR, 1, 128, 1, (1,))

    # abort while the readout waits for the DMA
    c = st.arm(EQ, 1, 100, 1, next_region())
    st.idle(30)
    st.gate(80, 1, c["tag"])
    mark = st.now()
    st.idle(300)
    st.abort()
    st.stall(mark, 301)
    st.idle(200)
    histo(EQ, 1, 100, 1, (1,))

    # reset in mid-gate, then a histogram armed in the first cycle after it
    c = st.arm(ADC, 0, 128, 2, next_region())
    st.idle(30)
    st.gate(100, 1, c["tag"])
    st.idle(64)
    st.gate(150, 1, c["tag"], cut=60)
    st.reset(3)
    histo(ADC, 0, 128, 1, (1,))
    histo(FE, 0, 128, 1, (1,))
    return st


def fmt_hdr(b):
    if b is None:
        return 0
    return (1 << 7) | (b["first"] << 6) | (b["last"] << 5) | (b["tag"] << 4) | b["count"]


def fmt_lanes(lanes, width):
    v = 0
    for j, s in enumerate(lanes):
        v |= (s & ((1 << width) - 1)) << (width * j)
    return v


def main(outdir):
    st = build()
    images, records = run_model(st)
    statuses = sorted({r["status"] for r in records})
    assert statuses == [DONE, ABORTED, BUS_ERROR], statuses
    assert any(r["counts"][0] and r["counts"][255] for r in records)
    assert any(max(r["counts"]) > (1 << NARROW) for r in records)

    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "stim.hex"), "w") as f:
        for cy in st.cyc:
            f1 = (cy["adc_gate"] << 3) | (cy["adc_valid"] << 2) | (cy["fe_valid"] << 1) | cy["fe_gate"]
            f2 = (cy["fe_start"] << 3) | (cy["own"] << 2) | (cy["ctag"] << 1) | int(cy["arm"] is not None)
            f3 = (cy["abort"] << 3) | (cy["stall"] << 2) | (cy["rst"] << 1)
            b = cy["blk"]
            f.write("%01x%01x%01x%02x%016x%020x%02x%020x%02x%020x%02x%024x\n" % (
                f1, f2, f3, cy["arm"] or 0, fmt_lanes(cy["adc"], 8), fmt_lanes(cy["fe"], 10),
                fmt_hdr(b[INTERP]), fmt_lanes(b[INTERP]["lanes"], 10) if b[INTERP] else 0,
                fmt_hdr(b[EQ]), fmt_lanes(b[EQ]["lanes"], 10) if b[EQ] else 0,
                fmt_hdr(b[ERROR]), fmt_lanes(b[ERROR]["lanes"], 12) if b[ERROR] else 0))
    with open(os.path.join(outdir, "cmds.hex"), "w") as f:
        for cm in st.cmds:
            w1 = cm["source"] | (cm["shift"] << 8) | ((cm["offset"] & 0x3FF) << 16)
            f.write("%08x%08x%08x%08x%01x%01x%02x\n" % (w1, cm["gates"], cm["region"], 0x400,
                                                       cm["tag"], cm["inject"], cm["delay"]))
    with open(os.path.join(outdir, "records.hex"), "w") as f:
        for r in records:
            f.write("%02x%012x%08x%08x%01x\n" % (r["status"], r["samples"], r["gates"],
                                               r["bytes"], r["error"]))
    for width, image in images.items():
        with open(os.path.join(outdir, "image%d.hex" % width), "w") as f:
            for a in range(WINDOW_BEATS):
                f.write("%032x\n" % image.get(a, SENTINEL))
    with open(os.path.join(outdir, "meta.hex"), "w") as f:
        f.write("%08x\n%08x\n%08x\n%08x\n" % (len(st.cyc), len(st.cmds), len(records), WINDOW))
    for r in records:
        print("gen: command %d status %d samples %d gates %d" %
              (r["index"], r["status"], r["samples"], r["gates"]))
    print("gen: %d cycles, %d commands" % (len(st.cyc), len(st.cmds)))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/sh/histo_bins")
