# ---------------------------------------------------------------------------
# cases.py  Top-level tests, a function or table row each
# ---------------------------------------------------------------------------

from dataclasses import replace

import numpy as np

import channel
import checker
import calibrate
import script as scr
from bench import CUSTOM_TARGET, Bench, DRAIN_CYCLES, RECORD_TIMEOUT

TESTS = {}
CHECKS = {}

# Bits of each field that a register keeps
FIELD_MASK = {
    "FE_DC": 0x00001F01, "FE_GAIN": 0x00000FFF, "FE_AGC": 0x03FF1F01,
    "FE_AGC_LEN": 0x0000FFFF, "FE_ASYM": 0x000003FF, "TR_STEP": 0xFFFFFFFF,
    "TR_GAIN": 0x1F1F1F1F, "TR_ACQ": 0x0001FFFF, "TR_FIT": 0x03FF0FFF,
    "TR_OFFSET": 0x0003FFFF, "TR_GEAR": 0x0000FFFF, "EQ_CTRL": 0x00011F0F,
    "TARGET_GAIN": 0x000003FF,
    "SYNC_MARK": 0xFFFFFFFF, "SYNC_CTRL": 0x0000001F, "SYNC_WINDOW": 0xFFFFFFFF,
    "CHK_VERIFY": 0x0000FFFF, "CHK_SLIP": 0xFFFFFFFF, "CHK_LIMITS": 0x00FFFFFF,
    "CHK_LOCK_BITS": 0xFFFFFFFF, "EVENT_GAP": 0x0000001F, "USER_LEN": 0x00001FFF,
    "DEFAULTS": 0x00000337, "NP_TAPS": 0x01FF01FF, "NP_CTRL": 0x00001F03,
}
for _i in range(10):
    FIELD_MASK[f"EQ_TAP{_i}"] = 0x3FF
for _i in range(4):
    FIELD_MASK[f"TARGET_TAP{_i}"] = 0x3FF

# Setup registers of the map and their reset values
RESET_VALUES = {name: value for name, value in scr.SETUP_RESET.items() if name in FIELD_MASK}
RESET_VALUES["DEFAULTS"] = 0x00000013

READ_ONLY = ("ID", "VERSION", "STATUS", "DET_LATENCY", "QUEUE_STATUS", "RING_WR")
UNMAPPED = (0x044, 0x0FC, 0x12C, 0x1A4, 0x1A8, 0x1AC, 0x1B0, 0x20C,
            0x24C, 0x258, 0x3D8, 0x3DC, 0x7FC)
STATUS_MASK = 0xDF


def test(function):
    TESTS[function.__name__] = function
    return function


def test_table(function, rows):
    """Registers a test a row, calling function with build_dir and the row's arguments."""
    for name, arguments in rows.items():
        def run(build_dir, arguments=arguments):
            return function(build_dir, *arguments)
        run.__name__ = name
        TESTS[name] = run


def check(name):
    """Post-run check of a test: function(gen_dir, run_dir) returns a list of errors."""
    def register(function):
        CHECKS[name] = function
        return function
    return register


def finish(bench, build_dir):
    bench.script.end()
    bench.write(build_dir)
    return bench.notes


# ---------------------------------------------------------------------------
# Registers
# ---------------------------------------------------------------------------

def expect_reset_registers(s, windows=True):
    """Reads of the setup registers, DMA windows, ring indexes and counters at their reset values."""
    for name, value in RESET_VALUES.items():
        s.rd(name, value)
    if windows:
        for offset in range(0, 0x50, 4):
            if offset % 16 != 12:
                s.rd(scr.REG["DMA_WINDOW0"] + offset, 0)
    s.rd("RING_WR", 0)
    s.rd("RING_RD", 0)
    for i in range(checker.COUNTERS):
        s.rdcnt(i, 0)
    s.rdcnt(scr.PRED_ERR, 0)

