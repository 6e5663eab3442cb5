# ---------------------------------------------------------------------------
# det_model.py  Bit-exact model of the block Viterbi detector
# ---------------------------------------------------------------------------

import numpy as np

LANES = 8
BLOCK = 64
WARMUP = 32
TAIL = 32
WINDOW = WARMUP + BLOCK + TAIL
STATES = 8

Y_SHIFT = 3
Y_LIMIT = 63

TAP_SHIFT = 7
Z_SHIFT = TAP_SHIFT - 1
Z_LIMIT = 254
Q_SHIFT = TAP_SHIFT + Y_SHIFT - 1
Q_LIMIT = 126


# ---------------------------------------------------------------------------
# Quantization
# ---------------------------------------------------------------------------

def quantize(values):
    """Round to a step of 8 (halves up) and clip to +-63."""
    values = np.asarray(values, dtype=np.int64)
    return np.clip((values + (1 << (Y_SHIFT - 1))) >> Y_SHIFT, -Y_LIMIT, Y_LIMIT)


def half_levels(target):
    """Quantized levels of the eight branches whose newest bit is 1.

    Index p holds b(k-1), b(k-2), b(k-3) in bits 2, 1, 0.
    """
    g0, g1, g2, g3 = (int(t) for t in target)
    sign = lambda bit: 1 if bit else -1
    raw = [g0 + g1 * sign(p & 4) + g2 * sign(p & 2) + g3 * sign(p & 1) for p in range(8)]
    return quantize(raw)


def branch_levels(half):
    """Level of branch n = {b(k), b(k-1), b(k-2), b(k-3)}, b(k) in bit 3."""
    levels = np.zeros(16, dtype=np.int64)
    for n in range(16):
        levels[n] = half[n - 8] if n >= 8 else -half[7 - n]
    return levels


# ---------------------------------------------------------------------------
# Trellis
# ---------------------------------------------------------------------------
# State s holds b(k-1), b(k-2), b(k-3) in bits 2, 1, 0. Next state s' has
# predecessors {s'[1:0], c} for c = 0, 1 and takes branch n = {s', c}.

NEXT = np.arange(STATES)
PRED = [((NEXT & 3) << 1) | c for c in (0, 1)]
BRANCH = [(NEXT << 1) | c for c in (0, 1)]


def trace_back(metric, survivors):
    """Decided bits of every row, traced back from its best final state."""
    length, count, _ = survivors.shape
    state = np.argmin(metric, axis=1)
    rows = np.arange(count)
    decided = np.zeros((count, length), dtype=np.uint8)
    for k in range(length - 1, -1, -1):
        decided[:, k] = state >> 2
        choice = survivors[k, rows, state]
        state = ((state & 3) << 1) | choice
    return decided


def run_windows(frames, live, levels, metric_fn):
    """Viterbi over each row of frames; returns the decided bit of every step.

    Metrics start equal. Ties in the add-compare-select keep c = 0, and the
    final best state is the lowest-numbered one of the smallest metric.
    """
    count, length = frames.shape
    metric = np.zeros((count, STATES), dtype=np.int64 if metric_fn is None else np.float64)
    survivors = np.zeros((length, count, STATES), dtype=np.int64)
    for k in range(length):
        sample = frames[:, k:k + 1]
        on = live[:, k:k + 1]
        cost = []
        for c in (0, 1):
            lvl = levels[BRANCH[c]][None, :]
            if metric_fn is None:
                bm = lvl * lvl - 2 * sample * lvl
            else:
                bm = metric_fn(sample, lvl)
            cost.append(metric[:, PRED[c]] + np.where(on, bm, 0))
        choose = cost[1] < cost[0]
        metric = np.where(choose, cost[1], cost[0])
        if metric_fn is not None:
            metric = metric - metric.min(axis=1, keepdims=True)
        survivors[k] = choose
    return trace_back(metric, survivors)


def frame_gate(samples):
    """Windows of one gate: rows of WINDOW steps and their live flags."""
    total = len(samples)
    blocks = (total + BLOCK - 1) // BLOCK
    if blocks == 0:
        return None, None
    first = np.arange(blocks) * BLOCK - WARMUP
    index = first[:, None] + np.arange(WINDOW)[None, :]
    live = (index >= 0) & (index < total)
    frames = np.where(live, np.asarray(samples)[np.clip(index, 0, max(total - 1, 0))], 0)
    return frames, live


def detect_gate(y, target):
    """Decided bits of one gate from its equalized 10-bit samples y."""
    y = np.asarray(y, dtype=np.int64)
    total = len(y)
    frames, live = frame_gate(quantize(y))
    if frames is None:
        return np.zeros(0, dtype=np.uint8)
    levels = branch_levels(half_levels(target))
    decided = run_windows(frames, live, levels, None)
    return decided[:, WARMUP:WARMUP + BLOCK].reshape(-1)[:total]


# ---------------------------------------------------------------------------
# Noise-predictive mode
# ---------------------------------------------------------------------------

def prediction_taps(target, taps):
    """Prediction parts q(1) to q(5) of the whitened target, in half steps."""
    g = [0] + [int(t) for t in target] + [0]
    p1, p2 = (int(t) for t in taps)
    q = []
    for j in range(1, 6):
        raw = p1 * g[j] + p2 * g[j - 1] + (1 << (Q_SHIFT - 1))
        q.append(min(max(raw >> Q_SHIFT, -Q_LIMIT), Q_LIMIT))
    return q


