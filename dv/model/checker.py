# ---------------------------------------------------------------------------
# checker.py  Bit-exact sync, checker and statistics of a measure
# ---------------------------------------------------------------------------

from dataclasses import dataclass, field

import numpy as np

import prbs

COUNTER_NAMES = (
    "BITS", "CHECKED", "ERRORS", "SLIPS", "SLIP_NET", "SYNC_MISS",
    "LOCK_LOSS", "GATES", "ENERGY", "MSE",
) + tuple(f"EVENT_{k}" for k in range(1, 17))
COUNTERS = len(COUNTER_NAMES)
COUNTER = {name: i for i, name in enumerate(COUNTER_NAMES)}
COUNTER_MAX = (1 << 48) - 1
SLIP_RANGE = 8
YHAT_MIN = -512
YHAT_MAX = 511
EVENT_CLASSES = 16

PATTERN_CODE = {"prbs7": 0, "prbs9": 1, "prbs11": 2, "prbs15": 3,
                "prbs23": 4, "prbs31": 5, "user": 6}
TARGET_CODE = {"pr4": 0, "epr4": 1, "custom": 2}

STATUS = {
    "DONE": 0, "ABORTED": 1, "FLUSHED": 2, "DESC_ERROR": 3, "SYNC_FAIL": 4,
    "LOCK_FAIL": 5, "NO_PROGRESS": 6, "TRUNCATED": 7, "BUS_ERROR": 8,
    "OVERRUN": 9, "UNSUPPORTED": 10,
}


@dataclass
class Setup:
    """Committed setup fields that decide the counts, at their reset values."""

    sync_mark: int = 0x1ACF_FC1D
    sync_tolerance: int = 3
    sync_start: int = 0
    sync_length: int = 0x0800
    verify_len: int = 64
    slip_window: int = 0x0400
    slip_threshold: int = 0x0040
    sync_fail: int = 4
    lock_fail: int = 4
    no_progress: int = 4
    lock_fail_bits: int = 100000
    event_gap: int = 4
    user_len: int = 4096
    target_gain: int = 64
    custom_target: tuple = (64, 64, -64, -64)


def target_levels(target, setup):
    """Integer taps g0 to g3 of the active target."""
    g = setup.target_gain
    if target == "pr4":
        return (g, 0, -g, 0)
    if target == "epr4":
        return (g, g, -g, -g)
    return tuple(setup.custom_target)


def mark_bits(mark):
    return np.array([(mark >> (31 - i)) & 1 for i in range(32)], dtype=np.uint8)


def find_sync(bits, setup):
    """Bit index of the mark in a gate's detected bits, or None."""
    bits = np.asarray(bits, dtype=np.uint8)
    last = min(setup.sync_start + setup.sync_length, len(bits) - 31)
    if last <= setup.sync_start:
        return None
    mark = mark_bits(setup.sync_mark)
    index = np.arange(setup.sync_start, last)
    windows = bits[index[:, None] + np.arange(32)[None, :]]
    distance = np.sum(windows != mark[None, :], axis=1)
    hits = np.nonzero(distance <= setup.sync_tolerance)[0]
    if len(hits) == 0:
        return None
    return int(index[hits[0]])


class _PrbsReference:
    """Free-running reference generator in the generator domain."""

    def __init__(self, order, state_bits):
        self.stages, self.tap, self.inverted = prbs.POLYNOMIALS[order]
        self.history = list(int(b) for b in state_bits[-self.stages:])

    def next(self):
        bit = self.history[-self.tap] ^ self.history[-self.stages]
        self.history.append(bit)
        if len(self.history) > 4 * self.stages + 64:
            del self.history[:len(self.history) - 2 * self.stages - 32]
        return bit

    def ahead(self, count):
        copy = list(self.history)
        out = []
        for _ in range(count):
            bit = copy[-self.tap] ^ copy[-self.stages]
            copy.append(bit)
            out.append(bit)
        return out


@dataclass
class GateResult:
    sync_index: object = None
    data_bits: int = 0
    locked_ever: bool = False
    first_checked: object = None
    lock_bits: list = field(default_factory=list)
    loss_bits: list = field(default_factory=list)
    slips: list = field(default_factory=list)
    checked_mask: object = None
    error_mask: object = None
    reference: object = None
    end: object = None


