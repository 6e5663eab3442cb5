# ---------------------------------------------------------------------------
# cap_model.py  Reference model of the scope command
# ---------------------------------------------------------------------------
"""Scope model on the capture unit's tap streams.

The streams are lists indexed by the input cycle. The model follows the
Scope section of the interface specification and the capture unit note: the
ring records every valid probe cycle from the first recorded cycle, the first
accepted trigger sets T0, and the region receives the cycles from T0 - pre / 8
(or the first recorded cycle) to T0 + post / 8 - 1.
"""

LANES = 8
DET_LATENCY = 256
CHK_LATENCY = 8
ERR_LATENCY = 3

# Tap to checker output latencies of the capture unit note
LAT_INTERP = 2 + DET_LATENCY + CHK_LATENCY
LAT_TIMING = 2 + 2 + LAT_INTERP
LAT_FE = 11 + 2 + LAT_INTERP
LAT_ADC = 6 + LAT_FE
LATENCY = {0: LAT_ADC, 1: LAT_FE, 2: LAT_INTERP, 6: LAT_TIMING}

ADC, FRONTEND, INTERP, EQUAL, ERROR, BITS, TIMING, OFFSET = range(8)
RISE, FALL, SYNC, EVENT, POSITION, LEVEL = range(6)
CYCLE_PROBES = (ADC, FRONTEND, TIMING)
BLOCK_TAP = {INTERP: "rblk", EQUAL: "ablk", ERROR: "eblk", BITS: "cblk", OFFSET: "ablk"}


def s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


# ---------------------------------------------------------------------------
# Probe cycles
# ---------------------------------------------------------------------------
def probe_cycle(st, probe, t):
    """(valid, samples, present lanes, gate flag) of probe cycle t."""
    c = st[t]
    if probe == ADC:
        return c["adc_valid"], list(c["adc"]), LANES, c["gate"]
    if probe == FRONTEND:
        return c["fe_valid"], list(c["fe"]), LANES, c["fe_gate"]
    if probe == TIMING:
        tp = c["timing"]
        top = tp["nco"] >> 32 & 3
        samples = [s16(tp["phase_error"]), s16(tp["integrator"]), s16(tp["integrator"] >> 16),
                   s16(tp["nco"]), s16(tp["nco"] >> 16), top - 4 if top & 2 else top,
                   tp["acquiring"], 0]
        return tp["valid"], samples, LANES, tp["valid"]
    blk = c[BLOCK_TAP[probe]]
    hdr = blk["hdr"]
    n = hdr["count"]
    if probe == INTERP:
        samples = [blk["main"][i] if i < n else 0 for i in range(LANES)]
    elif probe == EQUAL:
        samples = list(blk["y"])
    elif probe == ERROR:
        samples = list(blk["error"])
    elif probe == OFFSET:
        samples = [blk["offs"][i] if i < n else 0 for i in range(LANES)]
    else:
        samples = []
        for i in range(LANES):
            samples.append((blk["bits"] >> i & 1) | (blk["ref_bits"] >> i & 1) << 1 |
                           (blk["error"] >> i & 1) << 2 | (blk["checked"] >> i & 1) << 3 |
                           (blk["data"] >> i & 1) << 4 | blk["locked"] << 5 | int(i < n) << 6)
    return hdr["valid"], samples, (n if hdr["valid"] else 0), None


# ---------------------------------------------------------------------------
# Gate edges on a probe, followed from reset
# ---------------------------------------------------------------------------
def gate_edges(st, probe):
    """Per cycle: (rise, fall_here lane or None, fall_prev, in_gate)."""
    out = []
    seen = 0
    prev_gate = 0
    for t in range(len(st)):
        valid, _, present, gate = probe_cycle(st, probe, t)
        if probe in CYCLE_PROBES:
            rise = valid and gate and not seen
            fall_prev = prev_gate and not gate and seen
            out.append((rise, None, fall_prev, bool(valid and gate)))
            if not gate:
                seen = 0
            elif valid:
                seen = 1
            prev_gate = gate
        else:
            hdr = st[t][BLOCK_TAP[probe]]["hdr"]
            rise = hdr["valid"] and hdr["first"]
            here = hdr["count"] - 1 if hdr["valid"] and hdr["last"] and hdr["count"] else None
            fall_prev = hdr["valid"] and hdr["last"] and hdr["count"] == 0 and seen
            out.append((rise, here, fall_prev, bool(hdr["valid"] and hdr["count"])))
            if hdr["valid"] and hdr["last"]:
                seen = 0
            elif hdr["valid"] and hdr["count"]:
                seen = 1
    return out