def np_levels(target, taps):
    """Levels L(m) of the 32 branches whose newest bit is 1, in half steps.

    m holds b(k-1) to b(k-5) in bits 4 to 0.
    """
    half = half_levels(target)
    q = prediction_taps(target, taps)
    levels = np.zeros(32, dtype=np.int64)
    for m in range(32):
        total = 2 * int(half[m >> 2])
        for j in range(1, 6):
            total -= (2 * ((m >> (5 - j)) & 1) - 1) * q[j - 1]
        levels[m] = total
    return levels


def whiten(current, prev1, prev2, p1, p2):
    """Whitened samples in half steps."""
    raw = (current << TAP_SHIFT) - p1 * prev1 - p2 * prev2 + (1 << (Z_SHIFT - 1))
    return np.clip(raw >> Z_SHIFT, -Z_LIMIT, Z_LIMIT)


def run_windows_np(z, live, levels):
    """Per-survivor Viterbi over each row; levels holds one table per row.

    Every row starts from equal metrics with u = 0 in every state, so the
    dead warm-up steps of window 0 leave it as a start at its first sample.
    """
    count, length = z.shape
    rows = np.arange(count)
    squares = levels * levels
    metric = np.zeros((count, STATES), dtype=np.int64)
    older = np.zeros((count, STATES), dtype=np.int64)
    survivors = np.zeros((length, count, STATES), dtype=np.int64)
    for k in range(length):
        sample = z[:, k]
        on = live[:, k]
        cost = np.zeros((2, count, STATES), dtype=np.int64)
        for nxt in range(STATES):
            for c in (0, 1):
                pred = ((nxt & 3) << 1) | c
                m = ((nxt & 3) << 3) | (c << 2) | older[:, pred]
                if nxt & 4:
                    bm = squares[rows, m] - 2 * sample * levels[rows, m]
                else:
                    m = 31 - m
                    bm = squares[rows, m] + 2 * sample * levels[rows, m]
                cost[c, :, nxt] = metric[:, pred] + np.where(on, bm, 0)
        choose = cost[1] < cost[0]
        shifted = np.zeros_like(older)
        for nxt in range(STATES):
            pred0 = (nxt & 3) << 1
            pred1 = pred0 | 1
            shifted[:, nxt] = np.where(choose[:, nxt], 2 | (older[:, pred1] >> 1), older[:, pred0] >> 1)
        older = shifted
        metric = np.where(choose, cost[1], cost[0])
        survivors[k] = choose
    return trace_back(metric, survivors)


def detect_gate_np(y, target, window_taps):
    """Decided bits of one NP gate; window_taps holds (p1, p2) of each window."""
    y = np.asarray(y, dtype=np.int64)
    total = len(y)
    blocks = (total + BLOCK - 1) // BLOCK
    if blocks == 0:
        return np.zeros(0, dtype=np.uint8)
    yq = quantize(y)
    first = np.arange(blocks) * BLOCK - WARMUP
    index = first[:, None] + np.arange(WINDOW)[None, :]
    live = (index >= 0) & (index < total)

    def at(offset):
        where = index - offset
        inside = (where >= 0) & (where < total)
        return np.where(inside, yq[np.clip(where, 0, total - 1)], 0)

    taps = np.asarray([window_taps[k] for k in range(blocks)], dtype=np.int64)
    z = whiten(at(0), at(1), at(2), taps[:, 0:1], taps[:, 1:2])
    levels = np.stack([np_levels(target, window_taps[k]) for k in range(blocks)])
    decided = run_windows_np(z, live, levels)
    return decided[:, WARMUP:WARMUP + BLOCK].reshape(-1)[:total]


def detect_gate_float(y, target, windowed=True):
    """Floating-point Viterbi on unquantized samples, for the BER comparison."""
    y = np.asarray(y, dtype=np.float64)
    total = len(y)
    taps = np.asarray(target, dtype=np.float64)
    levels = np.zeros(16)
    for n in range(16):
        bits = [(n >> 3) & 1, (n >> 2) & 1, (n >> 1) & 1, n & 1]
        levels[n] = sum(taps[i] * (2 * bits[i] - 1) for i in range(4))
    square = lambda sample, lvl: (sample - lvl) ** 2
    if windowed:
        frames, live = frame_gate(y)
        decided = run_windows(frames, live, levels, square)
        return decided[:, WARMUP:WARMUP + BLOCK].reshape(-1)[:total]
    frames = y[None, :]
    live = np.ones_like(frames, dtype=bool)
    return run_windows(frames, live, levels, square)[0]


# ---------------------------------------------------------------------------
# Channel
# ---------------------------------------------------------------------------

def ideal(bits, target):
    """Noiseless target output, bits before the gate taken as zero."""
    a = 2.0 * np.asarray(bits, dtype=np.float64) - 1.0
    out = np.zeros(len(a))
    for i, tap in enumerate(target):
        out[i:] += tap * a[:len(a) - i]
        out[:i] += tap * -1.0
    return out


def equalized(bits, target, sigma, rng):
    """Float and 10-bit equalizer outputs for a bit sequence."""
    clean = ideal(bits, target)
    noisy = clean + (rng.normal(0.0, sigma, len(clean)) if sigma > 0 else 0.0)
    return noisy, np.clip(np.round(noisy), -512, 511).astype(np.int64)
