# ---------------------------------------------------------------------------
# data.py  Models of the scope, stream and histogram engines
# ---------------------------------------------------------------------------

from dataclasses import dataclass, field

import numpy as np

import calibrate
import channel
import checker
import reference
import script as scr
import timing_fit
from bench import nco_step

# ---------------------------------------------------------------------------
# Constants of the interface
# ---------------------------------------------------------------------------
STREAM_CLIENT = 0
CAPTURE_CLIENT = 1
HISTO_CLIENT = 2
BEAT_BYTES = 16
BEAT_WORDS = 4
RING_SAMPLES = 36864
HISTO_BINS = 256
HISTO_BYTES = 4 * HISTO_BINS
BIN_MAX = (1 << 32) - 1

PROBE = {"adc": 0, "frontend": 1, "interpolated": 2, "equalized": 3, "error": 4, "bits": 5,
         "timing": 6, "offset": 7}
TRIGGER = {"rise": 0, "fall": 1, "sync": 2, "event": 3, "position": 4, "level": 5}
SOURCE = {"adc": 0, "frontend": 1, "interpolated": 2, "equalized": 3, "error": 4}

TRAILER_ABORT = 1
TRAILER_OVERRUN = 2
TRAILER_TRUNCATED = 4

RECORD_ADDRESS = 56
RECORD_LENGTH = 58
RECORD_RESULT = 59

# Bits of a bits-probe sample
BIT_DETECTED = 0
BIT_REFERENCE = 1
BIT_ERROR = 2
BIT_CHECKED = 3
BIT_DATA = 4
BIT_LOCKED = 5
BIT_VALID = 6


# ---------------------------------------------------------------------------
# Descriptors
# ---------------------------------------------------------------------------
def stream_descriptor(gates, errors=True, offset=0, length=0, cookie=0, wait_index=False,
                      commit=False):
    return scr.descriptor("stream", [int(errors), gates & 0xFFFF, 0, offset, length],
                          cookie=cookie, wait_index=wait_index, commit=commit)


def scope_descriptor(probe, trigger, pre, post, offset=0, length=0, level=0, falling=False,
                     position=0, cookie=0, wait_index=False, commit=False):
    word1 = PROBE.get(probe, probe) | (TRIGGER.get(trigger, trigger) << 4) | (int(falling) << 8)
    return scr.descriptor("scope", [word1, pre, post, offset, length, level & 0xFFFF,
                                    position & 0xFFFFFFFF],
                          cookie=cookie, wait_index=wait_index, commit=commit)


def histo_descriptor(source, gates, shift=0, bin_offset=0, offset=0, length=0, cookie=0,
                     wait_index=False, commit=False):
    word1 = SOURCE.get(source, source) | ((shift & 0xF) << 8) | ((bin_offset & 0x3FF) << 16)
    return scr.descriptor("histo", [word1, gates & 0xFFFF, 0, offset, length], cookie=cookie,
                          wait_index=wait_index, commit=commit)


def window_writes(script, client, base, size):
    address = scr.REG["DMA_WINDOW0"] + 16 * client
    script.wr(address, base & scr.WORD_MASK)
    script.wr(address + 4, base >> 32)
    script.wr(address + 8, size)


# ---------------------------------------------------------------------------
# Records of data commands
# ---------------------------------------------------------------------------
def expect_data_record(script, number, opcode, status, cookie, address=None, length=None,
                       results=None, flags=0):
    """Head, zero counters, ADDRESS, LENGTH and result words 59 to 63.

    results holds five values, or None for a word that is not judged, or a
    (low, high) pair for a range.
    """
    script.expect_head(number, opcode, status, cookie, flags)
    script.expect_zero_counters(number)
    if address is not None:
        script.rec(number, RECORD_ADDRESS, address & scr.WORD_MASK)
        script.rec(number, RECORD_ADDRESS + 1, (address >> 32) & 0xFF, 0xFF)
    if length is not None:
        script.rec(number, RECORD_LENGTH, length)
    for k, value in enumerate(results or ()):
        if value is None:
            continue
        if isinstance(value, tuple):
            script.recrange(number, RECORD_RESULT + k, value[0], value[1])
        else:
            script.rec(number, RECORD_RESULT + k, value & scr.WORD_MASK)


