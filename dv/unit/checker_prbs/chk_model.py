# ---------------------------------------------------------------------------
# chk_model.py  Bit-serial model of the sync mark search and pattern checker
# ---------------------------------------------------------------------------
"""Reference model of the Sync Mark, Patterns and Lock and Slips sections.

The model runs one bit at a time and knows nothing of blocks until it
gathers its per-bit results into the block records the RTL emits.
"""

LANES = 8
CHK_LATENCY = 8
SYNC_LATENCY = 3
MAX_SLIP = 8
MIN_SPAN = 8

# pattern: (n, m, inv)
PRBS = {
    0: (7, 6, 0),
    1: (9, 5, 0),
    2: (11, 9, 0),
    3: (15, 14, 1),
    4: (23, 18, 1),
    5: (31, 28, 1),
}
PAT_USER = 6


# ---------------------------------------------------------------------------
# Patterns
# ---------------------------------------------------------------------------
def prbs_data(pattern, count, start=0):
    """Data bits d(k) for k in [start, start + count)."""
    n, m, inv = PRBS[pattern]
    a = [1] * n
    while len(a) < start + count:
        a.append(a[-n] ^ a[-m])
    return [x ^ inv for x in a[start:start + count]]


def user_data(words, length, count, start=0):
    bits = [(words[i // 32] >> (i % 32)) & 1 for i in range(length)]
    return [bits[(start + k) % length] for k in range(count)]


# ---------------------------------------------------------------------------
# Gate context
# ---------------------------------------------------------------------------
class Context:
    def __init__(self, **kw):
        self.pattern = 0
        self.verify_len = 64
        self.slip_window = 1024
        self.slip_threshold = 64
        self.lock_fail_bits = 100000
        self.cmd_first = 0
        self.user_len = 4096
        self.sync_mark = 0x1ACFFC1D
        self.sync_tolerance = 3
        self.sync_start = 0
        self.sync_length = 2048
        self.measure = 1
        self.average = 0
        self.bits_limit = 0
        self.event_gap = 4
        for k, v in kw.items():
            assert hasattr(self, k), k
            setattr(self, k, v)


# ---------------------------------------------------------------------------
# Sync mark
# ---------------------------------------------------------------------------
def find_mark(bits, ctx):
    """Position 0 of the gate, or None for a sync miss."""
    mark = [(ctx.sync_mark >> (31 - t)) & 1 for t in range(32)]
    for i in range(ctx.sync_start, ctx.sync_start + ctx.sync_length):
        if i + 32 > len(bits):
            break
        dist = sum(bits[i + t] != mark[t] for t in range(32))
        if dist <= ctx.sync_tolerance:
            return i + 32
    return None


# ---------------------------------------------------------------------------
# Checker, one gate
# ---------------------------------------------------------------------------
class CheckerState:
    """State that outlives a gate: the lock failure count of a command."""

    def __init__(self):
        self.fail_count = 0


def check_gate(data, ctx, state, user_words=None):
    """Run the checker over the data bits of one gate.

    Returns per-bit lists and per-bit events:
      checked[k], error[k], locked_before[k] (state before bit k),
      loss[k], fail[k], relock[k] = None or (slip, unresolved), declare[k],
      and shift[k], the pattern position offset (k - position) of bit k.
    """
    V = max(ctx.verify_len, MIN_SPAN)
    W = max(ctx.slip_window, MIN_SPAN)
    T = ctx.slip_threshold
    L = ctx.user_len if ctx.user_len else 1
    N = len(data)

    checked = [0] * N
    error = [0] * N
    locked_before = [0] * N
    loss = [0] * N
    fail = [0] * N
    relock = [None] * N
    declare = [0] * N
    offset = [0] * N

    user = ctx.pattern == PAT_USER
    if user:
        ubits = [(user_words[i // 32] >> (i % 32)) & 1 for i in range(L)]
    else:
        n, m, inv = PRBS[ctx.pattern if ctx.pattern in PRBS else 0]
        r = [d ^ inv for d in data]

    mode = "search"
    run = 0
    ref = {}          # PRBS reference bit by position
    q = 0             # user: pattern position of the next reference bit
    runs = [0] * (2 * MAX_SLIP + 1)
    win_count = 0
    win_err = 0
    net = 0

    def prbs_ref(pos):
        return ref[pos - n] ^ ref[pos - m]

    for k in range(N):
        locked_before[k] = 1 if mode == "locked" else 0
        offset[k] = net
        lock_here = False
        if mode == "locked":
            if user:
                refk = ubits[q % L]
                q += 1
                err = data[k] != refk
            else:
                ref[k] = prbs_ref(k)
                err = r[k] != ref[k]
            checked[k] = 1
            error[k] = int(err)
            win_count += 1
            win_err += int(err)
            if win_err > T:
                loss[k] = 1
                mode = "relock"
                run = 0
                runs = [0] * len(runs)
            elif win_count == W:
                win_count = 0
                win_err = 0
        elif user and mode == "search":
            refk = ubits[q % L]
            q += 1
            if data[k] == refk:
                run += 1
                if run == V:
                    lock_here = True
            else:
                mode = "relock"
                runs = [0] * len(runs)
        elif user:
            for i, s in enumerate(range(-MAX_SLIP, MAX_SLIP + 1)):
                if data[k] == ubits[(q - s) % L]:
                    runs[i] += 1
                else:
                    runs[i] = 0
            q += 1
            ready = [s for i, s in enumerate(range(-MAX_SLIP, MAX_SLIP + 1)) if runs[i] == V]
            if ready:
                s = min(ready, key=lambda x: (abs(x), x))
                q -= s
                net += s
                relock[k] = (s, 0)
                lock_here = True
        else:
            if mode == "relock":
                ref[k] = prbs_ref(k)
            if k >= n:
                pred = r[k - n] ^ r[k - m]
                zero = not any(r[k - n:k])
                if pred != r[k] or zero:
                    run = 0
                else:
                    run += 1
                    if run == V:
                        lock_here = True
            if lock_here:
                if mode == "relock":
                    # compare the new state with the old reference delayed by s
                    old = dict(ref)
                    pos = k
                    while pos < k + MAX_SLIP:
                        pos += 1
                        old[pos] = old[pos - n] ^ old[pos - m]
                    new_state = r[k - n + 1:k + 1]
                    found = None
                    for s in range(-MAX_SLIP, MAX_SLIP + 1):
                        if all(old[k - n + 1 + t - s] == new_state[t] for t in range(n)):
                            found = s
                    if found is None:
                        relock[k] = (0, 1)
                    else:
                        relock[k] = (found, 0)
                        net += found
                for pos in range(max(0, k - 60), k + 1):
                    ref[pos] = r[pos]
        # every unchecked bit counts, the one that declares a lock included
        if not checked[k]:
            state.fail_count += 1
            fail_bits = max(ctx.lock_fail_bits, MIN_SPAN) if ctx.lock_fail_bits else 0
            if fail_bits and state.fail_count == fail_bits:
                fail[k] = 1
                state.fail_count = 0
        if lock_here:
            mode = "locked"
            declare[k] = 1
            win_count = 0
            win_err = 0
            state.fail_count = 0

    return dict(checked=checked, error=error, locked_before=locked_before, loss=loss,
                fail=fail, relock=relock, declare=declare, offset=offset, mode=mode)


# ---------------------------------------------------------------------------
# Block records
# ---------------------------------------------------------------------------
def blocks_of(nbits):
    """Lane counts of the blocks of a gate of nbits bits."""
    counts = [LANES] * (nbits // LANES)
    counts.append(nbits % LANES)
    return counts


def gate_records(bits, ctx, tag, state, user_words=None):
    """Expected checker block records of one gate, as dicts."""
    if ctx.cmd_first:
        state.fail_count = 0
    pos0 = find_mark(bits, ctx)
    nb = len(bits)
    res = check_gate(bits[pos0:], ctx, state, user_words) if pos0 is not None else None
    counts = blocks_of(nb)
    window_end = ctx.sync_start + ctx.sync_length + 32
    miss_done = False
    out = []
    net = 0
    for bi, cnt in enumerate(counts):
        b = bi * LANES
        rec = dict(valid=1, first=int(bi == 0), last=int(bi == len(counts) - 1), tag=tag,
                   count=cnt, bits=0, data=0, checked=0, error=0, locked=0, position=0,
                   sync_found=0, sync_miss=0, lock_loss=0, lock_fail=0, lock_fail_lane=0,
                   slip=0, slip_size=0, slip_unresolved=0)
        for j in range(cnt):
            rec["bits"] |= bits[b + j] << j
        if pos0 is None:
            if not miss_done and (b + LANES >= window_end or rec["last"]):
                rec["sync_miss"] = 1
                miss_done = True
            out.append(rec)
            continue
        if bi == pos0 // LANES:
            rec["sync_found"] = 1
        if bi >= pos0 // LANES:
            rec["position"] = (b - pos0 - net) & 0xFFFFFFFF
        kb = b - pos0
        if 0 <= kb < len(res["checked"]):
            rec["locked"] = res["locked_before"][kb]
        elif kb >= len(res["checked"]):
            rec["locked"] = int(res["mode"] == "locked")
        for j in range(cnt):
            k = b + j - pos0
            if k < 0:
                continue
            rec["data"] |= 1 << j
            rec["checked"] |= res["checked"][k] << j
            rec["error"] |= res["error"][k] << j
            if res["declare"][k]:
                rec["locked"] = 1
            rec["lock_loss"] |= res["loss"][k]
            if res["fail"][k]:
                assert not rec["lock_fail"], "two lock failures in one block"
                rec["lock_fail"] = 1
                rec["lock_fail_lane"] = j
            if res["relock"][k] is not None:
                slip, unresolved = res["relock"][k]
                rec["slip"] = 1
                rec["slip_size"] = slip
                rec["slip_unresolved"] = unresolved
                if not unresolved:
                    net += slip
        out.append(rec)
    return out, pos0


# ---------------------------------------------------------------------------
# Packing into the RTL structs
# ---------------------------------------------------------------------------
CBLK_FIELDS = [
    ("valid", 1), ("first", 1), ("last", 1), ("tag", 1), ("count", 4),
    ("bits", 8), ("ref_bits", 8), ("data", 8), ("checked", 8), ("error", 8),
    ("locked", 1), ("position", 32), ("sync_found", 1), ("sync_miss", 1),
    ("lock_loss", 1), ("lock_fail", 1), ("lock_fail_lane", 3), ("slip", 1), ("slip_size", 5),
    ("slip_unresolved", 1),
]

SBLK_FIELDS = [
    ("valid", 1), ("first", 1), ("last", 1), ("tag", 1), ("count", 4),
    ("bits", 8), ("data", 8), ("sync_found", 1), ("sync_miss", 1),
]


def pack(rec, fields):
    value = 0
    for name, width in fields:
        v = rec.get(name, 0)
        if name == "ref_bits":
            v = rec["bits"] ^ rec["error"]
        value = (value << width) | (v & ((1 << width) - 1))
    return value


def width(fields):
    return sum(w for _, w in fields)
