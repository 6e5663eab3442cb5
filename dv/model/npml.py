# ---------------------------------------------------------------------------
# npml.py  Noise-predictive detector and predictor of order 2
# ---------------------------------------------------------------------------

import numpy as np

BLOCK = 64
WARMUP = 32
TAIL = 32
WINDOW = WARMUP + BLOCK + TAIL
STATES = 8
TAP_UNIT = 128
TAP_MIN = -256
TAP_MAX = 255

Y_SHIFT = 3
Y_LIMIT = 63
Z_SHIFT = 6
Z_LIMIT = 254
Q_SHIFT = 9
Q_LIMIT = 126

ACC_FRACTION = 16
ACC_MIN = TAP_MIN << ACC_FRACTION
ACC_MAX = ((TAP_MAX + 1) << ACC_FRACTION) - 1

# State s holds b(k-1), b(k-2), b(k-3) in bits 2, 1, 0, and its survivor
# bits b(k-4), b(k-5) in bits 1, 0. Next state s' has predecessors
# {s'[1:0], c} for c = 0, 1, and its branch takes level index
# {s', c, survivor bits of the predecessor}, b(k) in bit 5.
NEXT = np.arange(STATES)
PRED = [((NEXT & 3) << 1) | c for c in (0, 1)]


# ---------------------------------------------------------------------------
# Taps and their register format
# ---------------------------------------------------------------------------

def tap_code(p):
    """Tap value in units of 1/128, checked against the register range."""
    code = p * TAP_UNIT
    if abs(code - round(code)) > 1e-9:
        raise ValueError(f"tap {p} is not a multiple of 1/{TAP_UNIT}")
    code = int(round(code))
    if not TAP_MIN <= code <= TAP_MAX:
        raise ValueError(f"tap {p} outside -2.0 to 1.992")
    return code


def taps_word(p1, p2):
    """NP_TAPS word, or record word 60, for taps in units of 1/128."""
    return (int(p1) & 0x1FF) | ((int(p2) & 0x1FF) << 16)


def taps_from_word(word):
    """Taps (p1, p2) in units of 1/128 from NP_TAPS or record word 60."""
    def field(value):
        value &= 0x1FF
        return value - 0x200 if value & 0x100 else value
    return field(word), field(word >> 16)


def quantize_taps(p1, p2):
    """Nearest register codes of real taps, clipped to the range."""
    return tuple(int(np.clip(np.round(p * TAP_UNIT), TAP_MIN, TAP_MAX)) for p in (p1, p2))


# ---------------------------------------------------------------------------
# Whitening and levels
# ---------------------------------------------------------------------------

def whiten(y, p1, p2):
    """z(k) = y(k) - p1 y(k-1) - p2 y(k-2), with y(k) = 0 for k < 0."""
    y = np.asarray(y, dtype=np.float64)
    z = y.copy()
    z[1:] -= p1 * y[:-1]
    z[2:] -= p2 * y[:-2]
    return z


def whitened_target(target, p1, p2):
    """Six taps of h = g * (1, -p1, -p2)."""
    return np.convolve(np.asarray(target, dtype=np.float64), [1.0, -p1, -p2])


def level_table(h):
    """Level of every index {b(k), ..., b(k-5)}, b(k) in bit 5."""
    index = np.arange(64)
    levels = np.zeros(64)
    for i, tap in enumerate(h):
        levels += tap * (2.0 * ((index >> (5 - i)) & 1) - 1.0)
    return levels


# ---------------------------------------------------------------------------
# Trellis with per-survivor bits
# ---------------------------------------------------------------------------

def run_windows(frames, live, levels, exact):
    """Decided bit of every step of each row of frames, levels holding a table per row.

    Metrics start equal and survivor bits start at zero. A tie keeps c = 0,
    and the final state is the lowest-numbered one of the smallest metric.
    """
    count, length = frames.shape
    shared = len(levels) == 1 or bool(np.all(levels == levels[0]))
    metric = np.zeros((count, STATES), dtype=np.int64 if exact else np.float64)
    survivor = np.zeros((count, STATES), dtype=np.int64)
    choices = np.zeros((length, count, STATES), dtype=np.int64)
    for k in range(length):
        sample = frames[:, k:k + 1]
        on = live[:, k:k + 1]
        cost = []
        older = []
        for c in (0, 1):
            bits = survivor[:, PRED[c]]
            index = (NEXT << 3)[None, :] | (c << 2) | bits
            if shared:
                level = levels[0][index]
            else:
                level = np.take_along_axis(levels, index, axis=1)
            if exact:
                branch = level * level - 2 * sample * level
            else:
                branch = (sample - level) ** 2
            cost.append(metric[:, PRED[c]] + np.where(on, branch, 0))
            older.append((c << 1) | (bits >> 1))
        choose = cost[1] < cost[0]
        metric = np.where(choose, cost[1], cost[0])
        if not exact:
            metric = metric - metric.min(axis=1, keepdims=True)
        survivor = np.where(choose, older[1], older[0])
        choices[k] = choose
    state = np.argmin(metric, axis=1)
    rows = np.arange(count)
    decided = np.zeros((count, length), dtype=np.uint8)
    for k in range(length - 1, -1, -1):
        decided[:, k] = state >> 2
        state = ((state & 3) << 1) | choices[k, rows, state]
    return decided


