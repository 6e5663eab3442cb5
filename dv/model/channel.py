# ---------------------------------------------------------------------------
# channel.py  Readback synthesis for a written track
# ---------------------------------------------------------------------------

from dataclasses import dataclass

import numpy as np
from scipy import signal

import prbs

SAMPLE_RATE_GSPS = 3.84
LANES = 8
SAMPLE_MIN = -128
SAMPLE_MAX = 127
SYNC_MARK = 0x1ACF_FC1D
SYNC_BITS = 32
RATE_MIN_GBPS = 1.92
RATE_MAX_GBPS = 3.6
FREQ_OFFSET_MAX = 0.002


@dataclass
class ChannelConfig:
    rate_gbps: float = 3.0
    pw50: float = 2.0
    amplitude: float = 48.0
    noise_rms: float = 0.0
    jitter_rms: float = 0.0
    asymmetry: float = 0.0
    dc_offset: float = 0.0
    freq_offset: float = 0.0
    start_phase: float = 0.37
    noise_band: float = 0.0
    pulse_reach: float = 0.0
    signal_band: float = 0.0
    seed: int = 1

    @property
    def nominal_period(self):
        return SAMPLE_RATE_GSPS / self.rate_gbps

    @property
    def bit_period(self):
        return self.nominal_period / (1.0 + self.freq_offset)


@dataclass
class GateInfo:
    pattern: str
    rise_cycle: int
    fall_cycle: int
    preamble_bit: int
    sync_bit: int
    data_bit: int
    data_end_bit: int
    first_sample_bit: int
    last_sample_bit: int
    instant: float
    noise_rms: object = None
    target: object = None
    dc_level: object = None


def sync_mark_bits(mark=SYNC_MARK):
    return np.array([(mark >> (SYNC_BITS - 1 - i)) & 1 for i in range(SYNC_BITS)],
                    dtype=np.uint8)


