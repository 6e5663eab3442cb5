# ---------------------------------------------------------------------------
# averager.py  Bit-exact and floating-point model of the average command
# ---------------------------------------------------------------------------

import math
from dataclasses import dataclass, field

import numpy as np

import prbs
import reference

LAG = 32
LAGS = 2 * LAG + 1
SUM_BITS = 48
WORD_MIN = -(1 << 31)
WORD_MAX = (1 << 31) - 1
FRACTION = 1 << 16
BISECTIONS = 16
QUARTERS = 4

# Sharpening gain in 1/64 per bin of nco_step, zero outside the table
GAIN_FIRST_STEP = 1 << 28
GAIN_BIN_STEP = 1 << 22
GAIN_TABLE = (15, 15, 15, 14, 11, 8, 6, 5, 4, 3, 2, 1, 1, 0, 0, 0)

# Cycles from the T-sample that ends a pass to the first T-sample taken at the
# next pass's quarter: the alignment line (DET_LATENCY + CHK_LATENCY = 264)
# and a margin for the repacker, equalizer, averager and timing registers.
SWITCH_MIN = 264
SWITCH_MAX = 328


def pattern_period(pattern, user_len=None):
    if pattern == "user":
        return int(user_len)
    return prbs.period(int(pattern[4:]))


def pattern_signs(pattern, period, user=None):
    """a(i) = +1 where pattern bit d(i) is 1, -1 where it is 0, for one period."""
    bits = prbs.pattern_bits(pattern, period, 0, user)
    return 2 * np.asarray(bits, dtype=np.int64) - 1


def pass_quarter(phases, j):
    return j * QUARTERS // phases


def output_layout(phases, period):
    """Byte offset of the transition response and the output size in bytes."""
    response = 16 * math.ceil(phases * period / 4)
    return response, response + 16 * math.ceil(LAGS * phases / 4)


def saturate_word(value):
    return max(WORD_MIN, min(WORD_MAX, int(value)))


def wrap_sum(value):
    """A sum held in 48 bits."""
    value = int(value) & ((1 << SUM_BITS) - 1)
    return value - (1 << SUM_BITS) if value >> (SUM_BITS - 1) else value


# ---------------------------------------------------------------------------
# Gates
# ---------------------------------------------------------------------------
@dataclass
class AvgGate:
    """One gate as the averager sees it.

    sync_index is the bit index of the mark or None, cycles[k] the cycle in
    which T-sample k left the timing unit (any fixed origin), and
    samples(q) the offset-stream samples of the gate's T-samples at quarter q.
    """

    sync_index: object
    cycles: np.ndarray
    samples: object
    added: int = 0
    passes: list = field(default_factory=list)
    end: object = None