@test
def regs_reset(build_dir):
    """Reset values, field masks, read-only and unmapped addresses, IRQ."""
    bench = Bench()
    s = bench.script
    s.timeout(200000)
    s.comment("identity and reset values, first access right after reset")
    s.reset(4)
    s.rd("ID", 0x57475844)
    s.rd("VERSION", 0x00010001)
    s.rd("CONTROL", 0)
    s.rd("STATUS", 0, STATUS_MASK)
    s.rd("IRQ_STATUS", 0)
    s.rd("IRQ_ENABLE", 0)
    s.rd("CHANNEL_ID", 0)
    s.rd("DET_LATENCY", 256)
    s.rd("QUEUE_STATUS", 0x200)
    expect_reset_registers(s)

    s.comment("fields keep only their listed bits")
    rng = np.random.default_rng(3)
    for name, mask in FIELD_MASK.items():
        value = int(rng.integers(0, 1 << 32))
        s.wr(name, value)
        s.rd(name, value & mask)
        s.wr(name, 0xFFFFFFFF)
        s.rd(name, mask)
        s.wr(name, RESET_VALUES[name])
        s.rd(name, RESET_VALUES[name])
    s.wr("CHANNEL_ID", 0xFFFFFFFE)
    s.rd("CHANNEL_ID", 2)
    s.wr("CHANNEL_ID", 0)
    s.wr("IRQ_ENABLE", 0xFFFFFFFF)
    s.rd("IRQ_ENABLE", 0x3F)
    s.wr("IRQ_ENABLE", 0)
    s.wr("RING_RD", 0xFFFF1234)
    s.rd("RING_RD", 0x1234)
    s.wr("RING_RD", 0)
    window = scr.REG["DMA_WINDOW0"]
    s.wr(window + 0x10, 0xABCD_EF00)
    s.rd(window + 0x10, 0xABCD_EF00, 0xFFFF_FF00)
    s.wr(window + 0x14, 0xFFFF_FF5A)
    s.rd(window + 0x14, 0x5A)
    s.wr(window + 0x18, 0x0001_0000)
    s.rd(window + 0x18, 0x0001_0000, 0xFFFF_FF00)

    s.comment("read-only registers refuse writes and keep their value")
    for name in READ_ONLY:
        s.wr(name, 0x5A5A5A5A, scr.SLVERR)
    s.rd("ID", 0x57475844)
    s.rd("VERSION", 0x00010001)
    s.rd("DET_LATENCY", 256)
    s.rd("QUEUE_STATUS", 0x200)
    s.rd("RING_WR", 0)
    s.wr(scr.REG["COUNTER0"], 1, scr.SLVERR)
    s.rdcnt(0, 0)

    s.comment("unmapped addresses")
    for address in UNMAPPED:
        s.rd(address, 0, scr.WORD_MASK, scr.SLVERR)
        s.wr(address, 0xFFFFFFFF, scr.SLVERR)

    s.comment("user pattern reads zero, writes are accepted while idle")
    s.wr(scr.REG["USER_PATTERN"], 0x12345678)
    s.rd(scr.REG["USER_PATTERN"], 0)

    s.comment("DESC_ERROR and RECORD interrupts, W1C and the enable")
    s.record_ring(16)
    s.wr("IRQ_ENABLE", 0x4)
    s.push(scr.descriptor(0, cookie=0x0BAD))
    s.ring(1, RECORD_TIMEOUT)
    number = s.next_record()
    s.expect_head(number, 0, "DESC_ERROR", 0x0BAD, flags=1 << 8)
    s.expect_zero_counters(number)
    s.idle(4)
    s.rd("IRQ_STATUS", 0x5)
    s.irq(1)
    s.wr("IRQ_STATUS", 0x4)
    s.idle(2)
    s.irq(0)
    s.rd("IRQ_STATUS", 0x1)
    s.wr("IRQ_STATUS", 0x1)
    s.rd("IRQ_STATUS", 0x0)
    s.wr("RING_RD", 1)

    s.comment("SETUP_COMMIT refuses setup writes until a commit or a reset")
    s.wr("CONTROL", 0)
    s.rd("CONTROL", 0)
    s.wr("CONTROL", 1)
    s.rd("CONTROL", 1)
    s.rd("STATUS", 0x80, 0x80)
    s.wr("CHK_VERIFY", 77, scr.SLVERR)
    s.rd("CHK_VERIFY", 64)
    s.wr("CONTROL", 0)
    s.rd("CONTROL", 1)
    s.reset(3)
    s.rd("CONTROL", 0)
    s.wr("CHK_VERIFY", 77)
    s.rd("CHK_VERIFY", 77)
    s.rd(window + 0x40, 0)
    s.rd("IRQ_STATUS", 0)
    s.rd("RING_WR", 0)
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Measure
# ---------------------------------------------------------------------------
def single_measure(pattern="prbs7", target="epr4", adapt=True, rate=3.0, pw50=2.5,
                   gates=3, samples=4300, ready=100, end_fraction=0.5, freq_offset=0.0,
                   extra=None, **bench_args):
    """One measure over `gates` gates that ends DONE inside the last one."""
    bench = Bench(rate=rate, pw50=pw50, target=target, freq_offset=freq_offset, **bench_args)
    s = bench.script
    infos = [bench.gate(pattern, samples=samples) for _ in range(gates)]
    per_gate = bench.checked_per_gate(pattern, target, infos)
    bits = sum(per_gate[:-1]) + int(per_gate[-1] * end_fraction)
    model = bench.measure_model(pattern, target, bits, infos)

    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(ready)
    bench.start(extra=extra)
    bench.push_measure(pattern, target, bits, cookie=0x1234, adapt=adapt)
    s.play()
    s.ring(1, infos[-1].fall_cycle + RECORD_TIMEOUT)
    number = bench.expect_measure(model, 0x1234, "DONE")
    s.wait_play()
    s.rd("STATUS", 0, 0x1)
    for index in range(checker.COUNTERS):
        s.livecnt(number, index)
    s.livecnt(number, scr.PRED_ERR)
    bench.notes.update(bits=bits, checked_per_gate=per_gate, energy=model.counter("ENERGY"))
    return bench


@test
def measure_basic(build_dir):
    """EPR4 and PRBS7 over three gates, DONE in the third."""
    bench = single_measure()
    return finish(bench, build_dir)


def user_pattern(length=1000, seed=21):
    rng = np.random.default_rng(seed)
    return rng.integers(0, 2, length).astype(np.uint8)


def expect_abort(bench, cookie):
    number = bench.script.next_record()
    bench.script.expect_head(number, "abort", "DONE", cookie)
    bench.script.expect_zero_counters(number)
    return number


@test
def measure_patterns(build_dir):
    """Every PRBS and a user pattern, one measure each, eq alternately adapted and fixed."""
    user = user_pattern()
    setup = checker.Setup(custom_target=CUSTOM_TARGET, user_len=len(user))
    bench = Bench(rate=3.0, pw50=2.5, user=user, setup=setup)
    s = bench.script
    patterns = ("prbs7", "prbs9", "prbs11", "prbs15", "prbs23", "prbs31", "user")
    infos = [bench.gate(p, samples=4300, gap_cycles=1500) for p in patterns]
    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start()
    models = []
    for pattern, info in zip(patterns, infos):
        per_gate = bench.checked_per_gate(pattern, "epr4", [info])
        bits = per_gate[0] * 3 // 4
        models.append((pattern, bits, bench.measure_model(pattern, "epr4", bits, [info])))
    for k, (pattern, bits, model) in enumerate(models):
        if k == 0:
            bench.push_measure(pattern, "epr4", bits, cookie=0x100 + k, adapt=True)
            s.play()
        else:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES)
            bench.push_measure(pattern, "epr4", bits, cookie=0x100 + k, adapt=k % 2 == 0)
        s.ring(k + 1, RECORD_TIMEOUT)
        bench.expect_measure(model, 0x100 + k, "DONE")
        bench.notes[f"{pattern}_checked"] = model.counter("CHECKED")
    s.wait_play()
    return finish(bench, build_dir)