def preamble_bits(count):
    return np.array([1, 1, 0, 0] * ((count + 3) // 4), dtype=np.uint8)[:count]


def apply_edits(expected, edits, rng):
    """Written data from the expected pattern and a list of edits.

    Edits are applied to the written stream in order and their positions
    refer to the expected stream. Supported edits:
      ('flip', position, length)         every bit inverted
      ('burst', position, length)        random bits
      ('insert', position, length)       random bits inserted before position
      ('delete', position, length)       bits removed
      ('erase', position, length, level) constant level, no transitions
    """
    written = expected.copy()
    for edit in sorted(edits, key=lambda e: -e[1]):
        kind, position, length = edit[0], edit[1], edit[2]
        if kind == "flip":
            written[position:position + length] ^= 1
        elif kind == "burst":
            written[position:position + length] = rng.integers(0, 2, length)
        elif kind == "erase":
            written[position:position + length] = edit[3] if len(edit) > 3 else 0
        elif kind == "insert":
            extra = rng.integers(0, 2, length).astype(np.uint8)
            written = np.concatenate([written[:position], extra, written[position:]])
        elif kind == "delete":
            written = np.concatenate([written[:position], written[position + length:]])
        else:
            raise ValueError(f"unknown edit {kind}")
    return written


class Track:
    """Written sectors on the media, with read-gate timing.

    Bit j of the track is centred at start_phase + j * bit_period plus the
    phase of its sector, in ADC sample periods, and the transition into bit j
    sits half a bit earlier. Each sector is written with a phase of its own,
    as a disk writes sectors separately, and the space between sectors is DC
    erased.

    A gate's T-instants sit `instant` bits after the bit centres: 0 for a
    target sampled at the cell centres (PR4), -0.5 for one sampled on the
    leading transitions (EPR4). A gate ends half a T after its last
    T-instant, so its T-sample count does not hang on the exact phase.
    """

    def __init__(self, config, first_gate_cycle=200, user=None):
        self.config = config
        self.rng = np.random.default_rng(config.seed)
        self.user = user
        self.chunks = []
        self.phases = []
        self.length = 0
        self.gates = []
        self.index_cycles = []
        self.next_rise = first_gate_cycle

    def _append(self, bits, phase):
        bits = np.asarray(bits, dtype=np.uint8)
        self.chunks.append(bits)
        self.phases.append(np.full(len(bits), phase))
        self.length += len(bits)

    def bit_times(self):
        phase = np.concatenate(self.phases) if self.phases else np.zeros(0)
        return self.config.start_phase + np.arange(self.length) * self.config.bit_period + phase

    def index_pulse(self, cycle, length=1):
        self.index_cycles.extend(range(cycle, cycle + length))

    def gate(self, pattern="prbs7", samples=None, cycles=None, preamble=256, lead=16,
             edits=(), gap_cycles=64, rise_cycle=None, tail_bits=16, sync=True,
             start=0, data_level=None, noise_rms=None, instant=0.0, dc_level=None,
             preamble_level=None, ends_in_preamble=False, end_slack=0.5):
        """Write one sector and open the read gate over it.

        The gate rises `lead` bits into the preamble, so `preamble` bits of
        preamble lie inside the gate, and lasts about `samples` T-samples or
        `cycles` cycles. Data are pattern positions `start` onward with
        `edits` applied as `apply_edits` describes. With sync False the mark
        is replaced by more preamble, and an integer writes that mark. With
        data_level set the data area is erased to that level, and with
        preamble_level set the preamble. With ends_in_preamble set the gate
        may close before the mark. The last T-instant sits end_slack T before
        the gate end. noise_rms overrides the channel noise around this gate.
        """
        config = self.config
        period_samples = config.bit_period
        rise = self.next_rise if rise_cycle is None else rise_cycle
        if cycles is None:
            cycles = int(round(samples * period_samples / LANES))
        fall = rise + cycles

        # Sector phase puts the last T-instant half a T before the gate end
        offset = instant * period_samples
        end_time = fall * LANES - end_slack * period_samples - config.start_phase - offset
        last_bit = int(np.floor(end_time / period_samples))
        phase = end_time - last_bit * period_samples
        first_time = rise * LANES - config.start_phase - phase - offset
        first_bit = int(np.ceil(first_time / period_samples))
        preamble_bit = first_bit - lead
        if preamble_bit <= self.length:
            raise ValueError("gate overlaps the previous sector")
        self._append(np.zeros(preamble_bit - self.length, dtype=np.uint8), phase)

        if preamble_level is None:
            self._append(preamble_bits(preamble + lead), phase)
        else:
            self._append(np.full(preamble + lead, preamble_level, dtype=np.uint8), phase)
        sync_bit = self.length
        if sync is True:
            self._append(sync_mark_bits(), phase)
        elif sync is not False:
            self._append(sync_mark_bits(sync), phase)
        else:
            self._append(preamble_bits(preamble + lead + SYNC_BITS)[preamble + lead:], phase)
        data_bit = self.length
        data_bits = last_bit - data_bit + 1
        if data_bits <= 0:
            if not ends_in_preamble:
                raise ValueError("gate too short for its preamble")
            data_bits = 0

        expected = prbs.pattern_bits(pattern, data_bits + tail_bits + 64, start, self.user)
        written = apply_edits(expected, list(edits), self.rng)
        written = written[:data_bits + tail_bits]
        if data_level is not None:
            written[:] = data_level
        self._append(written, phase)

        info = GateInfo(pattern=pattern, rise_cycle=rise, fall_cycle=fall,
                        preamble_bit=preamble_bit, sync_bit=sync_bit, data_bit=data_bit,
                        data_end_bit=data_bit + data_bits, first_sample_bit=first_bit,
                        last_sample_bit=last_bit, instant=instant, noise_rms=noise_rms,
                        dc_level=dc_level)
        self.gates.append(info)
        self.next_rise = fall + gap_cycles
        return info

    def detected(self, info, delay=0):
        """Bits a detector without errors decides from a gate's T-samples.

        Detected bit k is the written bit of T-sample k - delay, where delay
        is the equalizer's decision delay in T-samples.
        """
        bits = self.bits()
        return bits[info.first_sample_bit - delay:info.last_sample_bit + 1 - delay]

    def bits(self):
        if not self.chunks:
            return np.zeros(0, dtype=np.uint8)
        return np.concatenate(self.chunks)

    def total_cycles(self, drain_cycles=1500):
        last = self.gates[-1].fall_cycle if self.gates else 0
        end_time = self.bit_times()[-1] / LANES if self.length else 0
        return int(max(last + drain_cycles, end_time + 16))


def lorentzian(t, pw50_samples):
    return 1.0 / (1.0 + (2.0 * t / pw50_samples) ** 2)


def pulse(t, pw50_samples, reach=0.0):
    """Transition pulse: the Lorentzian, or with reach set, one that ends.

    With reach r the Lorentzian is tapered by a raised cosine over its outer
    half and is exactly zero from r * PW50 on, so a stretch of media without
    transitions reads back as exactly zero once the last pulse has passed.
    """
    shape = lorentzian(t, pw50_samples)
    if reach <= 0:
        return shape
    edge = reach * pw50_samples
    u = np.clip((np.abs(t) - 0.5 * edge) / (0.5 * edge), 0.0, 1.0)
    return shape * 0.5 * (1.0 + np.cos(np.pi * u))


FILTER_HALF = 16
FILTER_STEP = 1.0 / 32


def filtered_pulse(pw50_samples, band, reach):
    """Transition pulse after a zero-phase low-pass of `band` cycles per sample.

    The Lorentzian is convolved on a grid of 1/32 sample with a
    Kaiser-windowed sinc of 16 samples each side, and read back by linear
    interpolation.
    """
    edge = reach + FILTER_HALF
    grid = np.arange(-edge, edge + FILTER_STEP / 2, FILTER_STEP)
    t = np.arange(-FILTER_HALF, FILTER_HALF + FILTER_STEP / 2, FILTER_STEP)
    kernel = 2.0 * band * np.sinc(2.0 * band * t) * np.kaiser(len(t), 8.0) * FILTER_STEP
    shape = np.convolve(lorentzian(grid, pw50_samples), kernel, mode="same")
    return lambda x: np.interp(x, grid, shape, left=0.0, right=0.0)


def readback(config, bits, bit_times, total_samples, rng=None):
    """Analog readback at the ADC instants, before noise and quantization."""
    if rng is None:
        rng = np.random.default_rng(config.seed + 7919)
    period_samples = config.bit_period
    nrz = 2.0 * bits.astype(np.float64) - 1.0
    step = np.zeros_like(nrz)
    step[1:] = (nrz[1:] - nrz[:-1]) / 2.0
    where = np.nonzero(step)[0]
    amplitude = step[where] * config.amplitude
    times = bit_times[where] - 0.5 * period_samples
    if config.jitter_rms > 0:
        times = times + rng.normal(0.0, config.jitter_rms * period_samples, len(times))

    pw50_samples = config.pw50 * config.nominal_period
    reach = int(np.ceil(14 * pw50_samples)) + 2
    if config.pulse_reach > 0:
        reach = int(np.ceil(config.pulse_reach * pw50_samples)) + 2
    shape = lambda t: pulse(t, pw50_samples, config.pulse_reach)
    if config.signal_band > 0:
        shape = filtered_pulse(pw50_samples, config.signal_band, reach)
        reach += FILTER_HALF
    out = np.zeros(total_samples + 2 * reach + 2)
    base = np.floor(times).astype(np.int64)
    for offset in range(-reach, reach + 1):
        index = base + offset
        weight = amplitude * shape(index - times)
        keep = (index >= 0) & (index < total_samples)
        out[:total_samples] += np.bincount(index[keep], weights=weight[keep],
                                           minlength=total_samples)[:total_samples]
    return out[:total_samples]


def unit_noise(config, count):
    """Unit-rms Gaussian noise, white or low-passed to noise_band cycles per sample.

    Band-limited noise passes any good interpolator unchanged, so an SNR
    measured after interpolation does not hang on the interpolator's design.
    """
    rng = np.random.default_rng(config.seed + 104729)
    noise = rng.normal(0.0, 1.0, count + 256)
    if config.noise_band > 0:
        taps = signal.firwin(129, 2.0 * config.noise_band, window=("kaiser", 8.0))
        noise = signal.lfilter(taps, 1.0, noise) / np.sqrt(np.sum(taps ** 2))
    return noise[256:]


def distort(config, clean, unit=None, noise_rms=None, dc_offset=None):
    """Asymmetry, offset, noise, then 8-bit rounding with clipping."""
    if unit is None:
        unit = unit_noise(config, len(clean))
    if noise_rms is None:
        noise_rms = config.noise_rms
    if dc_offset is None:
        dc_offset = config.dc_offset
    wave = clean + config.asymmetry * clean ** 2 / config.amplitude
    wave = wave + dc_offset + noise_rms * unit
    return np.clip(np.rint(wave), SAMPLE_MIN, SAMPLE_MAX).astype(np.int16)


@dataclass
class Stimulus:
    samples: np.ndarray
    gate: np.ndarray
    index: np.ndarray
    valid: np.ndarray


def build_stimulus(track, drain_cycles=1500, noise_seed=None):
    config = track.config
    cycles = track.total_cycles(drain_cycles)
    clean = readback(config, track.bits(), track.bit_times(), cycles * LANES)
    noise = np.full(len(clean), float(config.noise_rms))
    offset = np.full(len(clean), float(config.dc_offset))
    for info in track.gates:
        low = max(0, (info.rise_cycle - 32) * LANES)
        if info.noise_rms is not None:
            noise[low:(info.fall_cycle + 32) * LANES] = info.noise_rms
        if info.dc_level is not None:
            offset[low:(info.fall_cycle + 32) * LANES] = info.dc_level
    samples = distort(config, clean, noise_rms=noise, dc_offset=offset)
    gate = np.zeros(cycles, dtype=np.uint8)
    for info in track.gates:
        gate[info.rise_cycle:info.fall_cycle] = 1
    index = np.zeros(cycles, dtype=np.uint8)
    for cycle in track.index_cycles:
        index[cycle] = 1
    valid = np.ones(cycles, dtype=np.uint8)
    return Stimulus(samples=samples, gate=gate, index=index, valid=valid), clean


def write_cycle_file(path, stimulus):
    """One line per cycle: flag nibble then lanes 7 down to 0 in hex.

    Flags are bit 0 sample valid, bit 1 read gate, bit 2 index.
    """
    lanes = stimulus.samples.reshape(-1, LANES).astype(np.int64) & 0xFF
    words = np.zeros(len(lanes), dtype=np.uint64)
    for lane in range(LANES):
        words |= lanes[:, lane].astype(np.uint64) << np.uint64(8 * lane)
    flags = (stimulus.valid | (stimulus.gate << 1) | (stimulus.index << 2)).astype(np.uint64)
    with open(path, "w") as handle:
        handle.write("\n".join(f"{f:x}{w:016x}" for f, w in zip(flags, words)))
        handle.write("\n")
