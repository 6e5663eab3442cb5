# ---------------------------------------------------------------------------
# bench.py  One top-level test: media, host script and expected records
# ---------------------------------------------------------------------------

import numpy as np

import calibrate
import channel
import checker
import script as scr

CUSTOM_TARGET = (96, 32, -96, -32)
DRAIN_CYCLES = 900
RECORD_TIMEOUT = 40000


def nco_step(rate_gbps):
    return int(round(channel.SAMPLE_RATE_GSPS / rate_gbps * (1 << 28)))


class Bench:
    """Media, model and script of one test, kept in step.

    The host script is written in the order the testbench runs it. The
    model follows the committed setup the way the instance must: a setup
    takes effect at the first gate of a command pushed with commit_setup.
    """

    def __init__(self, rate=3.0, pw50=2.5, target="epr4", amplitude=100.0, noise_rms=0.4,
                 freq_offset=0.0, seed=1, first_gate=400, user=None, setup=None,
                 jitter_rms=0.0, asymmetry=0.0, dc_offset=0.0):
        self.setup = setup or checker.Setup(custom_target=CUSTOM_TARGET)
        self.config = channel.ChannelConfig(rate_gbps=rate, pw50=pw50, amplitude=amplitude,
                                            noise_rms=noise_rms, freq_offset=freq_offset,
                                            seed=seed, jitter_rms=jitter_rms,
                                            asymmetry=asymmetry, dc_offset=dc_offset)
        self.target = target
        self.user = user
        self.track = channel.Track(self.config, first_gate_cycle=first_gate, user=user)
        self.script = scr.Script()
        self.notes = {}
        self.pending_commit = False
        self.stimulus_override = None
        self._calibration = {}

    # -----------------------------------------------------------------------
    # Channel set-up
    # -----------------------------------------------------------------------
    def calibration(self, target):
        if target not in self._calibration:
            levels = checker.target_levels(target, self.setup)
            self._calibration[target] = calibrate.calibrate(self.config, levels)
        return self._calibration[target]

    def delay(self, target):
        return self.calibration(target).delay

    def instant(self, target):
        return calibrate.sampling_instant(checker.target_levels(target, self.setup))

    def sample_times(self, info):
        """T-instants of a gate's bits, in ADC sample periods."""
        return (self.track.bit_times() + self.instant(info.target) * self.config.bit_period)

    def channel_registers(self, target=None, preamble=256):
        """Setup registers that suit the channel and the target."""
        target = target or self.target
        cal = self.calibration(target)
        period_cycles = self.config.nominal_period / channel.LANES
        values = {
            "TR_STEP": nco_step(self.config.rate_gbps),
            "FE_GAIN": cal.fe_gain,
            "FE_AGC": 0x0801 | (min(cal.agc_target, 1023) << 16),
            "FE_AGC_LEN": max(8, int(0.8 * preamble * period_cycles)),
        }
        for i, tap in enumerate(cal.taps):
            values[f"EQ_TAP{i}"] = tap & 0x3FF
        for i, tap in enumerate(self.setup.custom_target):
            values[f"TARGET_TAP{i}"] = tap & 0x3FF
        return values

    def checker_registers(self):
        s = self.setup
        return {
            "SYNC_MARK": s.sync_mark,
            "SYNC_CTRL": s.sync_tolerance,
            "SYNC_WINDOW": s.sync_start | (s.sync_length << 16),
            "CHK_VERIFY": s.verify_len,
            "CHK_SLIP": s.slip_window | (s.slip_threshold << 16),
            "CHK_LIMITS": s.sync_fail | (s.lock_fail << 8) | (s.no_progress << 16),
            "CHK_LOCK_BITS": s.lock_fail_bits,
            "EVENT_GAP": s.event_gap,
            "USER_LEN": s.user_len,
            "TARGET_GAIN": s.target_gain,
        }

    def start(self, slots=64, target=None, extra=None):
        """Ring window and setup, to be committed by the next measure pushed.

        Setup writes reach only the shadow copy, so the first measure carries
        commit_setup and SETUP_COMMIT is set for it.
        """
        self.script.record_ring(slots)
        values = self.channel_registers(target)
        values.update(self.checker_registers())
        values.update(extra or {})
        self.script.setup(values)
        if self.user is not None:
            self.load_user_pattern(self.user)
        self.script.wr("CONTROL", 1)
        self.pending_commit = True

    def load_user_pattern(self, bits):
        bits = np.asarray(bits, dtype=np.uint8)
        for w in range((len(bits) + 31) // 32):
            word = 0
            for b in range(32):
                if 32 * w + b < len(bits) and bits[32 * w + b]:
                    word |= 1 << b
            self.script.wr(scr.REG["USER_PATTERN"] + 4 * w, word)

    # -----------------------------------------------------------------------
    # Media
    # -----------------------------------------------------------------------
    def gate(self, pattern, samples=4300, target=None, **kwargs):
        target = target or self.target
        info = self.track.gate(pattern, samples=samples, instant=self.instant(target), **kwargs)
        info.target = target
        return info

    def detected(self, info):
        """Detected bits of a gate, with the decision delay of the gate's target."""
        return self.track.detected(info, self.delay(info.target))

    # -----------------------------------------------------------------------
    # Model of a measure over given gates
    # -----------------------------------------------------------------------
    def measure_model(self, pattern, target, bits, gates, setup=None, user=None):
        model = checker.Measure(setup or self.setup, pattern, target, bits,
                                user=self.user if user is None else user)
        for info in gates:
            if model.status is not None:
                break
            model.gate(self.detected(info))
        return model

    def checked_per_gate(self, pattern, target, gates, setup=None):
        counts = []
        for info in gates:
            model = checker.Measure(setup or self.setup, pattern, target, 0, user=self.user)
            model.gate(self.detected(info))
            counts.append(model.counter("CHECKED"))
        return counts

    def push_measure(self, pattern, target, bits, cookie, adapt=True, commit=None,
                     wait_index=False, resp=scr.OKAY, mode="ml"):
        if commit is None:
            commit = self.pending_commit
        if resp == scr.OKAY:
            self.pending_commit = False
        words = scr.descriptor("measure", scr.measure_words(pattern, target, bits, adapt, mode),
                               commit=commit, wait_index=wait_index, cookie=cookie)
        self.script.push(words, resp)

    def push_abort(self, cookie):
        self.script.push(scr.descriptor("abort", cookie=cookie))

    def expect_measure(self, model, cookie, status=None, ranges=None, number=None, mode="ml",
                       taps_word=0, taps_mask=scr.WORD_MASK):
        number = self.script.next_record() if number is None else number
        status = status or model.status or "ABORTED"
        flags = 1 if any(model.saturated) else 0
        if any(s is None for g in model.gates for s in g.slips):
            flags |= 4
        self.script.expect_head(number, "measure", status, cookie, flags)
        self.script.expect_counters(number, model, ranges=ranges, mode=mode, taps_word=taps_word,
                                    taps_mask=taps_mask)
        for name in ("BITS", "CHECKED", "ERRORS", "SLIPS", "SLIP_NET", "LOCK_LOSS", "GATES"):
            self.script.show(number, checker.COUNTER[name], model.counter(name))
        return number

    def expect_plain(self, opcode, status, cookie, cause=0):
        number = self.script.next_record()
        self.script.expect_head(number, opcode, status, cookie, flags=cause << 8)
        self.script.expect_zero_counters(number)
        return number

    # -----------------------------------------------------------------------
    # Output
    # -----------------------------------------------------------------------
    def write(self, build_dir):
        stimulus = self.stimulus_override
        if stimulus is None:
            stimulus, _ = channel.build_stimulus(self.track)
        self.stimulus = stimulus
        self.notes["cycles"] = len(stimulus.gate)
        self.notes["gates"] = len(self.track.gates)
        scr.write_case(build_dir, self.script, stimulus, self.notes)
        return stimulus