@test
def measure_targets(build_dir):
    """PR4, EPR4 and a custom target with fixed and adapted taps, committed per command."""
    bench = Bench(rate=2.7, pw50=2.5)
    s = bench.script
    plan = [("pr4", False), ("pr4", True), ("epr4", False), ("epr4", True),
            ("custom", False), ("custom", True)]
    infos = [bench.gate("prbs11", samples=4300, gap_cycles=2000, target=t) for t, _ in plan]
    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start(target=plan[0][0])
    s.play()
    for k, ((target, adapt), info) in enumerate(zip(plan, infos)):
        per_gate = bench.checked_per_gate("prbs11", target, [info])
        bits = per_gate[0] * 2 // 3
        model = bench.measure_model("prbs11", target, bits, [info])
        if k > 0:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES)
            s.setup(bench.channel_registers(target))
            s.wr("CONTROL", 1)
        bench.push_measure("prbs11", target, bits, cookie=0x200 + k, adapt=adapt, commit=True)
        s.ring(k + 1, infos[k].fall_cycle + RECORD_TIMEOUT)
        bench.expect_measure(model, 0x200 + k, "DONE")
        s.rd("CONTROL", 0)
        bench.notes[f"{target}_{'adapt' if adapt else 'fixed'}_energy"] = model.counter("ENERGY")
    s.wait_play()
    return finish(bench, build_dir)


@test
def measure_back_to_back(build_dir):
    """Measures with other targets and patterns on gates 64 cycles apart."""
    bench = Bench(rate=3.0, pw50=2.5)
    s = bench.script
    gates = [bench.gate("prbs9", samples=4300, target="epr4"),
             bench.gate("prbs9", samples=4300, target="epr4"),
             bench.gate("prbs9", samples=4300, target="epr4"),
             bench.gate("prbs15", samples=4300, target="pr4"),
             bench.gate("prbs15", samples=4300, target="pr4"),
             bench.gate("prbs7", samples=4300, target="pr4")]
    first = bench.checked_per_gate("prbs9", "epr4", gates[:2])
    bits_a = sum(first)
    model_a = bench.measure_model("prbs9", "epr4", bits_a, gates[:2])
    second = bench.checked_per_gate("prbs15", "pr4", gates[3:5])
    bits_b = second[0] + second[1] // 2
    model_b = bench.measure_model("prbs15", "pr4", bits_b, gates[3:5])

    s.timeout(gates[-1].fall_cycle + 100000)
    bench.start(target="epr4")
    bench.push_measure("prbs9", "epr4", bits_a, cookie=0xA, adapt=True)
    s.play()
    s.wait_line(gates[0].rise_cycle + 16)
    s.setup(bench.channel_registers("pr4"))
    s.wr("CONTROL", 1)
    bench.push_measure("prbs15", "pr4", bits_b, cookie=0xB, adapt=True, commit=True)
    s.ring(2, gates[-1].fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model_a, 0xA, "DONE")
    bench.expect_measure(model_b, 0xB, "DONE")
    s.rd("CONTROL", 0)
    s.wait_play()
    bench.notes.update(bits_a=bits_a, bits_b=bits_b)
    return finish(bench, build_dir)


def unbounded_measure(build_dir, rate, freq_offset, samples, pw50=2.5, ready=60, gap=64,
                      pattern="prbs15"):
    """A measure with bits zero over the given gates, ended by an abort."""
    bench = Bench(rate=rate, pw50=pw50, freq_offset=freq_offset)
    s = bench.script
    infos = [bench.gate(pattern, samples=n, gap_cycles=gap) for n in samples]
    model = bench.measure_model(pattern, "epr4", 0, infos)
    s.timeout(infos[-1].fall_cycle + 100000)
    s.axi_ready(ready)
    bench.start()
    bench.push_measure(pattern, "epr4", 0, cookie=0x77, adapt=True)
    s.play()
    s.wait_line(infos[-1].fall_cycle + DRAIN_CYCLES)
    s.rd("STATUS", 1, 1)
    bench.push_abort(0x78)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_measure(model, 0x77, "ABORTED")
    expect_abort(bench, 0x78)
    s.rd("STATUS", 0, 1)
    s.wait_play()
    bench.notes.update(bits=model.counter("BITS"), checked=model.counter("CHECKED"),
                       gate_samples=[len(bench.detected(i)) for i in infos])
    return finish(bench, build_dir)


@test
def gate_lengths(build_dir):
    """Gates of 4,097 to 4,160 T-samples 64 cycles apart at 3.6 Gb/s, port ready 60%.

    A gate of c cycles holds about 7.5 c T-samples, so every whole number of
    cycles in that range is used, twice at different sector phases.
    """
    period = channel.SAMPLE_RATE_GSPS / 3.6
    first = int(np.ceil(4097 * period / channel.LANES))
    last = int(np.floor(4160 * period / channel.LANES))
    samples = [c * channel.LANES / period for c in range(first, last + 1)] * 2
    return unbounded_measure(build_dir, 3.6, 0.0, samples)


# Rate and media speed
RATE_GATE_SAMPLES = [4200, 4111, 4400, 4150]
test_table(unbounded_measure, {
    "rate_low_slow":  (1.92, -0.002, RATE_GATE_SAMPLES, 2.0),
    "rate_low_fast":  (1.92,  0.002, RATE_GATE_SAMPLES, 2.0),
    "rate_high_slow": (3.6,  -0.002, RATE_GATE_SAMPLES),
    "rate_high_fast": (3.6,   0.002, RATE_GATE_SAMPLES),
})