# ---------------------------------------------------------------------------
# Checker output of a gate
# ---------------------------------------------------------------------------
@dataclass
class GateBits:
    """Checker output of one gate, by bit index from the gate's first T-sample."""

    detected: np.ndarray
    reference: np.ndarray
    error: np.ndarray
    checked: np.ndarray
    data: np.ndarray
    locked: np.ndarray
    sync_index: object
    lock_positions: list = field(default_factory=list)
    care: np.ndarray = None


# Bits after the first preamble bit from which the timing must have settled
SETTLED_BITS = 300


def clipped_yhat(bits, levels):
    """Target output of the bits, clipped to the equalizer output range as the error stage does."""
    return np.clip(reference.ideal_output(bits, levels), checker.YHAT_MIN, checker.YHAT_MAX)


def gate_bits(bench, info, pattern, target=None, setup=None, care_start=None):
    """Detected bits and the checker's flags for one gate.

    The residual phase is promised only from 300 T after the preamble
    start, so the bits before that place are not judged (care is zero).
    """
    target = target or info.target
    detected = np.asarray(bench.detected(info), dtype=np.uint8)
    count = len(detected)
    model = checker.Measure(setup or bench.setup, pattern, target, 0, user=bench.user)
    result = model.gate(detected)
    reference_bits = np.zeros(count, dtype=np.uint8)
    error = np.zeros(count, dtype=np.uint8)
    checked = np.zeros(count, dtype=np.uint8)
    data = np.zeros(count, dtype=np.uint8)
    locked = np.zeros(count, dtype=np.uint8)
    lock_positions = []
    if result.sync_index is not None:
        first = result.sync_index + 32
        data[first:] = 1
        length = result.data_bits
        checked[first:first + length] = result.checked_mask[:length]
        error[first:first + length] = result.error_mask[:length]
        reference_bits[first:first + length] = result.reference[:length]
        events = sorted([(p, 1) for p in result.lock_bits] + [(p, 0) for p in result.loss_bits])
        state = 0
        previous = 0
        for position, kind in events:
            locked[first + previous:first + position] = state
            state = kind
            previous = position
        locked[first + previous:] = state
        lock_positions = [first + p for p in result.lock_bits + result.loss_bits]
    if care_start is None:
        delay = bench.delay(target)
        care_start = info.preamble_bit + SETTLED_BITS - (info.first_sample_bit - delay)
    care = np.ones(count, dtype=np.uint8)
    care[:max(care_start, calibrate.MAIN_TAP)] = 0
    return GateBits(detected=detected, reference=reference_bits, error=error, checked=checked,
                    data=data, locked=locked, sync_index=result.sync_index,
                    lock_positions=lock_positions, care=care)


