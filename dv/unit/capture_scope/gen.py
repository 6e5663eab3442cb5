# ---------------------------------------------------------------------------
# gen.py  Scope probes, triggers, stalls and aborts against the model
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_capture_scope into the folder given.

The tap streams are synthetic but keep the fixed latencies of the sample
path: the front end follows the ADC by 5 cycles, the repacked blocks of a
gate start 16 cycles after its ADC samples, the checker and alignment blocks
follow the repacked blocks by 266 cycles, and the error blocks follow the
checker by 3. Only the headers and the fields that the capture reads carry
meaning.
"""

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import cap_model as cm  # noqa: E402

SEED = 11
LANES = 8
CYCLES = 56000
STALL_RATE = 0.15
RESET_CYCLES = 3
REGION_BASE = 0


# ---------------------------------------------------------------------------
# Tap streams
# ---------------------------------------------------------------------------
def empty_cycle():
    hdr = dict(valid=0, first=0, last=0, tag=0, count=0)
    return dict(
        stall=0, event_gap=4, adc_valid=0, adc=[0] * LANES, gate=0, index=0,
        fe_valid=0, fe_gate=0, fe_start=0, fe_index=0, fe=[0] * LANES,
        rblk=dict(hdr=dict(hdr), passq=0, main=[0] * LANES, offs=[0] * LANES),
        ablk=dict(hdr=dict(hdr), passq=0, y=[0] * LANES, offs=[0] * LANES),
        eblk=dict(hdr=dict(hdr), checked=0, locked=0, error=[0] * LANES),
        cblk=dict(hdr=dict(hdr), bits=0, ref_bits=0, data=0, checked=0, error=0, locked=0,
                  position=0, sync_found=0, lock_loss=0),
        timing=dict(valid=0, acquiring=0, phase_error=0, integrator=0, nco=0))


def build_streams(rng, quiet):
    st = [empty_cycle() for _ in range(CYCLES)]
    rs = lambda bits: rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)  # noqa: E731

    # gates and index pulses on the ADC timeline
    gates = []
    t = 150
    while t < CYCLES - 2200:
        length = rng.randint(500, 1400)
        gates.append((t, t + length))
        t += length + rng.randint(60, 250)
    for t in range(1000, CYCLES - 400, 2900):
        st[t]["index"] = st[t + 1]["index"] = 1

    # ADC samples, a slow wave with noise so that level crossings are sparse
    in_gate = [0] * CYCLES
    for s, e in gates:
        for t in range(s, e):
            in_gate[t] = 1
    phase = 0
    for t in range(CYCLES):
        c = st[t]
        c["adc_valid"] = int(rng.random() < 0.9)
        c["gate"] = in_gate[t]
        for i in range(LANES):
            phase += 1
            wave = 90 if (phase // 700) % 2 else -90
            c["adc"][i] = max(-128, min(127, wave + rng.randint(-20, 20)))

    # front end and timing probe
    for t in range(5, CYCLES):
        a, c = st[t - 5], st[t]
        c["fe_valid"], c["fe_gate"], c["fe_index"] = a["adc_valid"], a["gate"], a["index"]
        c["fe_start"] = int(a["gate"] and not st[t - 6]["gate"])
        c["fe"] = [4 * x for x in a["adc"]]
    start = 0
    for t in range(12, CYCLES):
        tp = st[t]["timing"]
        tp["valid"] = st[t - 7]["fe_gate"]
        if tp["valid"] and not st[t - 1]["timing"]["valid"]:
            start = t
        tp["acquiring"] = int(tp["valid"] and t - start < 256)
        tp["phase_error"] = rs(16) & 0xFFFF
        tp["integrator"] = rng.getrandbits(32)
        tp["nco"] = rng.getrandbits(34)

    # blocks of each gate
    gap_choices = [0, 1, 2, 4, 4, 8, 31]

    # Some errors get a partner 1 to 7 correct bits past the event gap, so
    # that the run carried out of a block decides whether a new event starts.
    # A separate random source keeps the rest of the stimulus unchanged.
    pair_rng = random.Random(SEED + 1)
    for g, (s, e) in enumerate(gates):
        tag = g & 1
        cycles = [s + 16] + [t for t in range(s + 17, e + 16) if rng.random() < 0.6] + [e + 16]
        last_count = rng.choice([0, 0, 1, 3, 5, 7])
        sync_block = rng.randint(2, 5)
        sync_lane = rng.randrange(LANES)
        lock_block = sync_block + rng.randint(1, 3)
        gap = rng.choice(gap_choices)
        bad = False
        unlocked_until = -1
        checked_bits = 0
        pair_at = None
        for b, t in enumerate(cycles):
            last = b == len(cycles) - 1
            count = last_count if last else LANES
            hdr = dict(valid=1, first=int(b == 0), last=int(last), tag=tag, count=count)
            rb = st[t]["rblk"]
            rb["hdr"] = dict(hdr)
            rb["passq"] = rng.randrange(4)
            rb["main"] = [rs(10) for _ in range(LANES)]
            rb["offs"] = [rs(10) for _ in range(LANES)]
            tc = t + cm.LAT_INTERP
            if tc + cm.ERR_LATENCY >= CYCLES:
                continue
            cb = st[tc]["cblk"]
            cb["hdr"] = dict(hdr)
            cb["bits"] = rng.getrandbits(8)
            mask = (1 << count) - 1
            data = 0
            if b == sync_block:
                data = mask & ~((1 << sync_lane) - 1) & 0xFF
                cb["sync_found"] = 1
            elif b > sync_block:
                data = mask
            cb["data"] = data
            if b >= sync_block:
                cb["position"] = (8 * (b - sync_block) - sync_lane) & 0xFFFFFFFF
            checked = 0
            error = 0
            loss = 0
            if b >= lock_block and b > unlocked_until:
                cb["locked"] = 1
                checked = data
                if rng.random() < 0.004 and not last and count:
                    loss = 1
                    checked = data & ((1 << rng.randint(1, LANES)) - 1)
                    unlocked_until = b + 3
                for i in range(LANES):
                    if checked >> i & 1:
                        bad = (rng.random() < 0.4) if bad else (rng.random() < 0.0025)
                        if quiet[0] <= tc < quiet[1]:
                            bad = False
                        if bad and rng.random() < 0.5:
                            error |= 1 << i
                        if pair_at == checked_bits:
                            if not quiet[0] <= tc < quiet[1]:
                                error |= 1 << i
                            pair_at = None
                        elif error >> i & 1 and pair_at is None and pair_rng.random() < 0.3:
                            pair_at = checked_bits + gap + pair_rng.randint(1, 7)
                        checked_bits += 1
            cb["checked"] = checked
            cb["error"] = error
            cb["lock_loss"] = loss
            cb["ref_bits"] = cb["bits"] ^ error
            ab = st[tc]["ablk"]
            ab["hdr"] = dict(hdr)
            ab["passq"] = rng.randrange(4)
            ab["y"] = [rs(10) for _ in range(LANES)]
            ab["offs"] = [rs(10) for _ in range(LANES)]
            te = tc + cm.ERR_LATENCY
            eb = st[te]["eblk"]
            eb["hdr"] = dict(hdr)
            eb["checked"] = checked
            eb["locked"] = cb["locked"]
            eb["error"] = [rs(12) for _ in range(LANES)]
            if b == 0:
                for u in range(tc, CYCLES):
                    st[u]["event_gap"] = gap
    return st, gates


# ---------------------------------------------------------------------------
# Packing, most significant field first as in the packed structs
# ---------------------------------------------------------------------------
class Packer:
    def __init__(self):
        self.value = 0
        self.width = 0

    def put(self, width, value):
        self.value = (self.value << width) | (value & ((1 << width) - 1))
        self.width += width

    def lanes(self, width, values):
        for v in reversed(values):
            self.put(width, v)

    def mask(self, values):
        self.put(LANES, values)


def pack_hdr(p, hdr):
    p.put(1, hdr["valid"])
    p.put(1, hdr["first"])
    p.put(1, hdr["last"])
    p.put(1, hdr["tag"])
    p.put(4, hdr["count"])


def pack_cycle(c):
    p = Packer()
    p.put(1, c["stall"])
    p.put(5, c["event_gap"])
    p.put(1, c["adc_valid"])
    p.lanes(8, c["adc"])
    p.put(1, c["gate"])
    p.put(1, c["index"])
    # fvec_t
    p.put(1, c["fe_valid"])
    p.put(1, c["fe_gate"])
    p.put(1, c["fe_start"])
    p.put(1, c["fe_index"])
    p.lanes(10, c["fe"])
    # rblk_t
    rb = c["rblk"]
    pack_hdr(p, rb["hdr"])
    p.put(2, rb["passq"])
    p.lanes(10, rb["main"])
    p.lanes(10, rb["offs"])
    # ablk_t
    ab = c["ablk"]
    pack_hdr(p, ab["hdr"])
    p.put(2, ab["passq"])
    p.lanes(10, [0] * LANES)
    p.lanes(10, ab["y"])
    p.lanes(10, ab["offs"])
    # eblk_t
    eb = c["eblk"]
    pack_hdr(p, eb["hdr"])
    p.mask(eb["checked"])
    p.put(1, eb["locked"])
    p.lanes(12, [0] * LANES)
    p.lanes(12, eb["error"])
    # cblk_t
    cb = c["cblk"]
    pack_hdr(p, cb["hdr"])
    p.mask(cb["bits"])
    p.mask(cb["ref_bits"])
    p.mask(cb["data"])
    p.mask(cb["checked"])
    p.mask(cb["error"])
    p.put(1, cb["locked"])
    p.put(32, cb["position"])
    p.put(1, cb["sync_found"])
    p.put(1, 0)
    p.put(1, cb["lock_loss"])
    p.put(1, 0)
    p.put(3, 0)
    p.put(1, 0)
    p.put(5, 0)
    p.put(1, 0)
    # timing_probe_t
    tp = c["timing"]
    p.put(1, tp["valid"])
    p.put(1, tp["acquiring"])
    p.put(16, tp["phase_error"])
    p.put(32, tp["integrator"])
    p.put(34, tp["nco"])
    return p


# ---------------------------------------------------------------------------
# Scopes
# ---------------------------------------------------------------------------
def descriptor(probe, trig, pre, post, falling=0, level=0, position=0, wait_index=0,
               region=None):
    region = region if region is not None else 2 * (pre + post) + 256 * 4
    return [3 | wait_index << 12 | 0x5C00 << 16,
            probe | trig << 4 | falling << 8, pre, post, REGION_BASE, region,
            level & 0xFFFF, position & 0xFFFFFFFF]


def first_recorded(st, arm, wait_index):
    if not wait_index:
        return arm + 1
    for t in range(arm + 2, len(st)):
        if st[t]["fe_index"] and not st[t - 1]["fe_index"]:
            return t
    raise ValueError("no index pulse after the arm")


def main(outdir):
    rng = random.Random(SEED)
    # The long scope needs a stretch without errors to fill its pre part.
    big_arm = 300
    st, gates = build_streams(rng, (0, big_arm + 5600))

    # (descriptor, mode, argument). Mode 1 aborts the given number of cycles
    # after the arm, mode 2 after that many beats into a stalled port, and
    # mode 3 resets the unit that many cycles after the ring froze.
    plan = [
        (descriptor(cm.ADC, cm.EVENT, 16384, 16384, region=65536), 0, 0),
        (descriptor(cm.ADC, cm.RISE, 128, 256), 0, 0),
        (descriptor(cm.FRONTEND, cm.FALL, 256, 64), 0, 0),
        (descriptor(cm.INTERP, cm.RISE, 64, 128), 0, 0),
        (descriptor(cm.EQUAL, cm.FALL, 96, 64), 0, 0),
        (descriptor(cm.ERROR, cm.POSITION, 64, 64, position=300), 0, 0),
        (descriptor(cm.BITS, cm.EVENT, 128, 128), 0, 0),
        (descriptor(cm.TIMING, cm.RISE, 64, 64), 0, 0),
        (descriptor(cm.OFFSET, cm.SYNC, 64, 128), 0, 0),
        (descriptor(cm.ADC, cm.EVENT, 256, 256), 0, 0),
        (descriptor(cm.INTERP, cm.SYNC, 128, 64), 0, 0),
        (descriptor(cm.FRONTEND, cm.POSITION, 64, 64, position=123), 0, 0),
        (descriptor(cm.TIMING, cm.SYNC, 64, 64), 0, 0),
        (descriptor(cm.ERROR, cm.EVENT, 64, 64), 0, 0),
        (descriptor(cm.ADC, cm.LEVEL, 256, 128, level=0), 0, 0),
        (descriptor(cm.EQUAL, cm.LEVEL, 64, 64, falling=1, level=-200), 0, 0),
        (descriptor(cm.INTERP, cm.LEVEL, 64, 64, level=300), 0, 0),
        (descriptor(cm.BITS, cm.FALL, 64, 64), 0, 0),
        (descriptor(cm.OFFSET, cm.POSITION, 64, 64, position=77), 0, 0),
        (descriptor(cm.ADC, cm.FALL, 64, 64), 0, 0),
        ("early", 0, 0),
        ("stall", 0, 0),
        (descriptor(cm.BITS, cm.POSITION, 64, 64, position=0xFFFFFFF0), 1, 300),
        (descriptor(cm.ADC, cm.LEVEL, 512, 512, level=0), 2, 40),
        (descriptor(cm.EQUAL, cm.RISE, 64, 128, wait_index=1), 0, 0),
        (descriptor(cm.ADC, cm.LEVEL, 2048, 2048, level=0, region=8192), 3, 150),
        (descriptor(cm.ADC, cm.LEVEL, 128, 128, level=0), 0, 0),
    ]

    scopes = []
    beats = []
    events = []
    stall_windows = []
    t = big_arm
    for desc, mode, arg in plan:
        stall = desc == "stall"
        if desc == "early":
            # pre beyond what was written: arm 40 cycles before a gate rise
            g = next(s for s, _ in gates if s > t + 100)
            t = g - 40
            desc = descriptor(cm.ADC, cm.RISE, 4096, 128)
        elif stall:
            desc = descriptor(cm.ADC, cm.RISE, 512, 512, region=2048)
        arm = t
        wait_index = desc[0] >> 12 & 1
        first = first_recorded(st, arm, wait_index)
        exp = cm.scope(st, desc, first)
        if mode == 1:
            status = 1
            exp = dict(taken=False, beats=[], result=[0, 0, 0, 0, 0], after=[], pre=0)
            end = arm + arg + 100
        else:
            status = 1 if mode == 2 else 0
            assert exp["taken"], "scope %d has no trigger" % len(scopes)
            # cycle of the last write the scope needs
            last_item = exp["t0"] + (desc[3] // 8) - 1
            probe = desc[1] & 7
            seen = 0
            freeze = None
            for u in range(first, CYCLES):
                if cm.probe_cycle(st, probe, u)[0]:
                    if seen == last_item:
                        freeze = u
                        break
                    seen += 1
            assert freeze is not None
            freeze = max(freeze, exp["take"])
            drain = int(len(exp["beats"]) / (1 - STALL_RATE)) + 200
            if stall:
                stall_windows.append((freeze + 30, freeze + 1530))
                drain += 1500
            end = freeze + drain + 200
            if mode == 3:
                # reset in the drain, and the next scope armed in the first
                # cycle after it
                arg = freeze + arg
                status = 0
                end = arg + RESET_CYCLES
        scopes.append(dict(arm=arm, mode=mode, arg=arg, status=status, exp=exp, desc=desc,
                           first_beat=len(beats), first_event=len(events),
                           region_beats=desc[5] // 16))
        beats += exp["beats"]
        events += exp["after"]
        t = end if mode == 3 else end + rng.randint(0, 50)
    assert t < CYCLES - 100, "timeline too short: %d" % t

    for t in range(CYCLES):
        st[t]["stall"] = int(rng.random() < STALL_RATE)
    for a, b in stall_windows:
        for t in range(a, b):
            st[t]["stall"] = 1

    # files
    with open(os.path.join(outdir, "stim.hex"), "w") as f:
        width = None
        for c in st:
            p = pack_cycle(c)
            width = p.width
            f.write("%0*x\n" % ((p.width + 3) // 4, p.value))
    with open(os.path.join(outdir, "desc.hex"), "w") as f:
        for s in scopes:
            f.write("".join("%08x" % w for w in reversed(s["desc"])) + "\n")
    with open(os.path.join(outdir, "scopes.hex"), "w") as f:
        for s in scopes:
            exp = s["exp"]
            res = list(exp["result"])
            res[2] = 0
            p = Packer()
            p.put(32, s["arm"])
            p.put(8, s["mode"])
            p.put(32, s["arg"])
            p.put(8, s["status"])
            for w in reversed(res):
                p.put(32, w)
            p.put(32, s["first_beat"])
            p.put(32, len(exp["beats"]))
            p.put(32, s["first_event"])
            p.put(32, len(exp["after"]))
            p.put(32, exp["pre"])
            p.put(32, s["region_beats"])
            f.write("%0*x\n" % (p.width // 4, p.value))
    with open(os.path.join(outdir, "beats.hex"), "w") as f:
        for b in beats:
            p = Packer()
            p.lanes(16, b)
            f.write("%032x\n" % p.value)
        if not beats:
            f.write("0" * 32 + "\n")
    with open(os.path.join(outdir, "events.hex"), "w") as f:
        for d, c in events:
            f.write("%08x%08x\n" % (d, c))
        if not events:
            f.write("0" * 16 + "\n")
    with open(os.path.join(outdir, "meta.hex"), "w") as f:
        for v in (CYCLES, len(scopes), max(1, len(beats)), max(1, len(events)), width):
            f.write("%08x\n" % v)
    for k, s in enumerate(scopes):
        exp = s["exp"]
        print("scope %2d arm %6d probe %d trigger %d beats %5d pre %5d take %s events after %d"
              % (k, s["arm"], s["desc"][1] & 7, s["desc"][1] >> 4 & 7, len(exp["beats"]),
                 exp["pre"], exp.get("take"), sum(c for _, c in exp["after"])))


if __name__ == "__main__":
    main(sys.argv[1])