class Average:
    """Accumulators and endings of one average command, gate by gate.

    switch is the number of cycles from the T-sample that ends a pass to the
    first T-sample taken at the next quarter. exact selects integer sums.
    """

    def __init__(self, setup, pattern, phases, periods, user=None, switch=SWITCH_MIN,
                 exact=True, step=0):
        self.setup = setup
        self.step = step
        self.pattern = pattern
        self.phases = phases
        self.periods = periods
        self.period = pattern_period(pattern, setup.user_len)
        self.signs = pattern_signs(pattern, self.period, user)
        self.switch = switch
        self.exact = exact
        kind = object if exact else np.float64
        self.sums = np.zeros((phases, self.period), dtype=kind)
        self.counts = np.zeros((phases, self.period), dtype=np.int64)
        self.phase = 0
        self.due = 0
        self.taken = 0
        self.changes = [(-(1 << 62), pass_quarter(phases, 0))]
        self.miss_run = 0
        self.idle_run = 0
        self.gates = []
        self.status = None

    def quarter_at(self, cycle):
        quarter = self.changes[0][1]
        for start, value in self.changes:
            if cycle >= start:
                quarter = value
        return quarter

    def gate(self, gate):
        """Add one gate. self.status is set when the command ends in it."""
        if self.status is not None:
            raise RuntimeError("average already ended")
        setup = self.setup
        self.gates.append(gate)
        if gate.sync_index is None:
            self.miss_run += 1
            self._no_progress()
            if setup.sync_fail and self.miss_run >= setup.sync_fail:
                if self.status is not None:
                    raise RuntimeError("SYNC_FAIL and NO_PROGRESS in one gate have no order")
                self.status = "SYNC_FAIL"
            return
        self.miss_run = 0

        first = gate.sync_index + 32
        count = len(gate.cycles)
        blocks = np.arange(count) // 8 * 8
        running = False
        values = {}
        for k in range(first, count):
            p = (k - first) % self.period
            quarter = self.quarter_at(gate.cycles[blocks[k]])
            target = pass_quarter(self.phases, self.phase)
            if not running:
                if p != self.due or quarter != target:
                    continue
                running = True
                gate.passes.append((self.phase, k))
            if quarter not in values:
                values[quarter] = gate.samples(quarter)
            sample = values[quarter][k]
            self.sums[self.phase, p] += int(sample) if self.exact else float(sample)
            self.counts[self.phase, p] += 1
            gate.added += 1
            self.taken += 1
            self.due = (p + 1) % self.period
            if self.taken == self.periods * self.period:
                self.phase += 1
                self.taken = 0
                self.due = 0
                running = False
                if self.phase == self.phases:
                    self.status = "DONE"
                    gate.end = k
                    break
                self.changes.append((gate.cycles[k] + self.switch,
                                     pass_quarter(self.phases, self.phase)))
        if gate.added:
            self.idle_run = 0
        else:
            self._no_progress()

    def _no_progress(self):
        self.idle_run += 1
        limit = self.setup.no_progress
        if self.status is None and limit and self.idle_run >= limit:
            self.status = "NO_PROGRESS"

    # -----------------------------------------------------------------------
    # Calculation
    # -----------------------------------------------------------------------
    def response(self):
        """Transition response g[n], interleaved by phase, words or floats."""
        return transition_response(self.sums, self.signs, self.exact, self.step)

    def average_words(self):
        return [saturate_word(v) for v in self.sums.reshape(-1)]

    def response_words(self):
        return [saturate_word(v) for v in self.response()]

    def result(self):
        return peak_and_width(self.response(), self.phases)


def sharpen_shift(phases):
    return 10 - 2 * (phases.bit_length() - 1)


def sharpen_gain(step):
    """Gain of the table bin that nco_step falls in, zero outside the table."""
    index = (step - GAIN_FIRST_STEP) // GAIN_BIN_STEP
    return GAIN_TABLE[index] if 0 <= index < len(GAIN_TABLE) else 0


def sharpen(words, phases, step):
    """g[n] = h[n] + floor(G (2 h[n] - h[n-1] - h[n+1]) / 2^(10 - 2k)), ends repeated."""
    gain = sharpen_gain(step)
    shift = sharpen_shift(phases)
    last = len(words) - 1
    out = []
    for n, value in enumerate(words):
        before = words[max(n - 1, 0)]
        after = words[min(n + 1, last)]
        out.append(saturate_word(value + ((gain * (2 * value - before - after)) >> shift)))
    return out


def transition_response(sums, signs, exact=True, step=0):
    """Interleaved response of the averages.

    Integer sums give the instance's words: h in 48 bits, saturated and
    sharpened. Floating-point sums stand for ideal T-samples, which lack the
    droop of the instance's offset interpolator that the sharpening offsets,
    so h is returned as correlated.
    """
    phases, period = sums.shape
    lags = np.arange(-LAG, LAG + 1)
    index = (np.arange(period)[:, None] - lags[None, :]) % period
    table = signs[index]
    out = [0] * (LAGS * phases)
    for j in range(phases):
        if exact:
            row = [int(v) for v in sums[j]]
            total = 0
            for i in range(LAGS):
                column = table[:, i]
                total = wrap_sum(total + sum(a * int(c) for a, c in zip(row, column)))
                out[i * phases + j] = total
        else:
            correlation = np.asarray(sums[j], dtype=np.float64) @ table
            for i, value in enumerate(np.cumsum(correlation)):
                out[i * phases + j] = float(value)
    if exact:
        return sharpen([saturate_word(v) for v in out], phases, step)
    return out


