# ---------------------------------------------------------------------------
# gen.py  Stream beats, trailers, ends and results against a model
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_stream_gates into the folder given.

The model follows the stream section of the interface specification and the
stream unit note: a data beat is due two cycles after the block that
completes it is at i_chk (one cycle after an abort for the beat an abort
flushes), a due beat that the DMA cannot take is lost, and one place of the
region is always kept for the trailer.
"""

import os
import random
import sys

SEED = 11
LANES = 8
BEAT_LAT = 2
ABORT_LAT = 1
WINDOW = 0x200000
WINDOW_BEATS = WINDOW // 16
SENTINEL = (1 << 128) - 1 - 0x5A5A
DONE, ABORTED, TRUNCATED, BUS_ERROR, OVERRUN = 0, 1, 7, 8, 9


# ---------------------------------------------------------------------------
# Stimulus
# ---------------------------------------------------------------------------
class Stim:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.cyc = []
        self.own = 0
        self.ctag = 0
        self.hdr_tag = 0
        self.cmds = []
        self.cmd_tag = 0

    def now(self):
        return len(self.cyc)

    def idle(self, n):
        for _ in range(n):
            self.cyc.append(dict(blk=None, own=self.own, ctag=self.ctag, arm=None, abort=0,
                                 stall=0, rst=0))

    def arm(self, errors, gates, offset, length, inject=0, delay=None):
        cmd = dict(errors=errors, gates=gates, offset=offset, length=length, tag=self.cmd_tag,
                   inject=inject, delay=delay if delay is not None else self.rng.randint(1, 8),
                   index=len(self.cmds))
        self.cmd_tag ^= 1
        self.cmds.append(cmd)
        self.idle(1)
        self.cyc[-1]["arm"] = cmd["index"]
        return cmd

    def abort(self):
        self.idle(1)
        self.cyc[-1]["abort"] = 1

    def gate(self, nbits, own, ctag, error_rate=0.02, gap_prob=0.07, lead=12, mark=None,
             cut=None, resume=None):
        """One gate at the checker output. Returns the cycles of its blocks.

        cut stops the gate before that block, and resume, if given, is called
        there and the remaining blocks follow it."""
        rng = self.rng
        self.own, self.ctag = own, ctag
        self.idle(lead)
        bits = [rng.getrandbits(1) for _ in range(nbits)]
        errs = [int(rng.random() < error_rate) for _ in range(nbits)]
        nfull = nbits // LANES
        counts = [LANES] * nfull + [nbits % LANES]
        cycles = []
        pos = 0
        for bi, count in enumerate(counts):
            if bi == cut:
                if resume is None:
                    break
                resume()
            while bi > 0 and rng.random() < gap_prob:
                self.idle(1)
            b = 0
            e = 0
            for j in range(count):
                b |= bits[pos + j] << j
                e |= errs[pos + j] << j
            # lanes past count carry junk that the stream must drop
            b |= rng.getrandbits(8) & ~((1 << count) - 1) & 0xFF
            e |= rng.getrandbits(8) & ~((1 << count) - 1) & 0xFF
            pos += count
            self.idle(1)
            self.cyc[-1]["blk"] = dict(first=int(bi == 0), last=int(bi == len(counts) - 1),
                                       count=count, bits=b, error=e, tag=self.hdr_tag)
            cycles.append(self.now() - 1)
            if mark is not None and bi == mark[0]:
                mark[1](self.now() - 1)
        self.hdr_tag ^= 1
        return cycles

    def stall(self, start, length):
        for c in range(start, min(start + length, len(self.cyc))):
            self.cyc[c]["stall"] = 1

    def reset(self, n):
        self.idle(n)
        for c in self.cyc[-n:]:
            c["rst"] = 1


# ---------------------------------------------------------------------------
# Model
# ---------------------------------------------------------------------------
def capacity(cmd):
    left = (WINDOW >> 8) - (cmd["offset"] >> 8)
    left_beats = 0 if left < 0 else left * 16
    length_beats = cmd["length"] >> 4
    if length_beats != 0 and length_beats < left_beats:
        return length_beats
    return left_beats


def trailer_word(gate, bits, abort, overrun, truncated):
    flags = abort | (overrun << 1) | (truncated << 2)
    return (bits & 0xFFFFFFFF) | (flags << 32) | ((gate & 0xFFFFFFFF) << 64)


def run_model(st):
    """Cycle by cycle over the stimulus. Returns memory writes and records."""
    mem = {}
    records = []
    cmd = None
    pending = {}          # due cycle -> event
    ncyc = len(st.cyc)

    def start(c, k):
        nonlocal cmd
        cm = st.cmds[k]
        cmd = dict(cm=cm, run_from=c + 2, started=0, in_gate=False, gate=0, acc=[],
                   pack_done=False, stopped=False, stop_cycle=None, room=capacity(cm),
                   first=None, second=None, gate_bits=0, bits=0, beats=0, status=None,
                   written=0, close_wait=False)
        pending.clear()

    def beat_of(cm, acc):
        """acc is a list of (bit, err) pairs in time order."""
        v = 0
        if cm["errors"]:
            for i, (b, e) in enumerate(acc):
                v |= b << i
                v |= e << (64 + i)
        else:
            for i, (b, e) in enumerate(acc):
                v |= b << i
        return v

    def write(value):
        cm = cmd["cm"]
        addr = (cm["offset"] >> 4) + cmd["written"]
        assert cmd["written"] < capacity(cm)
        mem[addr] = value
        cmd["written"] += 1
        cmd["beats"] += 1

    for c in range(ncyc):
        cy = st.cyc[c]
        if cy["rst"]:
            cmd = None
            pending.clear()
            continue
        if cy["arm"] is not None:
            assert cmd is None, "arm while busy at %d" % c
            start(c, cy["arm"])
        # pack stage: block of cycle c - 1 and abort of cycle c
        if cmd is not None and not cmd["pack_done"] and not cmd["stopped"] and c >= cmd["run_from"] - 1:
            cm = cmd["cm"]
            per_beat = 64 if cm["errors"] else 128
            if cy["abort"]:
                cmd["pack_done"] = True
                ev = dict(start=False, beat=None, end=cmd["in_gate"], abort=1, final=True,
                          gate=cmd["gate"])
                if cmd["in_gate"] and cmd["acc"]:
                    ev["beat"] = (beat_of(cm, cmd["acc"]), len(cmd["acc"]))
                cmd["in_gate"] = False
                pending[c + ABORT_LAT] = ev
            elif c >= cmd["run_from"]:
                prev = st.cyc[c - 1]
                b = prev["blk"]
                if b is not None:
                    take = False
                    ev = dict(start=False, beat=None, end=False, abort=0, final=False,
                              gate=cmd["gate"])
                    if b["first"]:
                        ok = (prev["own"] and prev["ctag"] == cm["tag"] and
                              (cm["gates"] == 0 or cmd["started"] < cm["gates"]))
                        if ok:
                            take = True
                            cmd["gate"] = cmd["started"]
                            cmd["started"] += 1
                            cmd["acc"] = []
                            ev["start"] = True
                            ev["gate"] = cmd["gate"]
                    else:
                        take = cmd["in_gate"]
                    if take:
                        for j in range(b["count"]):
                            cmd["acc"].append(((b["bits"] >> j) & 1, (b["error"] >> j) & 1))
                        cmd["in_gate"] = not b["last"]
                        if b["last"]:
                            if cmd["acc"]:
                                ev["beat"] = (beat_of(cm, cmd["acc"]), len(cmd["acc"]))
                            cmd["acc"] = []
                            ev["end"] = True
                            if cm["gates"] and cmd["started"] == cm["gates"]:
                                ev["final"] = True
                                cmd["pack_done"] = True
                        elif len(cmd["acc"]) == per_beat:
                            ev["beat"] = (beat_of(cm, cmd["acc"]), per_beat)
                            cmd["acc"] = []
                        pending[c + 1] = ev
        # output stage
        if cmd is None:
            continue
        cm = cmd["cm"]
        ready = not cy["stall"] and c >= cmd["run_from"]
        first_valid = cmd["first"] is not None
        pop = first_valid and ready
        ev = pending.pop(c, None)
        live = c >= cmd["run_from"] and not cmd["stopped"]
        if pop:
            write(cmd["first"])
            cmd["first"] = cmd["second"]
            cmd["second"] = None
        if live and ev is not None:
            if ev["start"]:
                cmd["gate_bits"] = 0
            truncate = overrun = push = False
            if ev["beat"] is not None:
                if cmd["room"] < 2:
                    truncate = True
                elif first_valid or not ready:
                    overrun = True
                else:
                    push = True
            elif ev["end"] and first_valid and not ready:
                overrun = True
            if push:
                write(ev["beat"][0])
                cmd["gate_bits"] += ev["beat"][1]
                cmd["bits"] += ev["beat"][1]
                cmd["room"] -= 1
            due = ev["end"] or truncate or overrun
            if due:
                cmd["room"] -= 1
                t = trailer_word(ev["gate"], cmd["gate_bits"], ev["abort"], int(overrun),
                                 int(truncate))
                if not first_valid or pop:
                    cmd["first"] = t
                else:
                    assert cmd["second"] is None
                    cmd["second"] = t
            region_out = ev["end"] and not truncate and not overrun and not ev["final"] and \
                cmd["room"] == 0
            if truncate or overrun or ev["final"] or region_out:
                cmd["stopped"] = True
                if ev["abort"]:
                    cmd["status"] = ABORTED
                elif truncate or region_out:
                    cmd["status"] = TRUNCATED
                elif overrun:
                    cmd["status"] = OVERRUN
                else:
                    cmd["status"] = DONE
        if cmd["stopped"] and cmd["first"] is None and cmd["second"] is None and \
                not cmd["close_wait"]:
            cmd["close_wait"] = True
            status = cmd["status"]
            if status == DONE and cm["inject"]:
                status = BUS_ERROR
            records.append(dict(index=cm["index"], status=status, bits=cmd["bits"],
                                gates=cmd["started"], beats=cmd["beats"],
                                bytes=cmd["written"] * 16, error=cm["inject"], cycle=c))
            cmd = None
    return mem, records


# ---------------------------------------------------------------------------
# Scenarios
# ---------------------------------------------------------------------------
def build():
    st = Stim(SEED)
    rng = st.rng
    st.idle(8)

    # bits only, three gates 64 cycles apart, partial and empty last blocks
    c = st.arm(0, 3, 0x0000, 0x2000)
    st.idle(30)
    for n in (1000, 128, 131):
        st.gate(n, 1, c["tag"], lead=52)
    st.idle(200)

    # bits and errors, four gates with foreign and unowned gates between,
    # trailers held back by short stalls
    c = st.arm(1, 4, 0x2000, 0x2000)
    st.idle(30)
    st.gate(300, 1, c["tag"] ^ 1, error_rate=0.1)
    ends = []
    for n in (700, 5, 0, 2000):
        cyc = st.gate(n, 1, c["tag"], error_rate=0.1, lead=52)
        ends.append(cyc[-1])
        st.gate(200, 0, c["tag"], error_rate=0.1, lead=20)
    for e in ends:
        st.stall(e + BEAT_LAT + 1, rng.randint(1, 6))
    st.idle(200)

    # until abort, aborted in mid-gate, with a partial beat pending
    c = st.arm(1, 0, 0x4000, 0x1000)
    st.idle(30)
    st.gate(400, 1, c["tag"])
    st.gate(333, 1, c["tag"], lead=64)

    # the third gate is cut by the abort, and its rest is ignored
    def abort_here():
        st.idle(3)
        st.abort()
        st.idle(40)

    st.gate(243, 1, c["tag"], lead=64, cut=21, resume=abort_here)
    st.own = 0
    st.idle(200)

    # until abort, aborted between gates
    c = st.arm(0, 0, 0x5000, 0x400)
    st.idle(30)
    st.gate(500, 1, c["tag"])
    st.own = 0
    st.idle(80)
    st.abort()
    st.idle(200)

    # overrun: the DMA stops taking beats in mid-gate
    c = st.arm(1, 2, 0x6000, 0x4000)
    st.idle(30)
    st.gate(1000, 1, c["tag"])
    hold = []
    st.gate(5000, 1, c["tag"], lead=64, mark=(300, hold.append))
    st.gate(800, 1, c["tag"], lead=64)
    st.idle(100)
    st.stall(hold[0], 900)
    st.idle(900)

    # a beat due while the previous gate's trailer leaves is lost
    c = st.arm(1, 3, 0x0E000, 0x1000)
    st.idle(30)
    cyc = st.gate(300, 1, c["tag"])
    nxt = st.gate(700, 1, c["tag"], lead=64)
    st.idle(100)
    st.stall(cyc[-1] + BEAT_LAT + 1, nxt[7] + BEAT_LAT - (cyc[-1] + BEAT_LAT + 1))
    st.idle(150)

    # so is an empty gate that ends while the previous trailer waits
    c = st.arm(0, 3, 0x0F000, 0x1000)
    st.idle(30)
    cyc = st.gate(200, 1, c["tag"])
    st.gate(0, 1, c["tag"], lead=30)
    st.idle(100)
    st.stall(cyc[-1] + BEAT_LAT + 1, 100)
    st.idle(150)

    # truncated in mid-gate
    c = st.arm(0, 5, 0xA000, 0x140)
    st.idle(30)
    st.gate(1500, 1, c["tag"])
    st.gate(2000, 1, c["tag"], lead=64)
    st.gate(100, 1, c["tag"], lead=64)
    st.idle(200)

    # the first trailer fills the region exactly while gates remain
    c = st.arm(1, 3, 0xB000, 0xB0)
    st.idle(30)
    st.gate(640, 1, c["tag"])
    st.gate(64, 1, c["tag"], lead=64)
    st.idle(200)

    # length zero runs to the window end
    c = st.arm(0, 1, WINDOW - 0x100, 0)
    st.idle(30)
    st.gate(3000, 1, c["tag"])
    st.idle(200)

    # a bus error turns DONE into BUS_ERROR
    c = st.arm(0, 1, 0xC000, 0x1000, inject=1)
    st.idle(30)
    st.gate(300, 1, c["tag"])
    st.idle(200)

    # abort in the cycle after arm
    c = st.arm(1, 0, 0xD000, 0x100)
    st.abort()
    st.idle(200)

    # reset in mid-gate, then a command armed in the first cycle after reset
    c = st.arm(1, 2, 0xD100, 0x1000)
    st.idle(30)
    st.gate(900, 1, c["tag"], cut=80)
    st.reset(3)
    c = st.arm(0, 1, 0xE100, 0x800)
    st.own = 0
    st.idle(30)
    st.gate(1200, 1, c["tag"])
    st.idle(200)

    # the largest gate count, mostly empty gates back to back, so the stream
    # ends after gate 65,534 and every trailer carries its own gate number
    c = st.arm(0, 0xFFFF, 0x20000, 0x100100)
    st.idle(30)
    st.gate(300, 1, c["tag"])
    for _ in range(0xFFFF - 2):
        st.gate(0, 1, c["tag"], lead=0 if rng.random() < 0.8 else rng.randint(1, 3))
    st.gate(77, 1, c["tag"], lead=5)
    st.idle(20)
    st.gate(40, 1, c["tag"])
    st.idle(200)
    return st


def main(outdir):
    st = build()
    mem, records = run_model(st)
    statuses = sorted({r["status"] for r in records})
    assert statuses == [DONE, ABORTED, TRUNCATED, BUS_ERROR, OVERRUN], statuses
    assert len(records) == len(st.cmds) - 1

    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "stim.hex"), "w") as f:
        for cy in st.cyc:
            b = cy["blk"]
            w = 0
            if b is not None:
                w = (b["bits"] | (b["error"] << 8) | (b["count"] << 16) | (1 << 20)
                     | (b["first"] << 21) | (b["last"] << 22) | (b["tag"] << 23))
            w |= (cy["own"] << 24) | (cy["ctag"] << 25) | (int(cy["arm"] is not None) << 26)
            w |= (cy["abort"] << 27) | (cy["stall"] << 28) | (cy["rst"] << 29)
            w |= (cy["arm"] or 0) << 32
            f.write("%010x\n" % w)
    with open(os.path.join(outdir, "cmds.hex"), "w") as f:
        for cm in st.cmds:
            w1 = cm["errors"]
            w2 = cm["gates"]
            f.write("%08x%08x%08x%08x%01x%01x%02x\n" % (w1, w2, cm["offset"], cm["length"],
                                                       cm["tag"], cm["inject"], cm["delay"]))
    with open(os.path.join(outdir, "records.hex"), "w") as f:
        for r in records:
            f.write("%02x%012x%08x%08x%08x%01x\n" % (r["status"], r["bits"], r["gates"],
                                                     r["beats"], r["bytes"], r["error"]))
    with open(os.path.join(outdir, "image.hex"), "w") as f:
        for a in range(WINDOW_BEATS):
            f.write("%032x\n" % mem.get(a, SENTINEL))
    with open(os.path.join(outdir, "meta.hex"), "w") as f:
        f.write("%08x\n%08x\n%08x\n%08x\n" % (len(st.cyc), len(st.cmds), len(records), WINDOW))
    for r in records:
        print("gen: command %d status %d bits %d gates %d beats %d" %
              (r["index"], r["status"], r["bits"], r["gates"], r["beats"]))
    print("gen: %d cycles, %d commands, %d beats written" % (len(st.cyc), len(st.cmds), len(mem)))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/sh/stream_gates")