class Measure:
    """Counters of one measure command, fed one gate of detected bits at a time.

    Every counter follows the measure rules of the interface specification.
    MSE depends on the equalizer and is left at zero here.
    """

    def __init__(self, setup, pattern, target, bits_limit, user=None):
        self.setup = setup
        self.pattern = pattern
        self.target = target
        self.levels = target_levels(target, setup)
        self.bits_limit = bits_limit
        self.user = None if user is None else np.asarray(user[:setup.user_len], dtype=np.uint8)
        self.counters = [0] * COUNTERS
        self.saturated = [False] * COUNTERS
        self.status = None
        self.miss_run = 0
        self.nolock_run = 0
        self.unlocked_bits = 0
        self.gates = []

    # -----------------------------------------------------------------------
    # Counter updates
    # -----------------------------------------------------------------------
    def _add(self, name, amount=1):
        i = COUNTER[name]
        value = self.counters[i] + amount
        if name == "SLIP_NET":
            limit = (1 << 47) - 1
            if value > limit or value < -limit - 1:
                self.saturated[i] = True
                value = max(min(value, limit), -limit - 1)
        elif value > COUNTER_MAX:
            self.saturated[i] = True
            value = COUNTER_MAX
        self.counters[i] = value

    def _close_event(self, state):
        if state["event_first"] is None:
            return
        length = state["event_last"] - state["event_first"] + 1
        self._add(f"EVENT_{min(length, EVENT_CLASSES)}")
        state["event_first"] = None
        state["event_run"] = 0

    # -----------------------------------------------------------------------
    # One gate
    # -----------------------------------------------------------------------
    def gate(self, detected):
        """Count one gate. Returns the GateResult; self.status is set on end."""
        if self.status is not None:
            raise RuntimeError("measure already ended")
        setup = self.setup
        detected = np.asarray(detected, dtype=np.uint8)
        result = GateResult()
        self.gates.append(result)
        self._add("GATES")

        sync = find_sync(detected, setup)
        result.sync_index = sync
        if sync is None:
            self._add("SYNC_MISS")
            self.miss_run += 1
            if setup.sync_fail and self.miss_run >= setup.sync_fail:
                self.status = "SYNC_FAIL"
            return result
        self.miss_run = 0

        data = detected[sync + 32:]
        self._prefix = detected[sync:sync + 32]
        result.data_bits = len(data)
        result.checked_mask = np.zeros(len(data), dtype=np.uint8)
        result.error_mask = np.zeros(len(data), dtype=np.uint8)
        result.reference = np.zeros(len(data), dtype=np.uint8)
        if self.pattern == "user":
            self._gate_user(data, result)
        else:
            self._gate_prbs(data, result)

        if self.status is None:
            if result.locked_ever:
                self.nolock_run = 0
            else:
                self.nolock_run += 1
                if setup.lock_fail and self.nolock_run >= setup.lock_fail:
                    self.status = "LOCK_FAIL"
        return result

    def _start_state(self, prefix):
        return {"event_first": None, "event_last": 0, "event_run": 0,
                "window_count": 0, "window_errors": 0, "locked": False,
                "run": 0, "decided": [], "prefix": [int(b) for b in prefix]}

    def _count_bit(self, state, result, position, bit, reference_bit, checked):
        """Counters for one data bit. Returns True when the measure ends here."""
        setup = self.setup
        self._add("BITS")
        state["decided"].append(int(bit))
        if not checked:
            self.unlocked_bits += 1
            if setup.lock_fail_bits and self.unlocked_bits >= setup.lock_fail_bits:
                self._close_event(state)
                self.status = "LOCK_FAIL"
                result.end = position
                return True
            return False

        error = int(bit) != int(reference_bit)
        result.checked_mask[position] = 1
        result.error_mask[position] = error
        result.reference[position] = reference_bit
        if result.first_checked is None:
            result.first_checked = position
        self._add("CHECKED")
        if error:
            self._add("ERRORS")

        # Ideal sample from reference bits where locked, decisions elsewhere
        total = 0
        for i, level in enumerate(self.levels):
            j = position - i
            if j < 0:
                a = 2 * state["prefix"][j] - 1
            elif i == 0:
                a = 2 * int(reference_bit) - 1
            elif result.checked_mask[j]:
                a = 2 * int(result.reference[j]) - 1
            else:
                a = 2 * state["decided"][j] - 1
            total += level * a
        total = min(max(total, YHAT_MIN), YHAT_MAX)
        self._add("ENERGY", total * total)

        # Error events
        if error:
            if state["event_first"] is None:
                state["event_first"] = position
            state["event_last"] = position
            state["event_run"] = 0
        elif state["event_first"] is not None:
            state["event_run"] += 1
            if state["event_run"] >= setup.event_gap:
                self._close_event(state)

        ended = self.bits_limit and self.counters[COUNTER["CHECKED"]] >= self.bits_limit
        if ended:
            self._close_event(state)
            self.status = "DONE"
            result.end = position
            return True

        # Loss-of-lock windows
        state["window_count"] += 1
        state["window_errors"] += error
        if state["window_errors"] > setup.slip_threshold:
            self._close_event(state)
            self._add("LOCK_LOSS")
            result.loss_bits.append(position)
            state["locked"] = False
            state["run"] = 0
            state["window_count"] = 0
            state["window_errors"] = 0
        elif state["window_count"] >= setup.slip_window:
            state["window_count"] = 0
            state["window_errors"] = 0
        return False

    def _declare_lock(self, state, result, position):
        state["locked"] = True
        state["window_count"] = 0
        state["window_errors"] = 0
        result.locked_ever = True
        result.lock_bits.append(position)
        self.unlocked_bits = 0

    def _record_slip(self, result, slip):
        result.slips.append(slip)
        if slip is None:
            self._add("SLIPS")
        elif slip != 0:
            self._add("SLIPS")
            self._add("SLIP_NET", slip)

    # -----------------------------------------------------------------------
    # PRBS
    # -----------------------------------------------------------------------
    def _gate_prbs(self, data, result):
        order = int(self.pattern[4:])
        stages, tap, inverted = prbs.POLYNOMIALS[order]
        verify = self.setup.verify_len
        received = (data ^ np.uint8(inverted)).astype(np.int64)
        state = self._start_state(self._prefix)
        reference = None
        zero_run = 0
        for p in range(len(data)):
            bit = int(data[p])
            if p >= 1:
                zero_run = zero_run + 1 if received[p - 1] == 0 else 0
            if state["locked"]:
                ref_bit = reference.next() ^ inverted
                if self._count_bit(state, result, p, bit, ref_bit, True):
                    return
                continue

            if reference is not None:
                reference.next()
            if self._count_bit(state, result, p, bit, 0, False):
                return
            if p < stages:
                continue
            predicted = received[p - stages] ^ received[p - tap]
            if zero_run >= stages or predicted != received[p]:
                state["run"] = 0
                continue
            state["run"] += 1
            if state["run"] < verify:
                continue

            new_state = [int(b) for b in received[p - stages + 1:p + 1]]
            if reference is not None:
                self._record_slip(result, self._prbs_slip(reference, new_state, stages))
            reference = _PrbsReference(order, new_state)
            self._declare_lock(state, result, p)
        self._close_event(state)

    @staticmethod
    def _prbs_slip(old, new_state, stages):
        """Slip s for which the old reference delayed by s equals the new one."""
        past = old.history[-(stages + SLIP_RANGE):]
        future = old.ahead(SLIP_RANGE)
        line = past + future
        now = len(past) - 1
        for s in sorted(range(-SLIP_RANGE, SLIP_RANGE + 1), key=lambda v: (abs(v), v)):
            window = line[now - s - stages + 1:now - s + 1]
            if len(window) == stages and window == new_state:
                return s
        return None

    # -----------------------------------------------------------------------
    # User pattern
    # -----------------------------------------------------------------------
    def _gate_user(self, data, result):
        user = self.user
        length = len(user)
        verify = self.setup.verify_len
        state = self._start_state(self._prefix)
        offset = 0
        relocking = False
        runs = {}
        for p in range(len(data)):
            bit = int(data[p])
            if state["locked"]:
                ref_bit = int(user[(p - offset) % length])
                if self._count_bit(state, result, p, bit, ref_bit, True):
                    return
                if not state["locked"]:
                    relocking = True
                    runs = {s: 0 for s in range(-SLIP_RANGE, SLIP_RANGE + 1)}
                continue

            if self._count_bit(state, result, p, bit, 0, False):
                return
            if not relocking:
                if bit != int(user[p % length]):
                    relocking = True
                    runs = {s: 0 for s in range(-SLIP_RANGE, SLIP_RANGE + 1)}
                    continue
                if p == verify - 1:
                    self._declare_lock(state, result, p)
                continue

            winners = []
            for s in runs:
                if bit == int(user[(p - s - offset) % length]):
                    runs[s] += 1
                    if runs[s] >= verify:
                        winners.append(s)
                else:
                    runs[s] = 0
            if winners:
                s = min(winners, key=lambda v: (abs(v), v))
                if result.locked_ever or offset != 0 or s != 0:
                    self._record_slip(result, s)
                offset += s
                relocking = False
                self._declare_lock(state, result, p)
        self._close_event(state)

    # -----------------------------------------------------------------------
    # Record view
    # -----------------------------------------------------------------------
    def counter(self, name):
        return self.counters[COUNTER[name]]
