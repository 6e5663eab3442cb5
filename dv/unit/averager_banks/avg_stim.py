# ---------------------------------------------------------------------------
# avg_stim.py  Block streams and bench files for the averager tests
# ---------------------------------------------------------------------------
"""Builds cycle-by-cycle averager input together with the model's answer.

A case arms the unit in its cycle 0. Every later cycle may hold one block of
the alignment line and the matching checker block. The pass tag of a block is
the unit's o_quarter from QUARTER_DELAY cycles before, which the testbench
applies itself, and the model works it out in the same way while it builds
the stream.
"""

import math
import os

import avg_model as model

LANES = 8
TS_MIN = -512
TS_MAX = 511
FIRST_BLOCK = 300
CASE_WORDS = 32
NCO_STEP_3G6 = 0x11111111
USER_WORDS = 128

# Case flags
CHECK_RESULT = 1
CHECK_REGION = 2
EXPECT_DONE = 4
ABORT_AFTER_OPEN = 8
RESET_END = 16
NO_GAP = 32

PERIOD = {0: 127, 1: 511, 2: 2047}


def lorentz(t, pw50):
    return 1.0 / (1.0 + (2.0 * t / pw50) ** 2)


class Case:
    def __init__(self, rng, name, pattern=0, periods=2, phases=1, user_len=0, user_words=None,
                 delay=40, ready=100, sync_fail=0, no_progress=0, pw50=2.5, skew=0.0,
                 amplitude=120.0, noise=2.0, offset=0x100, length=0, dc=0.0,
                 step=NCO_STEP_3G6):
        self.rng = rng
        self.name = name
        self.pattern = pattern
        self.periods = periods
        self.phases = phases
        self.user_words = user_words or [0] * USER_WORDS
        self.user_len = user_len
        self.period = PERIOD.get(pattern, user_len)
        self.bits = model.pattern_bits(pattern, self.user_words, user_len)
        self.nrz = [1 if b else -1 for b in self.bits]
        self.delay = delay
        self.ready = ready
        self.sync_fail = sync_fail
        self.no_progress = no_progress
        self.pw50 = pw50
        self.skew = skew
        self.amplitude = amplitude
        self.noise = noise
        self.dc = dc
        self.offset = offset
        self.length = length
        self.step = step
        self.entries = []
        self.tag = 0
        self.acc = model.Accumulator(self.period, periods, phases, sync_fail, no_progress)
        self.quarter_changes = []
        self.abort_at = None
        self.flags = CHECK_RESULT | CHECK_REGION | EXPECT_DONE
        self.blocks_seen = 0
        self.entry(arm=1)
        self.idle(FIRST_BLOCK - 1)

    # -----------------------------------------------------------------------
    # Cycles
    # -----------------------------------------------------------------------
    def entry(self, **fields):
        word = {"rst_n": 1, "arm": 0, "abort": 0, "average": 0, "cmd_first": 0, "valid": 0,
                "first": 0, "last": 0, "tag": 0, "count": 0, "data": 0, "found": 0, "miss": 0,
                "offs": [0] * LANES}
        word.update(fields)
        self.entries.append(word)

    def idle(self, count):
        for _ in range(count):
            self.entry()

    def quarter_seen(self, cycle):
        """o_quarter in the given cycle, as the model expects it."""
        quarter = 0
        for index, when in enumerate(self.acc.pass_ends):
            if when + model.QUARTER_LATENCY <= cycle and index + 1 < self.phases:
                quarter = model.quarter_of(index + 1, self.phases)
        return quarter

    # -----------------------------------------------------------------------
    # Samples
    # -----------------------------------------------------------------------
    def sample(self, position, quarter):
        p = position % self.period
        total = 0.0
        for i in range(-16, 17):
            step = (self.nrz[(p - i) % self.period] - self.nrz[(p - i - 1) % self.period]) / 2.0
            if step:
                total += step * lorentz(i + quarter / 4.0 + self.skew, self.pw50)
        value = round(self.dc + self.amplitude * total + self.rng.gauss(0.0, self.noise))
        return max(TS_MIN, min(TS_MAX, value))

    # -----------------------------------------------------------------------
    # Gates
    # -----------------------------------------------------------------------
    def gate(self, nbits, sync_at=40, average=1, cmd_first=0, density=0.94, gap=30,
             stop_after=None):
        """One gate. sync_at is the first data bit index, None for a miss.
        stop_after cuts the case after that many blocks (abort or reset)."""
        nfull = nbits // LANES
        counts = [LANES] * nfull + [nbits % LANES]
        phase = self.rng.randrange(16)
        sent = 0
        index = 0
        while sent < len(counts):
            cycle = len(self.entries)
            if density >= 0.94:
                valid = (cycle + phase) % 16 != 0
            else:
                valid = self.rng.random() < density
            if not valid:
                self.entry()
                continue
            if stop_after is not None and sent >= stop_after:
                return False
            count = counts[sent]
            base = sent * LANES
            data = 0
            found = 0
            miss = 0
            if sync_at is not None:
                for lane in range(count):
                    if base + lane >= sync_at:
                        data |= 1 << lane
                if base <= sync_at < base + LANES or (sent == len(counts) - 1 and sync_at >= base):
                    found = 1
            elif sent == len(counts) - 1:
                miss = 1
            quarter = self.quarter_seen(cycle - self.delay)
            offs = [self.rng.randint(TS_MIN, TS_MAX) for _ in range(LANES)]
            for lane in range(count):
                if data >> lane & 1:
                    offs[lane] = self.sample(base + lane - sync_at, quarter)
            for lane in range(count, LANES):
                offs[lane] = 0
            blk = {"first": sent == 0, "last": sent == len(counts) - 1, "count": count,
                   "data": [lane for lane in range(LANES) if data >> lane & 1], "found": found,
                   "average": average, "cmd_first": cmd_first, "pass": quarter, "offs": offs}
            if self.abort_at is None or self.abort_at < 0:
                self.acc.block(cycle, blk)
            self.entry(average=average, cmd_first=cmd_first, valid=1, first=int(sent == 0),
                       last=int(sent == len(counts) - 1), tag=self.tag, count=count, data=data,
                       found=found, miss=miss, offs=offs)
            sent += 1
            index += 1
        self.tag ^= 1
        self.idle(gap)
        return True

    def gates_until_done(self, nbits=4096, limit=400, **kwargs):
        first = True
        for _ in range(limit):
            if self.acc.done or self.acc.status is not None:
                return
            self.gate(nbits, cmd_first=int(first), **kwargs)
            first = False
        raise RuntimeError("case %s did not finish" % self.name)

    def abort(self):
        self.abort_at = len(self.entries)
        self.entry(abort=1)
        self.flags = EXPECT_DONE

    def abort_after_passes(self, cycles):
        """Abort that many cycles after the block that ended the last pass."""
        end = self.acc.pass_ends[-1]
        while len(self.entries) < end + cycles:
            self.entry()
        self.abort_at = len(self.entries)
        self.entry(abort=1)
        self.flags = EXPECT_DONE

    def abort_in_output(self, after_open=0, after_close=0):
        self.abort_open = after_open
        self.abort_close = after_close
        self.abort_at = -1
        self.flags = EXPECT_DONE

    def reset(self, cycles=3):
        for _ in range(cycles):
            self.entry(rst_n=0)
        self.abort_at = -1
        self.flags = RESET_END

    # -----------------------------------------------------------------------
    # Expected answer
    # -----------------------------------------------------------------------
    def expected(self):
        status = model.ST_DONE
        results = [0] * 5
        words = []
        if self.flags & RESET_END:
            status = model.ST_ABORTED
        elif self.abort_at is not None:
            status = model.ST_ABORTED
        elif self.acc.status is not None:
            status = self.acc.status
            results[4] = self.acc.gates
        elif self.acc.done:
            h = model.correlate(self.acc.acc, self.bits, self.phases, self.step)
            peak, tp, pw50, no_peak = model.peak_pw50(h, self.phases)
            problems = model.check_against_float(h, self.phases, (peak, tp, pw50, no_peak))
            if problems:
                raise RuntimeError("case %s: model outside the bound: %s" % (self.name, problems))
            results = [peak, tp, pw50, self.periods, self.acc.gates]
            words = model.region_words(self.acc.acc, h, self.phases, self.period)
            self.h = h
            self.no_peak = no_peak
            self.reference = model.float_peak_pw50(h, self.phases)
        else:
            raise RuntimeError("case %s has no end" % self.name)
        return status, results, words

    def desc(self):
        word1 = self.pattern
        word2 = (self.periods & 0xFFFF) | (self.phases << 16)
        length = self.length or model.region_bytes(self.phases, self.period)
        return word1, word2, self.offset, length


