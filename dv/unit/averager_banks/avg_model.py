# ---------------------------------------------------------------------------
# avg_model.py  Averager model: accumulation, correlation, peak and PW50
# ---------------------------------------------------------------------------
"""Bit-exact model of wgx_averager and a floating-point reference.

The accumulation follows the pass rules of the interface specification sample
by sample. The only timing it shares with the design is the quarter latency:
a pass that ends in the block sampled at cycle c shows its new quarter on
o_quarter from cycle c + QUARTER_LATENCY on.
"""

import math

LANES = 8
LAGS = 65
QUARTER_LATENCY = 1

ST_DONE = 0
ST_ABORTED = 1
ST_SYNC_FAIL = 4
ST_NO_PROGRESS = 6

PRBS = {0: (7, 6), 1: (9, 5), 2: (11, 9)}


# ---------------------------------------------------------------------------
# Patterns
# ---------------------------------------------------------------------------
def prbs_bits(pattern):
    n, m = PRBS[pattern]
    period = (1 << n) - 1
    a = [1] * n
    while len(a) < period:
        k = len(a)
        a.append(a[k - n] ^ a[k - m])
    return a


def pattern_bits(pattern, user_words, user_len):
    if pattern in PRBS:
        return prbs_bits(pattern)
    return [(user_words[k // 32] >> (k % 32)) & 1 for k in range(user_len)]


def quarter_of(pass_index, phases):
    return pass_index * 4 // phases


# ---------------------------------------------------------------------------
# Accumulation
# ---------------------------------------------------------------------------
class Accumulator:
    """Pass control and accumulators, fed one block at a time."""

    def __init__(self, period, periods, phases, sync_fail, no_progress):
        self.period = period
        self.periods = periods
        self.phases = phases
        self.sync_fail = sync_fail
        self.no_progress = no_progress
        self.acc = [[0] * period for _ in range(phases)]
        self.pass_index = 0
        self.due = 0
        self.added = 0
        self.engaged = False
        self.done = False
        self.status = None
        self.started = False
        self.ours = False
        self.gates = 0
        self.gate_pos = 0
        self.gate_found = False
        self.gate_added = False
        self.sync_run = 0
        self.progress_run = 0
        self.pass_ends = []
        self.last_tag = None
        self.tags_mid_period = 0

    def quarter(self):
        return quarter_of(self.pass_index, self.phases)

    def block(self, cycle, blk):
        """blk: dict with first, last, count, data (list of lanes), found,
        average, cmd_first, tag_pass and offs."""
        if self.done or self.status is not None:
            return
        if blk["first"]:
            self.ours = blk["average"] and (blk["cmd_first"] or self.started)
            if self.ours:
                self.started = True
                self.gates += 1
                self.gate_pos = 0
                self.gate_found = False
                self.gate_added = False
                self.engaged = False
        if not self.ours:
            return
        if blk["found"]:
            self.gate_found = True
        # a block whose new tag arrives away from the position due (R17)
        if blk["data"] and not self.done:
            if blk["pass"] != self.last_tag and blk["pass"] == self.quarter() and \
                    self.gate_pos != self.due:
                self.tags_mid_period += 1
            self.last_tag = blk["pass"]
        for lane in blk["data"]:
            p = self.gate_pos
            self.gate_pos = (self.gate_pos + 1) % self.period
            if self.done:
                continue
            if blk["pass"] != self.quarter():
                self.engaged = False
                continue
            if not self.engaged and p == self.due:
                self.engaged = True
            if not self.engaged:
                continue
            self.acc[self.pass_index][p] += blk["offs"][lane]
            self.gate_added = True
            self.due = (p + 1) % self.period
            self.added += 1
            if self.added == self.periods * self.period:
                self.pass_ends.append(cycle)
                self.pass_index += 1
                self.engaged = False
                self.due = 0
                self.added = 0
                if self.pass_index == self.phases:
                    self.done = True
        if blk["last"]:
            self.engaged = False
            if self.done:
                return
            self.sync_run = 0 if self.gate_found else self.sync_run + 1
            self.progress_run = 0 if self.gate_added else self.progress_run + 1
            if self.sync_fail and self.sync_run >= self.sync_fail:
                self.status = ST_SYNC_FAIL
            elif self.no_progress and self.progress_run >= self.no_progress:
                self.status = ST_NO_PROGRESS


# ---------------------------------------------------------------------------
# Correlation and transition response
# ---------------------------------------------------------------------------
def sat32(value):
    return max(-(1 << 31), min((1 << 31) - 1, value))


def wrap48(value):
    value &= (1 << 48) - 1
    return value - (1 << 48) if value >> 47 else value


# Sharpening gain per 1/64 T bin of nco_step from T = 1, zero elsewhere
GAIN_TABLE = (15, 15, 15, 14, 11, 8, 6, 5, 4, 3, 2, 1, 1, 0, 0, 0)


def sharpen_gain(step):
    if step >> 26 != 0b000100:
        return 0
    return GAIN_TABLE[(step >> 22) & 0xF]


def sharpen(h, phases, step):
    shift = {1: 10, 2: 8, 4: 6}[phases]
    gain = sharpen_gain(step)
    last = len(h) - 1
    g = []
    for n, value in enumerate(h):
        bend = 2 * value - h[max(n - 1, 0)] - h[min(n + 1, last)]
        g.append(sat32(value + ((gain * bend) >> shift)))
    return g


def correlate(acc, bits, phases, step):
    period = len(bits)
    nrz = [1 if b else -1 for b in bits]
    h = [0] * (LAGS * phases)
    for j in range(phases):
        run = 0
        for k in range(LAGS):
            lag = k - 32
            c = wrap48(sum(acc[j][p] * nrz[(p - lag) % period] for p in range(period)))
            run = wrap48(run + c)
            h[k * phases + j] = sat32(run)
    return sharpen(h, phases, step)


# ---------------------------------------------------------------------------
# Peak and PW50, integer form of the design
# ---------------------------------------------------------------------------
def floor_mul(multiplicand, multiplier, shift):
    return (multiplicand * multiplier) >> shift


def cubic_crossing(h, n, h_q17, rising):
    last = len(h) - 1
    y_m = h[max(n - 1, 0)]
    y_0 = h[n]
    y_1 = h[n + 1]
    y_2 = h[min(n + 2, last)]
    d0 = y_0 - y_m
    d1 = y_1 - y_0
    d2 = y_2 - y_1
    e = d1 - d0
    f = d2 - d1
    b2 = 3 * e
    b3 = f - e
    b1 = 6 * d1 - f - 2 * e
    threshold = 3 * h_q17
    low = 0
    for k in range(15, -1, -1):
        x = low | (1 << k)
        u2 = (b2 << 16) + floor_mul(b3 << 16, x, 16)
        u1 = (b1 << 16) + floor_mul(u2, x, 16)
        e16 = ((6 * y_0) << 16) + floor_mul(u1, x, 16)
        g = 2 * e16 - threshold
        if (g < 0) if rising else (g >= 0):
            low = x
    return (n << 16) + low


def peak_pw50(h, phases):
    """Returns (H, tp, pw50, no_peak) as the design computes them."""
    count = len(h)
    shift = {1: 0, 2: 1, 4: 2}[phases]
    m = max(range(count), key=lambda i: (h[i], -i))
    if m == 0 or m == count - 1:
        return 0, 0, 0, 1
    y_m, y_0, y_p = h[m - 1], h[m], h[m + 1]
    num = y_p - y_m
    den = 2 * (2 * y_0 - y_p - y_m)
    d24 = 0 if den == 0 else (abs(num) << 24) // den
    signed_d24 = d24 if num >= 0 else -d24
    h_q17 = (y_0 << 17) + floor_mul(abs(num) << 15, d24, 24)
    peak = min((h_q17 + (1 << 16)) >> 17, (1 << 31) - 1)
    position = (m << 24) + signed_d24
    tp = ((position + (1 << (7 + shift))) >> (8 + shift)) - (32 << 16)

    left = None
    for n in range(m - 1, -1, -1):
        if (h[n] << 18) < h_q17:
            left = n
            break
    right = None
    for i in range(m + 1, count):
        if (h[i] << 18) < h_q17:
            right = i - 1
            break
    # a side without a crossing takes the end of h
    x_left = 0 if left is None else cubic_crossing(h, left, h_q17, True)
    x_right = (count - 1) << 16 if right is None else cubic_crossing(h, right, h_q17, False)
    pw50 = (x_right - x_left) >> shift
    return to_u32(peak), to_u32(tp), to_u32(pw50), 0


def to_u32(value):
    return value & 0xFFFFFFFF


def to_s32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


# ---------------------------------------------------------------------------
# Floating-point reference on the same h
# ---------------------------------------------------------------------------
def float_peak_pw50(h, phases):
    count = len(h)
    m = max(range(count), key=lambda i: (h[i], -i))
    if m == 0 or m == count - 1:
        return None
    y_m, y_0, y_p = float(h[m - 1]), float(h[m]), float(h[m + 1])
    curv = y_p + y_m - 2 * y_0
    delta = 0.0 if curv == 0 else -(y_p - y_m) / (2 * curv)
    peak = y_0 + (y_p - y_m) / 4 * delta
    tp = (m + delta) / phases - 32
    half = peak / 2

    def crossing(n, rising):
        pts = [h[max(n - 1, 0)], h[n], h[n + 1], h[min(n + 2, count - 1)]]
        xs = [-1.0, 0.0, 1.0, 2.0]

        def cubic(x):
            total = 0.0
            for i in range(4):
                term = float(pts[i])
                for k in range(4):
                    if k != i:
                        term *= (x - xs[k]) / (xs[i] - xs[k])
                total += term
            return total

        low, high = 0.0, 1.0
        for _ in range(60):
            mid = (low + high) / 2
            below = cubic(mid) < half
            if below == rising:
                low = mid
            else:
                high = mid
        return n + low

    left = next((n for n in range(m - 1, -1, -1) if h[n] < half), None)
    right = next((i - 1 for i in range(m + 1, count) if h[i] < half), None)
    start = 0.0 if left is None else crossing(left, True)
    end = float(count - 1) if right is None else crossing(right, False)
    pw50 = (end - start) / phases if y_0 >= half else None
    return peak, tp, pw50


def check_against_float(h, phases, result):
    """Returns a list of complaints; empty when within the specification."""
    peak, tp, pw50, no_peak = result
    ref = float_peak_pw50(h, phases)
    if ref is None:
        return [] if no_peak else ["peak at an end not flagged"]
    f_peak, f_tp, f_pw50 = ref
    problems = []
    f_peak = min(f_peak, float((1 << 31) - 1))
    if abs(to_s32(peak) - f_peak) > max(abs(f_peak) / 65536.0, 0.5) + 1e-9:
        problems.append("peak %d, float %.3f" % (to_s32(peak), f_peak))
    if abs(to_s32(tp) / 65536.0 - f_tp) > 2.0 ** -12:
        problems.append("tp %.6f, float %.6f" % (to_s32(tp) / 65536.0, f_tp))
    if f_pw50 is not None and abs(to_s32(pw50) / 65536.0 - f_pw50) > 2.0 ** -12:
        problems.append("pw50 %.6f, float %.6f" % (to_s32(pw50) / 65536.0, f_pw50))
    return problems


# ---------------------------------------------------------------------------
# Region image
# ---------------------------------------------------------------------------
def region_words(acc, h, phases, period):
    words = []
    for j in range(phases):
        words.extend(a & 0xFFFFFFFF for a in acc[j])
    words.extend([0] * (-len(words) % 4))
    words.extend(v & 0xFFFFFFFF for v in h)
    words.extend([0] * (-len(words) % 4))
    return words


def region_bytes(phases, period):
    r = 16 * math.ceil(phases * period / 4)
    return r + 16 * math.ceil(LAGS * phases / 4)