@test
def setup_commit(build_dir):
    """Shadow writes during a measure, SETUP_COMMIT refusals and the commit at a gate rise."""
    bench = Bench(rate=3.0, pw50=2.5)
    s = bench.script
    infos = [bench.gate("prbs7", samples=4300, gap_cycles=1500) for _ in range(6)]
    per_gate = bench.checked_per_gate("prbs7", "epr4", infos[:2])
    bits_a = per_gate[0] + per_gate[1] // 2
    model_a = bench.measure_model("prbs7", "epr4", bits_a, infos[:2])
    committed = checker.Setup(custom_target=bench.setup.custom_target, verify_len=32)
    per_gate_b = bench.checked_per_gate("prbs7", "epr4", infos[3:5], setup=committed)
    bits_b = per_gate_b[0] + per_gate_b[1] // 2
    model_b = bench.measure_model("prbs7", "epr4", bits_b, infos[3:5], setup=committed)
    model_c = bench.measure_model("prbs7", "epr4", per_gate_b[0] // 2, infos[5:6],
                                  setup=committed)

    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start()
    bench.push_measure("prbs7", "epr4", bits_a, cookie=0xA1)
    s.play()
    s.comment("shadow write while A runs, A keeps its setup")
    s.wait_line(infos[0].rise_cycle + 40)
    s.wr("CHK_VERIFY", 32)
    s.rd("CHK_VERIFY", 32)
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_measure(model_a, 0xA1, "DONE")

    s.comment("SETUP_COMMIT refuses setup writes, a gate without a command commits nothing")
    s.wr("CONTROL", 1)
    s.rd("STATUS", 0x80, 0x81)
    s.wr("CHK_VERIFY", 40, scr.SLVERR)
    s.wr("SYNC_MARK", 0, scr.SLVERR)
    s.rd("CHK_VERIFY", 32)
    s.wait_line(infos[2].rise_cycle + 20)
    s.rd("CONTROL", 1)

    s.comment("B commits at its first gate; a write meeting that edge is refused")
    s.wait_line(infos[2].fall_cycle + 100)
    bench.push_measure("prbs7", "epr4", bits_b, cookie=0xB1, commit=True)
    s.wr_line(infos[3].rise_cycle, "CHK_VERIFY", 48)
    s.rd("CONTROL", 0)
    s.rd("STATUS", 0, 0x80)
    s.wr("CHK_VERIFY", 32)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_measure(model_b, 0xB1, "DONE")

    s.comment("a command without commit_setup leaves SETUP_COMMIT set")
    s.wr("CONTROL", 1)
    bench.push_measure("prbs7", "epr4", per_gate_b[0] // 2, cookie=0xC1)
    s.ring(3, infos[5].fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model_c, 0xC1, "DONE")
    s.rd("CONTROL", 1)
    s.wait_play()
    return finish(bench, build_dir)


@test
def abort_states(build_dir):
    """Abort when idle, armed, mid-gate, between gates and with a queue behind."""
    bench = Bench(rate=3.0, pw50=2.5)
    s = bench.script
    infos = [bench.gate("prbs9", samples=4300, gap_cycles=1500) for _ in range(6)]
    full_one = bench.measure_model("prbs9", "epr4", 0, infos[0:1])
    between = bench.measure_model("prbs9", "epr4", 0, infos[1:3])
    busy = bench.measure_model("prbs9", "epr4", 0, infos[3:4])
    last_bits = bench.checked_per_gate("prbs9", "epr4", infos[5:6])[0] // 2
    final = bench.measure_model("prbs9", "epr4", last_bits, infos[5:6])

    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start(slots=32)
    s.comment("abort with nothing to end")
    bench.push_abort(0x10)
    s.ring(1, RECORD_TIMEOUT)
    expect_abort(bench, 0x10)

    s.comment("abort of an armed measure, which commits nothing")
    bench.push_measure("prbs9", "epr4", 0, cookie=0x11, commit=True)
    s.idle(50)
    s.rd("STATUS", 1, 1)
    bench.push_abort(0x12)
    s.ring(3, RECORD_TIMEOUT)
    empty = checker.Measure(bench.setup, "prbs9", "epr4", 0)
    bench.expect_measure(empty, 0x11, "ABORTED")
    expect_abort(bench, 0x12)

    s.comment("abort in the middle of a gate")
    s.rd("CONTROL", 1)
    bench.push_measure("prbs9", "epr4", 0, cookie=0x13, commit=True)
    s.play()
    s.wait_line(infos[0].rise_cycle + 400)
    bench.push_abort(0x14)
    s.ring(5, RECORD_TIMEOUT)
    ranges = {name: (0, full_one.counter(name)) for name in checker.COUNTER_NAMES}
    ranges["GATES"] = (1, 1)
    ranges["MSE"] = (0, max(full_one.counter("CHECKED"), 1) * 4096)
    bench.expect_measure(full_one, 0x13, "ABORTED", ranges=ranges)
    expect_abort(bench, 0x14)

    s.comment("abort between gates")
    s.wait_line(infos[0].fall_cycle + 200)
    bench.push_measure("prbs9", "epr4", 0, cookie=0x15)
    s.wait_line(infos[2].fall_cycle + DRAIN_CYCLES)
    bench.push_abort(0x16)
    s.ring(7, RECORD_TIMEOUT)
    bench.expect_measure(between, 0x15, "ABORTED")
    expect_abort(bench, 0x16)

    s.comment("abort with two commands queued behind the active one")
    bench.push_measure("prbs9", "epr4", 0, cookie=0x17)
    s.idle(40)
    bench.push_measure("prbs9", "epr4", 1000, cookie=0x18)
    bench.push_measure("prbs15", "pr4", 1000, cookie=0x19)
    s.rd("QUEUE_STATUS", 2, 0x31F)
    s.wait_line(infos[3].fall_cycle + DRAIN_CYCLES)
    bench.push_abort(0x1A)
    s.ring(11, RECORD_TIMEOUT)
    bench.expect_measure(busy, 0x17, "ABORTED")
    bench.expect_plain("measure", "FLUSHED", 0x18)
    bench.expect_plain("measure", "FLUSHED", 0x19)
    expect_abort(bench, 0x1A)
    s.rd("QUEUE_STATUS", 0x200)

    s.comment("a measure after all that runs as usual")
    s.wait_line(infos[4].fall_cycle + 100)
    bench.push_measure("prbs9", "epr4", last_bits, cookie=0x1B)
    s.ring(12, infos[5].fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(final, 0x1B, "DONE")
    s.wait_play()
    return finish(bench, build_dir)


@test
def queue_full(build_dir):
    """Sixteen queued descriptors, a refused push, then abort flushes in order."""
    bench = Bench()
    s = bench.script
    s.timeout(200000)
    bench.start(slots=32)
    s.wr("IRQ_ENABLE", 0x2)
    bench.push_measure("prbs7", "epr4", 0, cookie=0x300)
    s.idle(60)
    s.rd("QUEUE_STATUS", 0x200)
    for k in range(16):
        bench.push_measure("prbs7", "epr4", 100 + k, cookie=0x301 + k)
    s.rd("QUEUE_STATUS", 0x110)
    s.irq(0)
    bench.push_measure("prbs7", "epr4", 0, cookie=0x3FF, resp=scr.SLVERR)
    s.rd("QUEUE_STATUS", 0x110)
    s.rd("IRQ_STATUS", 0x2, 0x2)
    s.idle(2)
    s.irq(1)
    s.wr("IRQ_STATUS", 0x2)
    s.idle(2)
    s.irq(0)
    bench.push_abort(0x3AB)
    s.ring(18, RECORD_TIMEOUT)
    empty = checker.Measure(bench.setup, "prbs7", "epr4", 0)
    bench.expect_measure(empty, 0x300, "ABORTED")
    for k in range(16):
        bench.expect_plain("measure", "FLUSHED", 0x301 + k)
    expect_abort(bench, 0x3AB)
    s.rd("QUEUE_STATUS", 0x200)
    s.rd("RING_WR", 18)
    s.rd("STATUS", 0, 0xF)
    return finish(bench, build_dir)


def window_words(client, base, size):
    address = scr.REG["DMA_WINDOW0"] + 16 * client
    return [(address, base & 0xFFFFFFFF), (address + 4, base >> 32), (address + 8, size)]


@test
def desc_errors(build_dir):
    """Every validation rule and cause, valid data commands ended by an abort, a bus error."""
    bench = Bench()
    s = bench.script
    s.timeout(300000)
    bench.start(slots=64)
    for client, base in ((0, 0x1_0000_0000), (1, 0x2_0000_0000), (2, 0x3_0000_0000),
                         (3, 0x4_0000_0000)):
        for address, value in window_words(client, base, 0x4000):
            s.wr(address, value)
    s.wr("IRQ_ENABLE", 0x4)
    m = scr.measure_words
    commit = 1 << 13
    cases_list = [
        ("opcode 0", 0, [], 1),
        ("opcode 7", 7, [], 1),
        ("opcode 255", 255, [], 1),
        ("channel 1", "measure", m("prbs7", "epr4", 100), 2, 1),
        ("pattern 7", "measure", [7 | (1 << 4), 100, 0], 3),
        ("target 3", "measure", [0 | (3 << 4), 100, 0], 4),
        ("average pattern 7", "average", [7, 4 | (4 << 16), 0, 0, 0], 3),
        ("average target 3", "average", [1 | (3 << 4), 4 | (4 << 16), 0, 0, 0], 4),
        ("average period 32767", "average", [3, 4 | (4 << 16), 0, 0, 0], 5),
        ("average periods 0", "average", [1, 0 | (4 << 16), 0, 0, 0], 6),
        ("average phases 3", "average", [1, 4 | (3 << 16), 0, 0, 0], 6),
        ("average region 256 bytes short", "average", [1, 4 | (4 << 16), 0, 0, 0x2300], 7),
        ("average region offset", "average", [1, 4 | (4 << 16), 0, 0x4000, 0x100], 7),
        ("scope pre + post", "scope", [0, 16384, 16392, 0, 0], 6),
        ("scope pre not a multiple of 8", "scope", [0, 12, 16, 0, 0], 6),
        ("scope post 0", "scope", [0, 16, 0, 0, 0], 6),
        ("scope post 4", "scope", [0, 16, 4, 0, 0], 6),
        ("scope trigger 6", "scope", [0x60, 16, 16, 0, 0], 6),
        ("scope trigger 7", "scope", [0x70, 16, 16, 0, 0], 6),
        ("scope region too small", "scope", [0, 128, 128, 0x100, 0x100], 7),
        ("scope region past window", "scope", [0, 64, 64, 0x3F00, 0x200], 7),
        ("histo source 5", "histo", [5, 1, 0, 0, 0], 6),
        ("histo source 7", "histo", [7, 1, 0, 0, 0], 6),
        ("histo gates 0", "histo", [0, 0, 0, 0, 0], 6),
        ("histo length past window", "histo", [0, 1, 0, 0, 0x4100], 7),
        ("histo region too small", "histo", [0, 1, 0, 0x3F00, 0x100], 7),
        ("stream offset 128", "stream", [1, 1, 0, 0x80, 0x100], 7),
        ("stream past window", "stream", [1, 1, 0, 0x3F00, 0x200], 7),
        ("stream offset at the window end", "stream", [1, 1, 0, 0x4000, 0], 7),
        ("scope commit_setup", "scope", [0, 16, 16, 0, 0], 8, 0, commit),
        ("stream commit_setup", "stream", [1, 1, 0, 0, 0], 8, 0, commit),
        ("histo commit_setup", "histo", [0, 1, 0, 0, 0], 8, 0, commit),
        ("histo gates 0 and commit_setup", "histo", [0, 0, 0, 0, 0], 6, 0, commit),
    ]
    expected = []
    for k, entry in enumerate(cases_list):
        name, opcode, words, cause = entry[:4]
        channel_number = entry[4] if len(entry) > 4 else 0
        flag = entry[5] if len(entry) > 5 else 0
        cookie = 0x500 + k
        s.comment(name)
        words = scr.descriptor(opcode, words, channel_number=channel_number, cookie=cookie)
        words[0] |= flag
        s.push(words)
        expected.append((opcode, cookie, cause))
    s.ring(len(expected), RECORD_TIMEOUT)
    for opcode, cookie, cause in expected:
        bench.expect_plain(opcode, "DESC_ERROR", cookie, cause)
    s.rd("IRQ_STATUS", 0x5, 0x5)
    s.irq(1)

    s.comment("valid data commands at the region limits are armed, and an abort ends them")
    s.wr("IRQ_STATUS", 0x3F)
    s.push(scr.descriptor("scope", [0x05, 1024, 1024, 0x3000, 0x1000], cookie=0x560))
    s.push(scr.descriptor("stream", [1, 2, 0, 0x3F00, 0x100], cookie=0x561))
    s.push(scr.descriptor("histo", [3, 4, 0, 0x3C00, 0x400], cookie=0x562))
    s.push(scr.descriptor("average", [1 | (1 << 4), 4 | (4 << 16), 0, 0x1C00, 0x2400],
                          cookie=0x563))
    s.idle(200)
    s.rd("STATUS", 0xF, 0xF)
    s.rd("QUEUE_STATUS", 0x200)
    s.rd("RING_WR", len(expected))
    bench.push_abort(0x564)
    s.ring(len(expected) + 5, RECORD_TIMEOUT)
    for opcode, cookie in (("average", 0x563), ("scope", 0x560), ("stream", 0x561),
                           ("histo", 0x562)):
        bench.expect_plain(opcode, "ABORTED", cookie)
    bench.expect_plain("abort", "DONE", 0x564)
    s.rd("STATUS", 0, 0xF)
    s.rd("IRQ_STATUS", 0x1, 0x3F)

    s.comment("a channel that matches CHANNEL_ID passes")
    count = len(expected) + 5
    s.wr("CHANNEL_ID", 1)
    s.push(scr.descriptor("scope", [0, 16, 16, 0, 0], channel_number=1, cookie=0x5F0))
    s.push(scr.descriptor("scope", [0, 16, 16, 0, 0], channel_number=0, cookie=0x5F1))
    s.idle(100)
    s.rd("STATUS", 0x2, 0xF)
    bench.push_abort(0x5F4)
    s.ring(count + 3, RECORD_TIMEOUT)
    bench.expect_plain("scope", "ABORTED", 0x5F0)
    bench.expect_plain("scope", "FLUSHED", 0x5F1)
    bench.expect_plain("abort", "DONE", 0x5F4)
    s.wr("CHANNEL_ID", 0)
    count += 3

    s.comment("an error response on a record sets BUS_ERROR and the ring goes on")
    s.wr("IRQ_STATUS", 0x3F)
    s.axi_error(0)
    s.push(scr.descriptor(9, cookie=0x5F2))
    s.ring(count + 1, RECORD_TIMEOUT)
    s.rd("IRQ_STATUS", 0x8, 0x8)
    s.push(scr.descriptor(9, cookie=0x5F3))
    s.ring(count + 2, RECORD_TIMEOUT)
    s.records += 1
    bench.expect_plain(9, "DESC_ERROR", 0x5F3, 1)
    return finish(bench, build_dir)


@test
def ring_full(build_dir):
    """A full record ring holds records back until the host frees a slot."""
    bench = Bench()
    s = bench.script
    s.timeout(200000)
    bench.start(slots=2)
    for k in range(4):
        s.push(scr.descriptor(0, cookie=0x600 + k))
    s.ring(2, RECORD_TIMEOUT)
    s.idle(400)
    s.rd("RING_WR", 2)
    s.rd("STATUS", 0x40, 0x40)
    for k in range(2):
        bench.expect_plain(0, "DESC_ERROR", 0x600 + k, 1)
    s.wr("RING_RD", 1)
    s.ring(3, RECORD_TIMEOUT)
    s.idle(400)
    s.rd("RING_WR", 3)
    bench.expect_plain(0, "DESC_ERROR", 0x602, 1)
    s.wr("RING_RD", 3)
    s.ring(4, RECORD_TIMEOUT)
    bench.expect_plain(0, "DESC_ERROR", 0x603, 1)
    s.rd("STATUS", 0, 0x40)
    s.rd("RING_WR", 4)
    return finish(bench, build_dir)


@test
def reset_traffic(build_dir):
    """Reset during a record burst and during a measured gate, access right after each."""
    bench = Bench(rate=3.0, pw50=2.5)
    s = bench.script
    lengths = (4300, 12000, 4300, 4300)
    infos = [bench.gate("prbs7", samples=n, gap_cycles=1500) for n in lengths]
    per_gate = bench.checked_per_gate("prbs7", "epr4", infos[2:4])
    bits = per_gate[0] + per_gate[1] // 2
    model = bench.measure_model("prbs7", "epr4", bits, infos[2:4])
    s.timeout(infos[-1].fall_cycle + 100000)

    def after_reset():
        s.rd("ID", 0x57475844)
        s.rd("QUEUE_STATUS", 0x200)
        s.rd("RING_WR", 0)
        s.rd("CONTROL", 0)
        s.rd("STATUS", 0, STATUS_MASK & ~0x10)
        s.rd("IRQ_STATUS", 0)
        s.rd("CHK_VERIFY", 64)
        s.rd("TR_STEP", 0x20000000)
        s.rd(scr.REG["DMA_WINDOW0"] + 0x48, 0)
        for i in (0, 1, 7):
            s.rdcnt(i, 0)

    s.comment("reset while a record burst crawls through a slow port")
    bench.start()
    s.axi_ready(3)
    s.push(scr.descriptor(0, cookie=0x7A0))
    s.idle(30)
    s.reset(5)
    after_reset()
    s.axi_ready(100)

    s.comment("reset in the middle of a measured gate")
    bench.start()
    bench.push_measure("prbs7", "epr4", 0, cookie=0x7A1)
    s.wr("CONTROL", 1)
    s.play()
    s.wait_line(infos[1].rise_cycle + 300)
    s.reset(16)
    after_reset()

    s.comment("a measure armed while the interrupted gate is open owns the next gates")
    bench.start()
    bench.push_measure("prbs7", "epr4", bits, cookie=0x7A2)
    s.idle(50)
    s.rd("STATUS", 0x1, 0x1)
    s.ring(1, infos[-1].fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model, 0x7A2, "DONE")
    s.wait_play()
    return finish(bench, build_dir)


@test
def measure_index(build_dir):
    """wait_index holds a measure back until the first gate after an index pulse."""
    bench = Bench(rate=3.0, pw50=2.5)
    s = bench.script
    infos = [bench.gate("prbs9", samples=4300, gap_cycles=200) for _ in range(4)]
    bench.track.index_pulse(infos[1].fall_cycle + 50, 5)
    per_gate = bench.checked_per_gate("prbs9", "epr4", infos[2:4])
    bits = per_gate[0] + 100
    model = bench.measure_model("prbs9", "epr4", bits, infos[2:4])
    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start()
    bench.push_measure("prbs9", "epr4", bits, cookie=0x760, wait_index=True)
    s.play()
    s.ring(1, infos[-1].fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model, 0x760, "DONE")
    s.wait_play()
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Floating-point bounds
# ---------------------------------------------------------------------------
@test
def measure_frontend(build_dir):
    """DC offset loop and asymmetry correction judged by the SNR they leave.

    The media add 0.1 * x^2 / amplitude and 12 LSB of offset. The front end
    adds asym * adc^2 / 2^16, so asym = -65536 * 0.1 / amplitude undoes the
    square term. Three measures on like gates: both corrections, offset loop
    only, and asymmetry only. Taps are fixed at the model's least-squares
    values for the corrected signal.
    """
    amplitude, asymmetry, offset = 100.0, 0.1, 12.0
    bench = Bench(rate=1.92, pw50=2.0, amplitude=amplitude, noise_rms=0.8, asymmetry=asymmetry,
                  dc_offset=offset, jitter_rms=0.02, seed=3, first_gate=3000)
    bench.config.noise_band = 0.3
    s = bench.script
    levels = checker.target_levels("epr4", bench.setup)
    delay = bench.delay("epr4")
    asym = int(round(-65536 * asymmetry / amplitude))
    infos = [bench.gate("prbs15", samples=12000, gap_cycles=1500) for _ in range(3)]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    span = slice(infos[0].data_bit, infos[0].data_end_bit)
    dc = calibrate.dc_loop(stimulus.samples)
    fe_gain, codes, _ = calibrate.fit_gate(stimulus.samples, bench.sample_times(infos[0])[span],
                                           bench.track.bits()[span], levels, delay,
                                           dc=dc, asym=asym)
    plans = [("both", 0x00000C01, asym, dc, 0.3),
             ("offset loop only", 0x00000C01, 0, dc, 0.3),
             ("asymmetry only", 0x00000C00, asym, 0.0, 0.3)]
    base = {"FE_GAIN": fe_gain, "FE_AGC": 0x00C80800}
    base.update({f"EQ_TAP{i}": code & 0x3FF for i, code in enumerate(codes)})

    s.timeout(infos[-1].fall_cycle + 100000)
    for k, ((name, fe_dc, code, dc, tolerance), info) in enumerate(zip(plans, infos)):
        span = slice(info.data_bit, info.data_end_bit)
        model_snr = calibrate.snr_with(stimulus.samples, bench.sample_times(info)[span],
                                       bench.track.bits()[span], levels, delay, fe_gain, codes,
                                       dc=dc, asym=code)
        clean = bench.measure_model("prbs15", "epr4", 0, [info])
        bits = clean.counter("BITS")
        ranges = {n: (0, (1 << 48) - 1) for n in checker.COUNTER_NAMES}
        ranges.update(BITS=(bits, bits), GATES=(1, 1), SYNC_MISS=(0, 0), SLIPS=(0, 0))
        if k == 0:
            ranges = None
        values = dict(base, FE_DC=fe_dc, FE_ASYM=code & 0x3FF)
        s.comment(name)
        if k == 0:
            bench.start(extra=values)
            s.play()
        else:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES)
            s.setup(values)
            s.wr("CONTROL", 1)
        bench.push_measure("prbs15", "epr4", 0, cookie=0x9A0 + k, adapt=False, commit=True)
        s.wait_line(info.fall_cycle + DRAIN_CYCLES)
        bench.push_abort(0x9B0 + k)
        s.ring(2 * k + 2, RECORD_TIMEOUT)
        number = bench.expect_measure(clean, 0x9A0 + k, "ABORTED", ranges=ranges)
        expect_abort(bench, 0x9B0 + k)
        s.snr(number, model_snr, tolerance)
        bench.notes[name.replace(" ", "_")] = f"model SNR {model_snr:.2f} dB"
    s.wait_play()
    return finish(bench, build_dir)


@test
def regs_random(build_dir):
    """Random register traffic on a fixed seed against a register model."""
    bench = Bench()
    s = bench.script
    s.timeout(400000)
    rng = np.random.default_rng(7)
    control = {"CHANNEL_ID": 0x3, "IRQ_ENABLE": 0x3F, "RING_RD": 0xFFFF}
    windows = {}
    for client in range(5):
        base = scr.REG["DMA_WINDOW0"] + 16 * client
        windows[base] = 0xFFFFFF00
        windows[base + 4] = 0xFF
        windows[base + 8] = 0xFFFFFF00
    setup_names = list(FIELD_MASK)

    def fresh():
        values = {name: RESET_VALUES[name] for name in setup_names}
        values.update({name: 0 for name in control})
        values.update({address: 0 for address in windows})
        return values

    values = fresh()
    commit_pending = False
    for step in range(600):
        choice = rng.random()
        if choice < 0.35:
            name = setup_names[rng.integers(len(setup_names))]
            data = int(rng.integers(0, 1 << 32))
            if commit_pending:
                s.wr(name, data, scr.SLVERR)
            else:
                s.wr(name, data)
                values[name] = data & FIELD_MASK[name]
        elif choice < 0.45:
            name = list(control)[rng.integers(len(control))]
            data = int(rng.integers(0, 1 << 32))
            s.wr(name, data)
            values[name] = data & control[name]
        elif choice < 0.55:
            address = list(windows)[rng.integers(len(windows))]
            data = int(rng.integers(0, 1 << 32)) & windows[address]
            s.wr(address, data)
            values[address] = data
        elif choice < 0.85:
            key = list(values)[rng.integers(len(values))]
            s.rd(key, values[key])
        elif choice < 0.90:
            s.wr(UNMAPPED[rng.integers(len(UNMAPPED))], int(rng.integers(0, 1 << 32)),
                 scr.SLVERR)
            s.rd(UNMAPPED[rng.integers(len(UNMAPPED))], 0, scr.WORD_MASK, scr.SLVERR)
        elif choice < 0.93:
            s.wr(READ_ONLY[rng.integers(len(READ_ONLY))], int(rng.integers(0, 1 << 32)),
                 scr.SLVERR)
        elif choice < 0.97:
            s.wr("CONTROL", 1)
            commit_pending = True
            s.rd("CONTROL", 1)
        else:
            s.reset(int(rng.integers(1, 6)))
            values = fresh()
            commit_pending = False
            s.rd("CONTROL", 0)
    return finish(bench, build_dir)


@test
def ring_full_measure(build_dir):
    """A record waiting for a full ring holds the next command back, nothing lost."""
    bench = Bench(rate=3.0, pw50=2.5)
    s = bench.script
    infos = [bench.gate("prbs9", samples=4300, gap_cycles=600) for _ in range(6)]
    per_gate = bench.checked_per_gate("prbs9", "epr4", infos[:1])[0]
    bits = per_gate // 2
    first = bench.measure_model("prbs9", "epr4", bits, infos[0:1])
    second = bench.measure_model("prbs9", "epr4", bits, infos[1:2])
    third = bench.measure_model("prbs9", "epr4", bits, infos[4:5])
    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start(slots=1)
    bench.push_measure("prbs9", "epr4", bits, cookie=0xC0)
    bench.push_measure("prbs9", "epr4", bits, cookie=0xC1)
    bench.push_measure("prbs9", "epr4", bits, cookie=0xC2)
    s.play()
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_measure(first, 0xC0, "DONE")
    s.comment("the second record waits for the slot, and the third measure is not armed")
    s.wait_line(infos[3].fall_cycle + DRAIN_CYCLES // 2)
    s.rd("RING_WR", 1)
    s.rd("STATUS", 0x40, 0x41)
    s.rd("QUEUE_STATUS", 1, 0x31F)
    s.wr("RING_RD", 1)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_measure(second, 0xC1, "DONE")
    s.comment("the third measure owns the first gate after its arming")
    s.wait_line(infos[4].fall_cycle + DRAIN_CYCLES // 2)
    s.wr("RING_RD", 2)
    s.ring(3, RECORD_TIMEOUT)
    bench.expect_measure(third, 0xC2, "DONE")
    s.wait_play()
    return finish(bench, build_dir)


@test
def measure_custom_edge(build_dir):
    """A custom target sampled on the transitions, (32, 96, -96, -32), fixed taps."""
    setup = checker.Setup(custom_target=(32, 96, -96, -32))
    bench = single_measure(pattern="prbs15", target="custom", adapt=False, rate=2.7, setup=setup)
    return finish(bench, build_dir)


@test
def measure_random(build_dir):
    """Random measures on a fixed seed: pattern, target, adaptation, length and end point."""
    rng = np.random.default_rng(12)
    user = user_pattern(777, seed=13)
    setup = checker.Setup(custom_target=CUSTOM_TARGET, user_len=len(user))
    bench = Bench(rate=2.4, pw50=2.2, user=user, setup=setup)
    s = bench.script
    patterns = list(checker.PATTERN_CODE)
    targets = ("pr4", "epr4", "custom")
    plan = []
    for k in range(10):
        pattern = patterns[rng.integers(len(patterns))]
        target = targets[rng.integers(len(targets))]
        samples = int(rng.integers(4200, 9000))
        adapt = bool(rng.integers(2))
        info = bench.gate(pattern, samples=samples, gap_cycles=1200, target=target)
        checked = bench.checked_per_gate(pattern, target, [info])[0]
        bits = int(rng.integers(1, checked + 1))
        plan.append((pattern, target, adapt, bits, info))
    infos = [p[4] for p in plan]
    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start(target=plan[0][1])
    s.play()
    for k, (pattern, target, adapt, bits, info) in enumerate(plan):
        model = bench.measure_model(pattern, target, bits, [info])
        if k > 0:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES // 2)
            s.setup(bench.channel_registers(target))
            s.wr("CONTROL", 1)
        bench.push_measure(pattern, target, bits, cookie=0xA00 + k, adapt=adapt, commit=True)
        s.ring(k + 1, info.fall_cycle + RECORD_TIMEOUT)
        bench.expect_measure(model, 0xA00 + k, "DONE")
        bench.notes[f"measure_{k}"] = f"{pattern} {target} adapt {int(adapt)} bits {bits}"
    s.wait_play()
    return finish(bench, build_dir)


@test
def abort_ring_full(build_dir):
    """Abort while a record waits for ring space: every record lands, in order."""
    bench = Bench(rate=3.0, pw50=2.5)
    s = bench.script
    infos = [bench.gate("prbs7", samples=4300, gap_cycles=600) for _ in range(4)]
    bits = bench.checked_per_gate("prbs7", "epr4", infos[:1])[0] // 3
    first = bench.measure_model("prbs7", "epr4", bits, infos[0:1])
    second = bench.measure_model("prbs7", "epr4", bits, infos[1:2])
    s.timeout(infos[-1].fall_cycle + 100000)
    bench.start(slots=1)
    bench.push_measure("prbs7", "epr4", bits, cookie=0xD0)
    bench.push_measure("prbs7", "epr4", bits, cookie=0xD1)
    bench.push_measure("prbs7", "epr4", bits, cookie=0xD2)
    s.play()
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_measure(first, 0xD0, "DONE")
    s.wait_line(infos[2].rise_cycle + 50)
    s.rd("STATUS", 0x40, 0x41)
    bench.push_abort(0xDA)
    s.idle(200)
    s.rd("RING_WR", 1)
    for number in range(1, 4):
        s.wr("RING_RD", number)
        s.ring(number + 1, RECORD_TIMEOUT)
        if number == 1:
            bench.expect_measure(second, 0xD1, "DONE")
        elif number == 2:
            bench.expect_plain("measure", "FLUSHED", 0xD2)
        else:
            expect_abort(bench, 0xDA)
    s.rd("QUEUE_STATUS", 0x200)
    s.rd("STATUS", 0, 0x4F)
    s.wait_play()
    return finish(bench, build_dir)


# Tests kept in files of their own register here.
import cases_path  # noqa: E402,F401
import cases_data  # noqa: E402,F401
import cases_average  # noqa: E402,F401
import cases_cover  # noqa: E402,F401
import cases_spec  # noqa: E402,F401
import cases_np  # noqa: E402,F401
import cases_np_modes  # noqa: E402,F401
import cases_np_noise  # noqa: E402,F401
import cases_fit  # noqa: E402,F401
import cases_ctx  # noqa: E402,F401
import cases_close  # noqa: E402,F401
import cases_review  # noqa: E402,F401
import cases_limits  # noqa: E402,F401
import cases_snr_white  # noqa: E402,F401