def frame_gate(samples):
    """Windows of one gate: rows of WINDOW steps, their live flags and first index."""
    total = len(samples)
    blocks = (total + BLOCK - 1) // BLOCK
    first = np.arange(blocks) * BLOCK - WARMUP
    index = first[:, None] + np.arange(WINDOW)[None, :]
    live = (index >= 0) & (index < total)
    frames = np.where(live, np.asarray(samples)[np.clip(index, 0, max(total - 1, 0))], 0)
    return frames, live


# ---------------------------------------------------------------------------
# Bit-exact arithmetic
# ---------------------------------------------------------------------------

def quantize(values):
    """Round to a step of 8 (halves up) and clip to +-63."""
    values = np.asarray(values, dtype=np.int64)
    return np.clip((values + (1 << (Y_SHIFT - 1))) >> Y_SHIFT, -Y_LIMIT, Y_LIMIT)


def exact_whiten(yq, c1, c2):
    """z(k) = clip((128 yq(k) - p1 yq(k-1) - p2 yq(k-2) + 32) >> 6), zero history at gate start.

    z is in half steps of yq, clipped to +-254. A window takes the two
    samples before its first step from the gate, so whitening the whole gate
    with the window's taps gives every window's z.
    """
    yq = np.asarray(yq, dtype=np.int64)
    z = TAP_UNIT * yq
    z[1:] -= c1 * yq[:-1]
    z[2:] -= c2 * yq[:-2]
    return np.clip((z + (1 << (Z_SHIFT - 1))) >> Z_SHIFT, -Z_LIMIT, Z_LIMIT)


def ml_levels(target):
    """Quantized ML level of every index {b(k), b(k-1), b(k-2), b(k-3)}, b(k) in bit 3.

    The levels whose newest bit is 1 are rounded, and the others are their
    negatives, as in the ML detector.
    """
    g = [int(t) for t in target]
    index = np.arange(16)
    raw = sum(g[i] * (2 * ((index >> (3 - i)) & 1) - 1) for i in range(4))
    half = np.clip((raw + (1 << (Y_SHIFT - 1))) >> Y_SHIFT, -Y_LIMIT, Y_LIMIT)
    return np.where(index >= 8, half, -half[15 - index])


def prediction_taps(target, c1, c2):
    """q(j) = clip((p1 g(j-1) + p2 g(j-2) + 256) >> 9) for j = 1 to 5, in half steps."""
    g = [0] + [int(t) for t in target] + [0, 0]
    return np.array([np.clip((c1 * g[j] + c2 * g[j - 1] + (1 << (Q_SHIFT - 1))) >> Q_SHIFT,
                             -Q_LIMIT, Q_LIMIT)
                     for j in range(1, 6)], dtype=np.int64)


def exact_levels(target, c1, c2):
    """Level of every index {b(k), ..., b(k-5)}, b(k) in bit 5, in half steps.

    The levels of newest bit 1 are twice the ML level of the first four bits
    less the prediction part tap by tap, and the others are their negatives.
    """
    ml = ml_levels(target)
    q = prediction_taps(target, c1, c2)
    m = np.arange(32)
    half = 2 * ml[8 + (m >> 2)] - sum((2 * ((m >> (5 - j)) & 1) - 1) * q[j - 1]
                                      for j in range(1, 6))
    index = np.arange(64)
    return np.where(index >= 32, half[index & 31], -half[~index & 31])


# ---------------------------------------------------------------------------
# Detector
# ---------------------------------------------------------------------------