# ---------------------------------------------------------------------------
# Peak and PW50
# ---------------------------------------------------------------------------
@dataclass
class Result:
    no_peak: bool
    peak: float = 0.0
    time: float = 0.0
    pw50: float = 0.0
    peak_index: int = 0
    crossed: bool = True

    def words(self):
        """Result words 59 to 61 of the record."""
        if self.no_peak:
            return [0, 0, 0]
        return [saturate_word(round(self.peak)), saturate_word(round(self.time * FRACTION)),
                saturate_word(round(self.pw50 * FRACTION))]


def _cubic(h, n, u):
    """Lagrange cubic through h[n-1], h[n], h[n+1], h[n+2] at n + u."""
    last = len(h) - 1
    y = [float(h[min(max(i, 0), last)]) for i in (n - 1, n, n + 1, n + 2)]
    return (-u * (u - 1.0) * (u - 2.0) / 6.0 * y[0]
            + (u + 1.0) * (u - 1.0) * (u - 2.0) / 2.0 * y[1]
            - (u + 1.0) * u * (u - 2.0) / 2.0 * y[2]
            + (u + 1.0) * u * (u - 1.0) / 6.0 * y[3])


def _crossing(h, n, level, rising):
    low, high = 0.0, 1.0
    for _ in range(BISECTIONS):
        middle = 0.5 * (low + high)
        above = _cubic(h, n, middle) >= level
        if above == rising:
            high = middle
        else:
            low = middle
    return n + 0.5 * (low + high)


def peak_and_width(h, phases):
    """Peak value, peak time and PW50 in T of an interleaved response."""
    values = [float(v) for v in h]
    m = int(np.argmax(values))
    last = len(values) - 1
    if m == 0 or m == last:
        return Result(no_peak=True, peak_index=m)
    left, centre, right = values[m - 1], values[m], values[m + 1]
    curve = left - 2.0 * centre + right
    shift = 0.0 if curve == 0 else 0.5 * (left - right) / curve
    peak = centre - 0.25 * (left - right) * shift
    half = 0.5 * peak

    n = m - 1
    while n >= 0 and values[n] >= half:
        n -= 1
    start = _crossing(values, max(n, 0), half, True) if n >= 0 else 0.0
    n = m
    while n + 1 <= last and values[n + 1] >= half:
        n += 1
    end = _crossing(values, n, half, False) if n + 1 <= last else float(last)

    def time(index):
        return index / phases - LAG

    # Below H/2 at the peak itself, PW50 is free
    return Result(no_peak=False, peak=peak, time=time(m + shift),
                  pw50=time(end) - time(start), peak_index=m, crossed=values[m] >= half)


# ---------------------------------------------------------------------------
# Offset stream of a gate from the media
# ---------------------------------------------------------------------------
def offset_stream(bench, info, wave, quarter, phase_offset=0, jitter=None):
    """Offset-stream samples of a gate's T-samples, floating point.

    wave is the front-end output (ADC sample times the gain), and T-sample k
    of the gate is the one of written bit first_sample_bit + k, taken at its
    T-instant plus quarter * T/4 plus phase_offset / 65536 T.
    """
    period = bench.config.bit_period
    count = info.last_sample_bit + 1 - info.first_sample_bit
    instants = bench.sample_times(info)[info.first_sample_bit:info.first_sample_bit + count]
    instants = instants + (quarter / QUARTERS + phase_offset / 65536.0) * period
    if jitter is not None:
        instants = instants + jitter[:count] * period
    return reference.interpolate_sinc(wave, instants)


def production_cycles(bench, info):
    count = info.last_sample_bit + 1 - info.first_sample_bit
    times = bench.sample_times(info)[info.first_sample_bit:info.first_sample_bit + count]
    return np.floor(times / 8.0).astype(np.int64)