# ---------------------------------------------------------------------------
# Stream
# ---------------------------------------------------------------------------
def pack_bits(bits):
    """Bits to 32-bit words, bit 0 of word 0 the first."""
    bits = np.asarray(bits, dtype=np.uint64)
    padded = np.zeros(((len(bits) + 31) // 32) * 32, dtype=np.uint64)
    padded[:len(bits)] = bits
    weights = np.uint64(1) << np.arange(32, dtype=np.uint64)
    return [int(w) for w in (padded.reshape(-1, 32) * weights).sum(axis=1)]


class StreamModel:
    """Beats a stream command writes into its region, and its record."""

    def __init__(self, errors=True, gates=0, region_bytes=1 << 30):
        self.errors = errors
        self.gates_limit = gates
        self.region_beats = region_bytes // BEAT_BYTES
        self.words = []
        self.masks = []
        self.bits_written = 0
        self.gates_streamed = 0
        self.status = None
        self.trailers = []

    @property
    def bits_per_beat(self):
        return 64 if self.errors else 128

    @property
    def beats(self):
        return len(self.words) // BEAT_WORDS

    def _beat(self, words, masks):
        self.words.extend(int(w) & scr.WORD_MASK for w in words)
        self.masks.extend(int(m) & scr.WORD_MASK for m in masks)

    def _trailer(self, bits, flags):
        number = self.gates_streamed
        self.trailers.append((self.beats, bits, flags, number))
        self._beat([bits, flags, number, 0], [scr.WORD_MASK] * 4)
        self.gates_streamed += 1
        self.bits_written += bits

    def gate(self, gate, stop_at=None, flags=0):
        """Stream one gate; stop_at cuts it after that many bits with trailer flags."""
        if self.status is not None:
            return
        per_beat = self.bits_per_beat
        bits = gate.detected
        care = gate.care
        count = len(bits) if stop_at is None else min(stop_at, len(bits))
        written = 0
        while written < count:
            if self.region_beats - self.beats == 1:
                self._trailer(written, TRAILER_TRUNCATED)
                self.status = "TRUNCATED"
                return
            take = min(per_beat, count - written)
            chunk = np.zeros(per_beat, dtype=np.uint8)
            chunk_care = np.ones(per_beat, dtype=np.uint8)
            chunk[:take] = bits[written:written + take]
            chunk_care[:take] = care[written:written + take]
            if self.errors:
                flags_chunk = np.zeros(64, dtype=np.uint8)
                flags_chunk[:take] = gate.error[written:written + take]
                flags_care = chunk_care.copy()
                line = np.concatenate([chunk, flags_chunk])
                line_care = np.concatenate([chunk_care, flags_care])
            else:
                line, line_care = chunk, chunk_care
            self._beat(pack_bits(line), pack_bits(line_care))
            written += take
        if self.region_beats - self.beats < 1:
            self.status = "TRUNCATED"
            return
        self._trailer(written, flags)
        if flags & TRAILER_ABORT:
            self.status = "ABORTED"
        elif flags & TRAILER_OVERRUN:
            self.status = "OVERRUN"
        elif self.gates_limit and self.gates_streamed >= self.gates_limit:
            self.status = "DONE"

    def results(self):
        return [self.bits_written & scr.WORD_MASK, (self.bits_written >> 32) & 0xFFFF,
                self.gates_streamed, self.beats, 0]


# ---------------------------------------------------------------------------
# Histogram
# ---------------------------------------------------------------------------
def histogram(samples, shift=0, offset=0):
    """Bins of a histo command: min(max((s >>> shift) + offset, 0), 255)."""
    samples = np.asarray(samples, dtype=np.int64)
    index = np.clip((samples >> shift) + offset, 0, HISTO_BINS - 1)
    bins = np.bincount(index, minlength=HISTO_BINS).astype(np.int64)
    return np.minimum(bins, BIN_MAX)


def gate_adc(stimulus, info):
    """ADC samples of every valid cycle while the gate is high."""
    cycles = np.arange(info.rise_cycle, info.fall_cycle)
    cycles = cycles[stimulus.valid[cycles] != 0]
    lanes = stimulus.samples.reshape(-1, channel.LANES)
    return lanes[cycles].reshape(-1)


def frontend_output(stimulus, fe_gain, asym=0):
    """Front-end output of every sample with the offset and gain loops off."""
    return calibrate.frontend(stimulus.samples, fe_gain, 0.0, asym).astype(np.int64)


# ---------------------------------------------------------------------------
# Floating-point path of a gate
# ---------------------------------------------------------------------------
def t_instants(bench, info, offset_bits=0.0):
    """Instants of T-samples 0 to N - 1 of a gate, in ADC sample periods."""
    times = bench.sample_times(info)
    count = len(bench.detected(info))
    span = times[info.first_sample_bit:info.first_sample_bit + count]
    return span + offset_bits * bench.config.bit_period


def fit_weak_windows(bench, info, fit_start=timing_fit.FIT_START,
                     fit_len=timing_fit.FIT_LEN):
    """Fit windows over media without a transition, which read no tone."""
    bits = bench.track.bits()
    count = min(fit_len // timing_fit.WINDOW, timing_fit.MAX_WINDOWS)
    weak = []
    for j in range(count):
        first = info.first_sample_bit + fit_start + timing_fit.WINDOW * j
        window = bits[first:first + timing_fit.WINDOW]
        if len(window) == 0 or np.all(window == window[0]):
            weak.append(j)
    return weak


def fit_instants(bench, info, fit_start=timing_fit.FIT_START, fit_len=timing_fit.FIT_LEN,
                 span=timing_fit.SPAN_CYCLES, enable=True):
    """T-instants of a gate with the zero-phase start's fit, as timing_fit.Instants.

    The NCO starts at the gate's first sample with nco_step, and every
    window reads the phase of the channel's own T-instants.
    """
    true = bench.sample_times(info)
    low = max(info.first_sample_bit - 8, 0)
    true = true[low:info.last_sample_bit + 8]
    step = nco_step(bench.config.rate_gbps) / float(1 << 28)
    return timing_fit.gate_instants(info.rise_cycle * channel.LANES,
                                    info.fall_cycle * channel.LANES, step, true,
                                    fit_start=fit_start, fit_len=fit_len, span=span,
                                    weak=fit_weak_windows(bench, info, fit_start, fit_len),
                                    enable=enable)


def acquiring_instants(bench, info):
    """Instants of every T-sample of a gate, those of the fit included.

    Up to the third window's correction the NCO runs from the gate's first
    sample at nco_step. The corrections then move it onto the true
    T-instants, adding or skipping T-instants on the way. Returns the
    instants and the count of T-samples beyond the gate's bit cells.
    """
    result = fit_instants(bench, info)
    return result.times, len(result.times) - len(bench.detected(info))


def path_samples(bench, stimulus, info, fe_gain, taps, phase_bits=0.0, offset_bits=0.0,
                 asym=0, acquiring=False):
    """T-samples, equalizer output and error of a gate in the instance's formats.

    The interpolation is band-limited, so the instance's polynomial
    interpolator and its residual phase differ from it by a bounded amount.
    With acquiring set, the T-samples of the zero-phase start's fit are
    taken where its corrections place them, and yhat of every T-sample comes from a
    floating-point Viterbi detector on y, as the detector's decisions stand
    in for the reference bits before lock.
    """
    fe = calibrate.frontend(stimulus.samples, fe_gain, 0.0, asym)
    if acquiring:
        times, _ = acquiring_instants(bench, info)
        times = times + phase_bits * bench.config.bit_period
    else:
        times = t_instants(bench, info, phase_bits)
    x = np.clip(np.rint(reference.interpolate_sinc(fe, times)), -512, 511)
    count = len(x)
    codes = np.asarray(taps, dtype=np.float64)
    y = np.zeros(count)
    for i, code in enumerate(codes):
        y[i:] += code * x[:count - i]
    y = np.clip(np.rint(y / calibrate.TAP_UNITY), -512, 511)
    levels = np.asarray(checker.target_levels(info.target, bench.setup), dtype=np.float64)
    if acquiring:
        detected = reference.viterbi(y, levels).astype(np.float64)
    else:
        detected = np.asarray(bench.detected(info), dtype=np.float64)
    yhat = clipped_yhat(detected[:count], levels)
    offs = None
    if offset_bits:
        offs_times = t_instants(bench, info, phase_bits + offset_bits)
        offs = np.clip(np.rint(reference.interpolate_sinc(fe, offs_times)), -512, 511)
    return {"x": x.astype(np.int64), "y": y.astype(np.int64), "yhat": yhat.astype(np.int64),
            "e": (y - yhat).astype(np.int64), "offs": offs}


# ---------------------------------------------------------------------------
# Scope
# ---------------------------------------------------------------------------
def sample_words(samples):
    """16-bit samples, two to a word, sample 2i in bits 15:0."""
    samples = np.asarray(samples, dtype=np.int64) & 0xFFFF
    if len(samples) % 2:
        samples = np.concatenate([samples, [0]])
    pairs = samples.reshape(-1, 2)
    return [int(a | (b << 16)) for a, b in pairs]


def capture_window(cycles, trigger, pre, post, start=0):
    """Probe cycles drained for a trigger at probe cycle `trigger`.

    cycles is an array of per-cycle samples (rows of eight). The ring holds
    the cycles from `start` on, so fewer than pre / 8 may lie before T0.
    """
    first = max(trigger - pre // 8, start, trigger - (RING_SAMPLES // 8 - post // 8))
    last = trigger + post // 8
    return cycles[first:last], trigger - first


def bits_probe_cycles(gate):
    """Bits-probe samples of a gate's checker blocks, and which bits are judged."""
    count = len(gate.detected)
    blocks = (count + 7) // 8
    samples = np.zeros(blocks * 8, dtype=np.int64)
    care = np.zeros(blocks * 8, dtype=np.int64)
    valid = np.zeros(blocks * 8, dtype=np.int64)
    valid[:count] = 1
    samples[:count] = (gate.detected.astype(np.int64) << BIT_DETECTED) \
        | (gate.reference.astype(np.int64) << BIT_REFERENCE) \
        | (gate.error.astype(np.int64) << BIT_ERROR) \
        | (gate.checked.astype(np.int64) << BIT_CHECKED) \
        | (gate.data.astype(np.int64) << BIT_DATA) \
        | (gate.locked.astype(np.int64) << BIT_LOCKED) \
        | (valid[:count] << BIT_VALID)
    # The reference bit is judged only where the bit is checked, the locked
    # flag only in blocks without a lock change, and lanes past the count
    # only for the valid bit.
    full = (1 << BIT_DETECTED) | (1 << BIT_ERROR) | (1 << BIT_CHECKED) | (1 << BIT_DATA) \
        | (1 << BIT_LOCKED) | (1 << BIT_VALID)
    care[:count] = full | (gate.checked.astype(np.int64) << BIT_REFERENCE)
    care[:count][gate.care == 0] = 1 << BIT_VALID
    care[count:] = 1 << BIT_VALID
    for position in gate.lock_positions:
        block = position // 8
        care[8 * block:8 * block + 8] &= ~(1 << BIT_LOCKED)
        if block + 1 < blocks:
            care[8 * block + 8:8 * block + 16] &= ~(1 << BIT_LOCKED)
    return samples.reshape(-1, 8), care.reshape(-1, 8)


def mask16(care_bits):
    """Per-sample masks of 16 bits from bit masks, two samples a word."""
    care_bits = np.asarray(care_bits, dtype=np.int64).reshape(-1)
    if len(care_bits) % 2:
        care_bits = np.concatenate([care_bits, [0]])
    pairs = care_bits.reshape(-1, 2)
    return [int((a & 0xFFFF) | ((b & 0xFFFF) << 16)) for a, b in pairs]


def event_cycle(bench, info, bit_index):
    """ADC cycle of the T-sample that the main tap weights for detected bit k."""
    times = t_instants(bench, info)
    sample = times[max(bit_index - calibrate.MAIN_TAP, 0)]
    return int(np.floor(sample / channel.LANES))


def first_event(gate, start_bit=0):
    """Bit index of the first error of the first error event from start_bit on."""
    hits = np.nonzero(gate.error[start_bit:])[0]
    return None if len(hits) == 0 else int(hits[0]) + start_bit


# ---------------------------------------------------------------------------
# One T-sample more or less in the preamble
# ---------------------------------------------------------------------------
def shift_values(values, shift, fill=0):
    """A gate's per-bit values with `shift` bits more (or fewer) before them."""
    values = np.asarray(values)
    if shift > 0:
        return np.concatenate([np.full(shift, fill, dtype=values.dtype), values])
    if shift < 0:
        return values[-shift:]
    return values


def shift_gate(gate, shift):
    """The checker output of a gate whose preamble held `shift` more T-samples."""
    return GateBits(detected=shift_values(gate.detected, shift),
                    reference=shift_values(gate.reference, shift),
                    error=shift_values(gate.error, shift),
                    checked=shift_values(gate.checked, shift),
                    data=shift_values(gate.data, shift),
                    locked=shift_values(gate.locked, shift),
                    sync_index=gate.sync_index + shift,
                    lock_positions=[p + shift for p in gate.lock_positions],
                    care=shift_values(gate.care, shift))