# ---------------------------------------------------------------------------
# Checker events
# ---------------------------------------------------------------------------
def checker_events(st, kind, position, first_rec):
    """Per checker block cycle t: list of (t, lanes) of events of one kind.

    Error events follow the Statistics section: an event begins at a checked
    error when none is open, and closes after event_gap correct checked bits,
    at a loss of lock and at the end of the gate. No event is open at the
    first recorded cycle, and event_gap is the one of the gate's first block.
    """
    events = []
    run = None          # correct checked bits since the last error, None if closed
    gap = 0
    for t in range(len(st)):
        blk = st[t]["cblk"]
        hdr = blk["hdr"]
        if not hdr["valid"]:
            continue
        if hdr["first"]:
            gap = st[t]["event_gap"]
            run = None
        if t < first_rec:
            continue
        lanes = []
        if kind == SYNC:
            if blk["sync_found"] and blk["data"]:
                lanes = [min(i for i in range(LANES) if blk["data"] >> i & 1)]
        elif kind == POSITION:
            for i in range(LANES):
                if blk["checked"] >> i & 1 and (blk["position"] + i) & 0xFFFFFFFF == position:
                    lanes.append(i)
        else:
            for i in range(LANES):
                if not blk["checked"] >> i & 1:
                    continue
                if blk["error"] >> i & 1:
                    if run is None or run >= gap:
                        lanes.append(i)
                    run = 0
                elif run is not None:
                    run += 1
                    if run >= gap:
                        run = None
            if hdr["last"] or blk["lock_loss"]:
                run = None
        if lanes:
            events.append((t, lanes))
    return events


# ---------------------------------------------------------------------------
# One scope
# ---------------------------------------------------------------------------
def scope(st, desc, first_rec):
    """Expected outcome of a scope whose ring records from input first_rec.

    Returns a dict with the beats of the region, the result words and the
    trigger events after the one taken, each as (detection cycle, count).
    """
    probe = desc[1] & 7
    trig = desc[1] >> 4 & 7
    falling = desc[1] >> 8 & 1
    pre = (desc[2] & 0xFFFF) // 8
    post = (desc[3] & 0xFFFF) // 8
    level = s16(desc[6])
    position = desc[7]
    n = len(st)

    # write index of every recorded probe cycle
    index = {}
    items = []
    for t in range(first_rec, n):
        valid, samples, present, _ = probe_cycle(st, probe, t)
        if valid:
            index[t] = len(items)
            items.append(samples)

    def next_index(x):
        """Index of the first write at or after input cycle x."""
        for t in range(max(x, first_rec), n):
            if t in index:
                return index[t]
        return len(items)

    def writes_upto(x):
        return sum(1 for t in index if t <= x)

    # events as (detection cycle, count, lane, T0 or None when not acceptable)
    events = []
    if trig in (RISE, FALL):
        edges = gate_edges(st, probe)
        last_gate = None
        for t in range(first_rec, n):
            rise, here, fall_prev, in_gate = edges[t]
            if trig == RISE and rise:
                events.append((t, 1, 0, index.get(t)))
            if trig == FALL and here is not None:
                events.append((t, 1, here, index.get(t)))
            if trig == FALL and fall_prev:
                events.append((t, 1, LANES - 1, last_gate))
            if in_gate and t in index:
                last_gate = index[t]
    elif trig == LEVEL:
        prev = None
        for t in range(first_rec, n):
            valid, samples, present, _ = probe_cycle(st, probe, t)
            if not valid:
                continue
            lanes = []
            for i in range(present):
                s = s16(samples[i])
                if prev is not None:
                    if not falling and prev < level <= s:
                        lanes.append(i)
                    if falling and prev > level >= s:
                        lanes.append(i)
                prev = s
            if lanes:
                events.append((t, len(lanes), lanes[0], index.get(t)))
    else:
        for t, lanes in checker_events(st, trig, position, first_rec):
            if probe == ERROR:
                det = t + ERR_LATENCY
                t0 = next_index(det) if det >= first_rec else None
            else:
                lat = LATENCY.get(probe, 0)
                det = t
                t0 = next_index(t - lat) if t - lat >= first_rec else None
            events.append((det, len(lanes), lanes[0], t0))
    events.sort(key=lambda e: e[0])

    taken = None
    for k, (det, count, lane, t0) in enumerate(events):
        if t0 is not None and writes_upto(det + 1) > 0:
            taken = k
            break
    if taken is None:
        return dict(taken=False, beats=[], result=[0, 0, 0, 0, 0], take=None, after=[],
                    pre=0, items=len(items))
    det, count, lane, t0 = events[taken]
    pre_act = min(pre, t0)
    beats = items[t0 - pre_act:t0 + post]
    assert len(beats) == pre_act + post, "stimulus too short for the scope"
    after = [(det, count - 1)] if count > 1 else []
    after += [(d, c) for (d, c, _, _) in events[taken + 1:]]
    return dict(taken=True, beats=beats, result=[8 * pre_act, 8 * post, None, lane, 0],
                take=det, after=after, pre=pre_act, t0=t0, items=len(items),
                t0_cycle=[t for t in index if index[t] == t0])