# ---------------------------------------------------------------------------
# Bench files
# ---------------------------------------------------------------------------
def pack_entry(word):
    value = word["rst_n"] | word["arm"] << 1 | word["abort"] << 2 | word["average"] << 3
    value |= word["cmd_first"] << 4 | word["valid"] << 5 | word["first"] << 6 | word["last"] << 7
    value |= word["tag"] << 8 | word["count"] << 9 | word["data"] << 13 | word["found"] << 21
    value |= word["miss"] << 22
    for lane in range(LANES):
        value |= (word["offs"][lane] & 0x3FF) << (23 + 10 * lane)
    return value


def write(out_dir, cases, max_wait=60000):
    stim = []
    beats = []
    config = []
    users = []
    lines = []
    for case in cases:
        status, results, words = case.expected()
        word1, word2, offset, length = case.desc()
        flags = case.flags
        if case.abort_at is None and case.acc.status is not None:
            flags = CHECK_RESULT | EXPECT_DONE
        flags |= getattr(case, "extra_flags", 0)
        cfg = [0] * CASE_WORDS
        cfg[0] = len(case.entries)
        cfg[1] = len(stim)
        cfg[2] = word1
        cfg[3] = word2
        cfg[4] = offset
        cfg[5] = length
        cfg[6] = case.user_len
        cfg[7] = case.sync_fail | case.no_progress << 8
        cfg[8] = case.delay
        cfg[9] = case.ready
        cfg[10] = getattr(case, "abort_open", 0)
        cfg[22] = getattr(case, "abort_close", 0)
        cfg[23] = 8 if getattr(case, "no_peak", 0) else 0
        cfg[24] = case.step
        cfg[11] = status
        for i in range(5):
            cfg[12 + i] = results[i] & 0xFFFFFFFF
        cfg[17] = len(words) // 4
        cfg[18] = len(beats)
        cfg[19] = flags
        cfg[20] = max_wait
        cfg[21] = len(users) // USER_WORDS
        config.extend(cfg)
        users.extend(case.user_words)
        for i in range(0, len(words), 4):
            beat = 0
            for k in range(4):
                beat |= words[i + k] << (32 * k)
            beats.append(beat)
        stim.extend(pack_entry(word) for word in case.entries)
        ref = getattr(case, "reference", None)
        if ref:
            width = "free" if ref[2] is None else "%.6f" % ref[2]
            lines.append("%-28s float H %.3f tp %.6f pw50 %s" % ("", ref[0], ref[1], width))
        lines.append("%-28s P %4d periods %5d phases %d cycles %6d status %d H %d tp %.5f "
                     "pw50 %.5f gates %d new tags mid-period %d"
                     % (case.name, case.period, case.periods, case.phases, len(case.entries),
                        status, model.to_s32(results[0]), model.to_s32(results[1]) / 65536.0,
                        model.to_s32(results[2]) / 65536.0, results[4],
                        case.acc.tags_mid_period))
    with open(os.path.join(out_dir, "stim.hex"), "w") as f:
        f.writelines("%026x\n" % v for v in stim)
    with open(os.path.join(out_dir, "beats.hex"), "w") as f:
        f.writelines("%032x\n" % v for v in (beats or [0]))
    with open(os.path.join(out_dir, "config.hex"), "w") as f:
        f.writelines("%08x\n" % v for v in config)
    with open(os.path.join(out_dir, "user.hex"), "w") as f:
        f.writelines("%08x\n" % v for v in users)
    with open(os.path.join(out_dir, "cases.hex"), "w") as f:
        f.write("%08x\n" % len(cases))
    with open(os.path.join(out_dir, "cases.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print("cycles %d, beats %d" % (len(stim), len(beats)))