def npml_detect(y, target, p1, p2, exact=False, windowed=True, window_taps=None):
    """Decided bits of one gate from its equalizer outputs y.

    Taps p1 and p2 are real values. In exact mode y holds the 10-bit
    equalizer outputs, target the integer taps g0 to g3, and the taps must
    be multiples of 1/128 within the NP_TAPS range. window_taps, if given,
    holds the real taps (p1, p2) of each window k and replaces p1 and p2.
    With windowed False the floating-point detector runs over the whole gate
    as one sequence.
    """
    total = len(y)
    if total == 0:
        return np.zeros(0, dtype=np.uint8)
    if not windowed:
        if exact or window_taps is not None:
            raise ValueError("npml_detect: one sequence is floating point with one tap pair")
        z = whiten(y, p1, p2)
        levels = level_table(whitened_target(target, p1, p2))[None, :]
        return run_windows(z[None, :], np.ones((1, total), dtype=bool), levels, False)[0]

    blocks = (total + BLOCK - 1) // BLOCK
    if window_taps is None:
        window_taps = [(p1, p2)] * blocks
    if len(window_taps) < blocks:
        raise ValueError(f"npml_detect: {len(window_taps)} tap pairs for {blocks} windows")
    samples = quantize(y) if exact else np.asarray(y, dtype=np.float64)
    rows = [(tap_code(a), tap_code(b)) if exact else (float(a), float(b))
            for a, b in window_taps[:blocks]]
    table = {}
    for pair in set(rows):
        table[pair] = (exact_levels(target, *pair) if exact
                       else level_table(whitened_target(target, *pair)))
    tables = [table[pair] for pair in rows]
    frames, live = frame_gate(np.arange(total))
    index = np.where(live, frames, -1)
    z = np.zeros(frames.shape, dtype=np.int64 if exact else np.float64)
    for pair in set(rows):
        chosen = np.array([row == pair for row in rows])
        whole = exact_whiten(samples, *pair) if exact else whiten(samples, *pair)
        z[chosen] = np.where(live[chosen], whole[np.clip(index[chosen], 0, total - 1)], 0)
    decided = run_windows(z, live, np.stack(tables), exact)
    return decided[:, WARMUP:WARMUP + BLOCK].reshape(-1)[:total]


def ml_detect(y, target, exact=False, windowed=True):
    return npml_detect(y, target, 0.0, 0.0, exact=exact, windowed=windowed)


# ---------------------------------------------------------------------------
# Predictor
# ---------------------------------------------------------------------------

def least_squares_predictor(errors, skip=0):
    """Taps (p1, p2) that minimize the mean of (e(k) - p1 e(k-1) - p2 e(k-2))^2."""
    e = np.asarray(errors, dtype=np.float64)[skip:]
    if len(e) < 3:
        raise ValueError("least_squares_predictor: fewer than three samples")
    rows = np.stack([e[1:-1], e[:-2]], axis=1)
    taps, *_ = np.linalg.lstsq(rows, e[2:], rcond=None)
    return float(taps[0]), float(taps[1])


def prediction_error(errors, p1, p2):
    """eps(k) = e(k) - p1 e(k-1) - p2 e(k-2), with e(k) = 0 for k < 0."""
    return whiten(errors, p1, p2)


def prediction_gain_db(errors, p1, p2, skip=2):
    """10 log10 of the error power over the prediction error power."""
    e = np.asarray(errors, dtype=np.float64)
    eps = prediction_error(e, p1, p2)
    return 10.0 * np.log10(np.mean(e[skip:] ** 2) / np.mean(eps[skip:] ** 2))


def predictor_adapt(errors_by_block, p_start, mu_shift, history=None):
    """Sign-LMS taps of one gate, block by block, in integers.

    errors_by_block holds the integer e(k) of each block's valid lanes,
    p_start the taps in units of 1/128 at the first block (or the 25-bit
    accumulators, as a pair, when history carries them over from an earlier
    gate), and mu_shift is np_mu_shift. Returns the taps in force in each
    block and after the last one (blocks + 1 rows, units of 1/128), eps of
    every block, and the accumulators at the end.
    """
    if history is None:
        acc = [int(p) << ACC_FRACTION for p in p_start]
    else:
        acc = [int(a) for a in history]
    e1 = e2 = 0
    taps = []
    eps_blocks = []
    for block in errors_by_block:
        p = [a >> ACC_FRACTION for a in acc]
        taps.append(tuple(p))
        eps = []
        sums = [0, 0]
        for e in (int(v) for v in block):
            value = e - ((p[0] * e1 + p[1] * e2) >> 7)
            sign = (value > 0) - (value < 0)
            sums[0] += sign * e1
            sums[1] += sign * e2
            eps.append(value)
            e2, e1 = e1, e
        eps_blocks.append(np.asarray(eps, dtype=np.int64))
        for i in range(2):
            acc[i] = min(max(acc[i] + ((sums[i] << ACC_FRACTION) >> mu_shift), ACC_MIN), ACC_MAX)
    taps.append(tuple(a >> ACC_FRACTION for a in acc))
    return np.asarray(taps, dtype=np.int64), eps_blocks, tuple(acc)


def blocks_of(values, counts=None, lanes=8):
    """A gate's samples cut into blocks of the given counts, eight by default."""
    values = np.asarray(values)
    if counts is None:
        counts = [lanes] * (len(values) // lanes)
        if len(values) % lanes:
            counts.append(len(values) % lanes)
    out = []
    start = 0
    for count in counts:
        out.append(values[start:start + count])
        start += count
    return out
