# ---------------------------------------------------------------------------
# cases_spec.py  Top-level tests of reset, push timing and the gear
# ---------------------------------------------------------------------------

import json
import os

import numpy as np

import channel
import checker
import data
import script as scr
from bench import CUSTOM_TARGET, DRAIN_CYCLES, RECORD_TIMEOUT, Bench
from cases import RESET_VALUES, check, expect_abort, expect_reset_registers, finish, test, user_pattern

CAPTURE_CLIENT = 1
CAPTURE_BASE = 0x21_0000_0000
CAPTURE_SIZE = 0x4000
QUEUE_MASK = 0x31F
QUEUE_EMPTY = 0x200
QUEUE_FULL = 0x110
BUSY_MASK = 0xEF

# A scope that keeps writing 600 cycles after a gate fall, so that it ends
# after a measure that ends in that gate
LATE_POST = 8 * 600


# ---------------------------------------------------------------------------
# Script steps on exact cycles
# ---------------------------------------------------------------------------
def address_of(address):
    return scr.reg_address(address) if isinstance(address, str) else address


def wr_now(s, address, data, resp=scr.OKAY):
    s.add("wr_now", scr.hex_word(address_of(address)), scr.hex_word(data, 32), resp)


def rd_now(s, address, value, mask=scr.WORD_MASK, resp=scr.OKAY):
    s.add("rd_now", scr.hex_word(address_of(address)), scr.hex_word(value, 32),
          scr.hex_word(mask, 32), resp)


def wr_timed(s, address, data, resp=scr.OKAY):
    s.add("wr_timed", scr.hex_word(address_of(address)), scr.hex_word(data, 32), resp)


def wr_rd(s, address, data, read_address, offset, before, after, mask=scr.WORD_MASK,
          resp=scr.OKAY):
    s.add("wr_rd", scr.hex_word(address_of(address)), scr.hex_word(data, 32), resp,
          scr.hex_word(address_of(read_address)), scr.hex_word(offset),
          scr.hex_word(before, 32), scr.hex_word(after, 32), scr.hex_word(mask, 32), scr.OKAY)


def wr_hold(s, address, data):
    s.add("wr_hold", scr.hex_word(address_of(address)), scr.hex_word(data, 32))


def rd_hold(s, address):
    s.add("rd_hold", scr.hex_word(address_of(address)))


def quiet(s, cycles):
    s.add("quiet", scr.hex_word(cycles))


def strict_reset(s, on=True):
    s.add("strict_reset", int(on))


def stage(s, words):
    """Staging words 0 to 6 of a descriptor, so that word 7 alone pushes it."""
    for w in range(7):
        s.wr(scr.REG["QUEUE_WORD0"] + 4 * w, words[w])


def queue_level(count):
    return (count & 0x1F) | ((count == 16) << 8) | ((count == 0) << 9)


def capture_window(s):
    address = scr.REG["DMA_WINDOW0"] + 16 * CAPTURE_CLIENT
    s.wr(address, CAPTURE_BASE & scr.WORD_MASK)
    s.wr(address + 4, CAPTURE_BASE >> 32)
    s.wr(address + 8, CAPTURE_SIZE)


def fall_images(build_dir, stimulus, info, name):
    """ADC probe words of the cycle before a gate fall and of the fall itself.

    The probe cycle of a gate fall holds the gate's last sample, which is
    line fall_cycle - 1 of the stimulus.
    """
    samples = stimulus.samples.astype(np.int64) & 0xFFFF
    last = info.fall_cycle - 1
    lanes = samples[(last - 1) * channel.LANES:(last + 1) * channel.LANES]
    words = [int(lanes[2 * k]) | (int(lanes[2 * k + 1]) << 16) for k in range(8)]
    scr.write_image(build_dir, f"{name}.hex", words)
    return f"{name}.hex"


# ---------------------------------------------------------------------------
# Reset
# ---------------------------------------------------------------------------
@test
def reset_timing(build_dir):
    """Two-cycle resets with responses pending, mid-gate, in a record burst and at a gate rise.

    Ports are judged in every cycle with i_rst_n low. After each reset the
    queue, the setup, the ring and the counters read their reset values,
    a transfer offered for the first cycle after i_rst_n is sampled high
    is taken there, and the user pattern written before the first reset
    still serves a measure. One word of it is inverted and then repaired by
    a write whose cycle w + 1 is the first reset cycle. That write takes
    effect in cycle w, and nothing is reset before the second edge. A gate
    open across a reset is no gate: a scope armed after the reset in that
    gate triggers on the fall of the next.
    """
    user = user_pattern(1000, seed=31)
    setup = checker.Setup(custom_target=CUSTOM_TARGET, user_len=len(user))
    bench = Bench(rate=3.0, pw50=2.5, user=user, setup=setup)
    s = bench.script
    first = bench.gate("user", samples=4300, gap_cycles=2500)
    long_open = bench.gate("prbs7", samples=14000, gap_cycles=600)
    after_open = bench.gate("prbs7", samples=4300, gap_cycles=3000)
    rise_in_reset = bench.gate("prbs7", samples=14000, gap_cycles=600)
    last = bench.gate("user", samples=4300, gap_cycles=600)
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus

    bits_a = bench.checked_per_gate("user", "epr4", [first])[0] // 2
    model_a = bench.measure_model("user", "epr4", bits_a, [first])
    bits_c = bench.checked_per_gate("user", "epr4", [last])[0] // 2
    model_c = bench.measure_model("user", "epr4", bits_c, [last])
    registers = bench.channel_registers()
    registers.update(bench.checker_registers())
    average_user = scr.descriptor("average", [6, 1 | (1 << 16), 0, 0, 0], cookie=0xA5E)
    pattern_word = scr.REG["USER_PATTERN"] + 4 * 5
    pattern_value = sum(int(bit) << b for b, bit in enumerate(user[160:192]))

    def state_after_reset(windows=True):
        s.rd("ID", 0x57475844)
        s.rd("CONTROL", 0)
        s.rd("STATUS", 0, BUSY_MASK)
        s.rd("IRQ_STATUS", 0)
        s.rd("IRQ_ENABLE", 0)
        s.irq(0)
        s.rd("CHANNEL_ID", 0)
        expect_reset_registers(s, windows)

    s.timeout(last.fall_cycle + 200000)
    strict_reset(s)

    s.comment("single-edge offers are taken in normal operation")
    s.idle(20)
    wr_now(s, "CHANNEL_ID", 0)
    rd_now(s, "ID", 0x57475844)

    s.comment("measure A on the user pattern commits USER_LEN 1000, counters nonzero")
    bench.start()
    bench.push_measure("user", "epr4", bits_a, cookie=0xA1)
    s.play()
    s.ring(1, first.fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model_a, 0xA1, "DONE")
    s.comment("an average without commit_setup validates against the committed USER_LEN")
    s.push(average_user)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_plain("average", "DESC_ERROR", 0xA5E, cause=7)

    s.comment("state away from reset: shadow setup, SETUP_COMMIT, interrupt, queue, ring")
    s.wr(pattern_word, ~pattern_value & scr.WORD_MASK)
    for name, value in RESET_VALUES.items():
        s.wr(name, value ^ 0x5)
    s.wr("IRQ_ENABLE", 0x5)
    s.wr("RING_RD", 2)
    s.wr("CHANNEL_ID", 0)
    s.wr("CONTROL", 1)
    bench.push_measure("prbs7", "epr4", 0, cookie=0xB1, commit=False)
    bench.push_measure("prbs7", "epr4", 100, cookie=0xB2, commit=False)
    bench.push_measure("prbs7", "epr4", 100, cookie=0xB3, commit=False)
    s.rd("QUEUE_STATUS", queue_level(2), QUEUE_MASK)
    s.rd("STATUS", 0x81, 0x81)
    s.irq(1)

    s.comment("two-cycle reset in a measured gate with a write and a read unanswered")
    s.wait_line(long_open.rise_cycle + 1000)
    s.live(checker.COUNTER["BITS"])
    wr_hold(s, "IRQ_ENABLE", 0x3F)
    rd_hold(s, "ID")
    s.reset(2)
    s.idle(1)
    rd_now(s, "QUEUE_STATUS", QUEUE_EMPTY)
    quiet(s, 8)
    state_after_reset()

    s.comment("a scope armed in the gate open across the reset triggers on the next fall")
    s.record_ring(16)
    capture_window(s)
    s.push(scr.descriptor("scope", [0x10, 8, 8, 0, 0x100], cookie=0xC0))
    s.ring(1, after_open.fall_cycle + RECORD_TIMEOUT)
    s.comment("the measure that the reset ended wrote no record")
    s.nowrite(scr.RING_BASE + 2 * scr.RECORD_BYTES, 14 * scr.RECORD_BYTES)
    number = s.next_record()
    s.expect_head(number, "scope", "DONE", 0xC0)
    s.rec(number, 59, 8)
    s.rec(number, 60, 8)
    s.mem(CAPTURE_BASE, 8, fall_images(build_dir, stimulus, after_open, "fall_next"))

    s.comment("two-cycle reset while a record burst crawls through a slow port")
    s.axi_ready(3)
    s.push(scr.descriptor(0, cookie=0xD0))
    s.idle(40)
    s.reset(2)
    s.idle(1)
    wr_now(s, "IRQ_ENABLE", 0x3F)
    s.rd("IRQ_ENABLE", 0x3F)
    s.axi_ready(100)
    s.wr("IRQ_ENABLE", 0)
    state_after_reset()
    s.record_ring(16)
    s.push(scr.descriptor(0, cookie=0xD1))
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_plain(0, "DESC_ERROR", 0xD1, cause=1)
    s.rd("RING_WR", 1)

    s.comment("two-cycle reset whose first cycle sees the gate rise and is cycle w + 1 of")
    s.comment("a user pattern write, which takes effect and repairs the inverted word")
    s.wait_line(rise_in_reset.rise_cycle - 1)
    wr_hold(s, pattern_word, pattern_value)
    s.reset(2)
    s.idle(1)
    rd_now(s, "STATUS", 0, 0x0F)
    s.record_ring(16)
    capture_window(s)
    s.forget(CAPTURE_BASE, CAPTURE_SIZE)
    s.push(scr.descriptor("scope", [0x10, 8, LATE_POST, 0, 0x2600], cookie=0xC1))
    s.comment("committed USER_LEN is back at 4,096 although the shadow holds 1000")
    s.setup(registers)
    s.push(average_user)
    s.wr("CONTROL", 1)
    bench.push_measure("user", "epr4", bits_c, cookie=0xA3, commit=True)
    s.ring(3, last.fall_cycle + RECORD_TIMEOUT)
    bench.expect_plain("average", "DESC_ERROR", 0xA5E, cause=5)
    s.comment("the user pattern written before three resets serves measure C")
    bench.expect_measure(model_c, 0xA3, "DONE")
    number = s.next_record()
    s.expect_head(number, "scope", "DONE", 0xC1)
    s.rec(number, 59, 8)
    s.rec(number, 60, LATE_POST)
    s.mem(CAPTURE_BASE, 8, fall_images(build_dir, stimulus, last, "fall_last"))

    s.comment("a push whose cycle w + 1 is the first reset cycle is lost, its B never shown")
    stage(s, scr.descriptor("measure", scr.measure_words("prbs7", "epr4", 0), cookie=0xE0))
    wr_hold(s, "QUEUE_WORD7", 0)
    s.reset(2)
    s.idle(1)
    rd_now(s, "QUEUE_STATUS", QUEUE_EMPTY)
    quiet(s, 8)
    s.rd("STATUS", 0, 0x0F)
    s.record_ring(16)
    s.idle(200)
    s.rd("RING_WR", 0)
    s.rd("STATUS", 0, 0x0F)
    s.wait_play()
    bench.notes.update(bits_a=bits_a, bits_c=bits_c)
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Push and abort timing
# ---------------------------------------------------------------------------
@test
def push_abort_timing(build_dir):
    """Reads at w to w + 3 of a push or abort, pushes and staging writes back to back.

    Until the stimulus plays there are no gates, so every measure stays
    armed and the primary engine holds the queue behind it. Pushes and
    staging writes are timed writes, each offered in the cycle after the
    previous response, which is cycle w + 2 of the previous write when the
    response comes in cycle w + 1. Aborts swept across the end of a measure
    close the test.
    """
    bench = Bench()
    s = bench.script
    s.timeout(400000)
    s.record_ring(64)

    def head(opcode, cookie):
        return scr.descriptor(opcode, cookie=cookie)[0]

    measure = scr.descriptor("measure", scr.measure_words("prbs7", "epr4", 0), cookie=0x600)
    stage(s, measure)

    s.comment("STATUS of a push and an abort read at w and w + 1")
    wr_rd(s, "QUEUE_WORD7", 0, "STATUS", 0, 0x0, 0x0, 0x0F)
    s.idle(20)
    s.rd("STATUS", 0x1, 0x0F)
    s.wr("QUEUE_WORD0", head("abort", 0x6A0))
    wr_rd(s, "QUEUE_WORD7", 0, "STATUS", 1, 0x1, 0x1, 0x0F)
    s.ring(2, RECORD_TIMEOUT)
    bench.expect_plain("measure", "ABORTED", 0x600)
    expect_abort(bench, 0x6A0)
    s.wr("QUEUE_WORD0", head("measure", 0x601))
    wr_rd(s, "QUEUE_WORD7", 0, "STATUS", 1, 0x0, 0x0, 0x0F)
    s.idle(20)
    s.wr("QUEUE_WORD0", head("abort", 0x6A1))
    wr_rd(s, "QUEUE_WORD7", 0, "STATUS", 0, 0x1, 0x1, 0x0F)
    s.ring(4, RECORD_TIMEOUT)
    bench.expect_plain("measure", "ABORTED", 0x601)
    expect_abort(bench, 0x6A1)

    s.comment("QUEUE_STATUS read at w to w + 3 of pushes behind an armed measure")
    s.wr("QUEUE_WORD0", head("measure", 0x602))
    s.wr("QUEUE_WORD7", 0)
    s.idle(20)
    s.rd("QUEUE_STATUS", queue_level(0), QUEUE_MASK)
    queued = []
    for offset in range(4):
        cookie = 0x611 + offset
        s.wr("QUEUE_WORD0", head("measure", cookie))
        wr_rd(s, "QUEUE_WORD7", 0, "QUEUE_STATUS", offset, queue_level(offset),
              queue_level(offset + 1), QUEUE_MASK)
        queued.append(cookie)
    s.rd("QUEUE_STATUS", queue_level(4), QUEUE_MASK)

    s.comment("staging word 0 rewritten at w + 2 of each push, the push that fills refuses the next")
    s.wr("QUEUE_WORD0", head("measure", 0x615))
    for cookie in range(0x615, 0x621):
        wr_timed(s, "QUEUE_WORD7", 0)
        queued.append(cookie)
        if cookie != 0x620:
            wr_timed(s, "QUEUE_WORD0", head("measure", cookie + 1))
    wr_timed(s, "QUEUE_WORD7", 0, scr.SLVERR)
    s.rd("QUEUE_STATUS", QUEUE_FULL, QUEUE_MASK)
    s.rd("IRQ_STATUS", 0x2, 0x2)

    s.comment("QUEUE_OVERFLOW of a refused push read at w and at w + 1")
    s.wr("IRQ_STATUS", 0x2)
    s.rd("IRQ_STATUS", 0x0, 0x2)
    wr_rd(s, "QUEUE_WORD7", 0, "IRQ_STATUS", 0, 0x0, 0x2, 0x2, resp=scr.SLVERR)
    s.rd("IRQ_STATUS", 0x2, 0x2)
    s.wr("IRQ_STATUS", 0x2)
    wr_rd(s, "QUEUE_WORD7", 0, "IRQ_STATUS", 1, 0x2, 0x2, 0x2, resp=scr.SLVERR)
    s.rd("QUEUE_STATUS", QUEUE_FULL, QUEUE_MASK)

    s.comment("abort of a full queue, QUEUE_STATUS at w + 1, cookie rewritten at w + 2")
    s.wr("QUEUE_WORD0", head("abort", 0x6AB))
    wr_rd(s, "QUEUE_WORD7", 0, "QUEUE_STATUS", 1, QUEUE_FULL, QUEUE_FULL, QUEUE_MASK)
    wr_timed(s, "QUEUE_WORD0", head("measure", 0x6EE))
    s.ring(4 + 18, RECORD_TIMEOUT)
    bench.expect_plain("measure", "ABORTED", 0x602)
    for cookie in queued:
        bench.expect_plain("measure", "FLUSHED", cookie)
    expect_abort(bench, 0x6AB)
    s.rd("QUEUE_STATUS", queue_level(0), QUEUE_MASK)

    s.comment("a push at w + 4 of an abort is not flushed and runs as usual")
    s.wr("QUEUE_WORD0", head("measure", 0x630))
    s.wr("QUEUE_WORD7", 0)
    s.idle(20)
    s.wr("QUEUE_WORD0", head("measure", 0x631))
    s.wr("QUEUE_WORD7", 0)
    s.rd("QUEUE_STATUS", queue_level(1), QUEUE_MASK)
    s.wr("QUEUE_WORD0", head("abort", 0x6AC))
    wr_timed(s, "QUEUE_WORD7", 0)
    wr_timed(s, "QUEUE_WORD0", head("measure", 0x632))
    wr_timed(s, "QUEUE_WORD7", 0)
    s.ring(22 + 3, RECORD_TIMEOUT)
    bench.expect_plain("measure", "ABORTED", 0x630)
    bench.expect_plain("measure", "FLUSHED", 0x631)
    expect_abort(bench, 0x6AC)
    s.idle(100)
    s.rd("STATUS", 0x1, 0x0F)
    s.rd("RING_WR", 25)
    s.wr("QUEUE_WORD0", head("abort", 0x6AD))
    s.wr("QUEUE_WORD7", 0)
    s.ring(27, RECORD_TIMEOUT)
    bench.expect_plain("measure", "ABORTED", 0x632)
    expect_abort(bench, 0x6AD)
    s.rd("QUEUE_STATUS", queue_level(0), QUEUE_MASK)

    s.comment("aborts swept across the cycle in which a measure reaches its bits")
    abort_sweep(bench, build_dir)
    return finish(bench, build_dir)


# Abort lines from the line of the ending bit's samples. The end condition
# is met a pipeline latency after that line, which the interface does not
# give, so a coarse span finds it and a span of single cycles crosses it.
SWEEP_COARSE = (150, 200, 400, 450)
SWEEP_FINE = tuple(range(280, 304))


# A PRBS7 measure of half the checked bits of a gate, with its model and the
# line of its ending bit's samples
def measure_end(bench, times, info):
    checked = bench.checked_per_gate("prbs7", "epr4", [info])[0]
    bits = checked // 2
    model = bench.measure_model("prbs7", "epr4", bits, [info])
    probe = checker.Measure(bench.setup, "prbs7", "epr4", 0)
    probe.gate(bench.detected(info))
    first_checked = info.data_bit + (probe.counter("BITS") - checked)
    return bits, model, int(times[first_checked + bits - 1] // channel.LANES)


def abort_sweep(bench, build_dir):
    s = bench.script
    offsets = sorted(SWEEP_COARSE + SWEEP_FINE)
    infos = [bench.gate("prbs7", samples=4300, gap_cycles=1200) for _ in offsets]
    times = bench.track.bit_times()
    plan = []
    values = bench.channel_registers()
    values.update(bench.checker_registers())
    s.setup(values)
    s.wr("CONTROL", 1)
    s.play()
    for k, (offset, info) in enumerate(zip(offsets, infos)):
        bits, model, end_line = measure_end(bench, times, info)
        cookie = 0x640 + k
        if k:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES // 3)
        bench.push_measure("prbs7", "epr4", bits, cookie=cookie, commit=k == 0)
        s.wr("QUEUE_WORD0", scr.descriptor("abort", cookie=0x6C0 + k)[0])
        s.wait_line(end_line + offset)
        wr_timed(s, "QUEUE_WORD7", 0)
        s.ring(27 + 2 * k + 2, RECORD_TIMEOUT)
        s.wr("RING_RD", 27 + 2 * k)
        number = s.next_record()
        s.rec(number, 0, 1 | (cookie << 16), 0xFFFF00FF)
        s.dump_memory(scr.RING_BASE + (number % s.ring_slots) * scr.RECORD_BYTES, 64,
                      f"record_{k}.dump")
        expect_abort(bench, 0x6C0 + k)
        plan.append({"offset": offset, "bits": bits,
                     "counters": [int(c) for c in model.counters]})
    s.wait_play()
    with open(os.path.join(build_dir, "sweep.json"), "w") as handle:
        json.dump(plan, handle)
    open(os.path.join(build_dir, "check"), "w").close()
    bench.notes["sweep_offsets"] = f"{offsets[0]} to {offsets[-1]}"


@check("push_abort_timing")
def check_abort_sweep(gen_dir, run_dir):
    """DONE with the model's counters up to some abort line, ABORTED from the next on."""
    errors = []
    with open(os.path.join(gen_dir, "sweep.json")) as handle:
        plan = json.load(handle)
    outcomes = []
    for k, entry in enumerate(plan):
        record = scr.read_image(os.path.join(run_dir, f"record_{k}.dump"))
        status = (record[0] >> 8) & 0xFF
        counters = [record[4 + 2 * i] | ((record[5 + 2 * i] & 0xFFFF) << 32)
                    for i in range(checker.COUNTERS)]
        checked = counters[checker.COUNTER["CHECKED"]]
        if status == checker.STATUS["DONE"]:
            for i, name in enumerate(checker.COUNTER_NAMES):
                if name != "MSE" and counters[i] != entry["counters"][i]:
                    errors.append(f"abort at +{entry['offset']}: DONE with {name} "
                                  f"{counters[i]}, model {entry['counters'][i]}")
        elif status == checker.STATUS["ABORTED"]:
            if checked > entry["bits"]:
                errors.append(f"abort at +{entry['offset']}: ABORTED with CHECKED {checked} "
                              f"above bits {entry['bits']}")
        else:
            errors.append(f"abort at +{entry['offset']}: status {status}")
        outcomes.append((entry["offset"], status))
    print("check_case: abort line and status " +
          " ".join(f"+{offset}:{status}" for offset, status in outcomes))
    statuses = [status for _, status in outcomes]
    aborted = checker.STATUS["ABORTED"]
    done = checker.STATUS["DONE"]
    if aborted not in statuses or done not in statuses:
        errors.append("the sweep did not cross the end of the measure")
    else:
        last_aborted = max(k for k, status in enumerate(statuses) if status == aborted)
        first_done = min(k for k, status in enumerate(statuses) if status == done)
        if first_done < last_aborted:
            errors.append("an abort ended a measure that an earlier abort line left DONE")
    return errors


# ---------------------------------------------------------------------------
# Pushes and aborts against a pop
# ---------------------------------------------------------------------------
# A 64-slot ring reads full with RING_WR at zero and RING_RD at RING_FULL.
RING_FULL = 0xFFC0
POP_GAPS = tuple(range(2, 49))
POP_SWEEPS = (
    ("abort_measure", "abort", "measure", "QUEUE_STATUS", 1),
    ("abort_invalid", "abort", "invalid", "QUEUE_STATUS", 1),
    ("abort_measure_at_w", "abort", "measure", "QUEUE_STATUS", 0),
    ("abort_status", "abort", "measure", "STATUS", 1),
    ("push_full", "push", "measure", "QUEUE_STATUS", 1),
)
POP_CAUSE = 3


def wr_rd_at(s, gap, address, value, read_address, offset, file):
    s.add("wr_rd_at", scr.hex_word(gap), scr.hex_word(address_of(address)),
          scr.hex_word(value, 32), scr.hex_word(address_of(read_address)), scr.hex_word(offset),
          file)


def pop_head(head, cookie):
    if head == "invalid":
        return scr.descriptor("measure", [7], cookie=cookie)
    return scr.descriptor("measure", scr.measure_words("prbs7", "epr4", 0), cookie=cookie)


def pop_point(s, sweep, gap, cookie):
    """A record waits for ring space, the head of the queue waits behind it.

    The RING_RD write at cycle r lets the record go, and the head is popped
    a fixed number of cycles later. The abort or push is written at r + gap.
    """
    name, request, head, register, offset = sweep
    count = 16 if request == "push" else 1
    records = count + 3 if request == "push" else 3
    written = count + 2 if request == "push" else 3

    s.reset(2)
    s.idle(2)
    s.forget(scr.RING_BASE, 64 * scr.RECORD_BYTES)
    s.record_ring(64)
    s.wr("RING_RD", RING_FULL)

    s.push(scr.descriptor(0, cookie=cookie))
    s.idle(64)
    s.rd("STATUS", 0x40, 0x40)
    for k in range(count):
        s.push(pop_head(head, cookie + 1 + k))
    s.rd("QUEUE_STATUS", queue_level(count), QUEUE_MASK)

    if request == "abort":
        s.wr("QUEUE_WORD0", scr.descriptor("abort", cookie=cookie + 0x80)[0])
    else:
        s.wr("QUEUE_WORD0", pop_head(head, cookie + 0x40)[0])
    wr_timed(s, "RING_RD", RING_FULL + 1)
    wr_rd_at(s, gap, "QUEUE_WORD7", 0, register, offset, f"pop_{name}.txt")
    if request == "push":
        s.wr("QUEUE_WORD0", scr.descriptor("abort", cookie=cookie + 0x80)[0])
        wr_rd_at(s, 60, "QUEUE_WORD7", 0, "IRQ_STATUS", 0, f"pop_{name}_irq.txt")

    s.wr("RING_RD", 1)
    s.ring(written, RECORD_TIMEOUT)
    s.idle(400)
    s.expect_head(0, 0, "DESC_ERROR", cookie, flags=1 << 8)
    if request == "abort":
        s.expect_head(2, "abort", "DONE", cookie + 0x80)
    else:
        s.expect_head(1, "measure", "ABORTED", cookie + 1)
        for k in range(1, count):
            s.expect_head(1 + k, "measure", "FLUSHED", cookie + 1 + k)
    s.dump_memory(scr.RING_BASE, 64 * records, f"pop_{name}_{gap}.dump")


@test
def push_pop_timing(build_dir):
    """Aborts and pushes swept cycle by cycle across the pop of the queue's head.

    The pop follows a RING_RD write that frees the slot a record waits for.
    A read of QUEUE_STATUS in cycle w + 1 of each sweep point shows whether
    the head was popped by cycle w, and so places the pop in every point.
    """
    bench = Bench()
    s = bench.script
    s.timeout(4000000)
    s.add("axi_b_delay", 0)
    plan = []
    for number, sweep in enumerate(POP_SWEEPS):
        s.comment(f"sweep {sweep[0]}")
        for gap in POP_GAPS:
            pop_point(s, sweep, gap, 0x1000 * (number + 1))
        plan.append({"name": sweep[0], "request": sweep[1], "head": sweep[2],
                     "register": sweep[3], "offset": sweep[4], "gaps": list(POP_GAPS),
                     "cookie": 0x1000 * (number + 1)})
    with open(os.path.join(build_dir, "pop_plan.json"), "w") as handle:
        json.dump(plan, handle)
    open(os.path.join(build_dir, "check"), "w").close()
    bench.notes["pop_gaps"] = f"{POP_GAPS[0]} to {POP_GAPS[-1]}"
    return finish(bench, build_dir)


def read_lines(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def read_errors(lines, name):
    """Lines of wr_rd_at whose read was not answered OKAY."""
    return [f"{name}: read of the write at cycle {line[1]} answered {line[4]}"
            for line in lines if int(line[4]) != scr.OKAY]


def record_words(image, number):
    return image[64 * number:64 * (number + 1)]


def judge_record(errors, where, record, opcode, status, cookie, number, cause=0):
    if record is None or any(word is None for word in record):
        errors.append(f"{where}: record {number} not written whole")
        return
    seen_status = (record[0] >> 8) & 0xFF
    head = scr.OPCODE[opcode] | (checker.STATUS[status] << 8) | (cookie << 16)
    if record[0] != head:
        errors.append(f"{where}: record {number} head {record[0]:08x} ({seen_status}), "
                      f"expected {head:08x} ({status})")
    if record[1] & 0xF07 != cause << 8:
        errors.append(f"{where}: record {number} FLAGS {record[1]:08x}, cause {cause} expected")
    if record[2] & 0xFFFF != number:
        errors.append(f"{where}: record {number} SEQUENCE {record[2]}")
    if any(record[4:56]):
        errors.append(f"{where}: record {number} has nonzero counters")


def pop_cycle(errors, entry, lines, before):
    """Gap at which the read in cycle w + 1 first shows the pop, from each point's read."""
    popped = []
    for gap, line in zip(entry["gaps"], lines):
        value = int(line[3], 16) & QUEUE_MASK
        if value not in (queue_level(before), queue_level(before - 1)):
            errors.append(f"{entry['name']} gap {gap}: QUEUE_STATUS {value:03x}, expected "
                          f"{queue_level(before):03x} or {queue_level(before - 1):03x}")
        popped.append(value == queue_level(before - 1))
    if True not in popped or not any(not p for p in popped):
        errors.append(f"{entry['name']}: the sweep did not cross the pop")
        return None
    first = popped.index(True)
    if not all(popped[first:]):
        errors.append(f"{entry['name']}: the pop moves between sweep points")
        return None
    return entry["gaps"][first]


@check("push_pop_timing")
def check_pop_sweeps(gen_dir, run_dir):
    """Each outcome against the cycle of the pop, placed by the reads of its sweep.

    A pop in cycle w or w + 1 of an abort leaves the head to its validation
    result (DESC_ERROR) or ABORTED, a later pop finds it FLUSHED. A push is
    judged against the fill level before a pop in cycle w or w + 1.
    """
    errors = []
    with open(os.path.join(gen_dir, "pop_plan.json")) as handle:
        plan = json.load(handle)
    reference = None
    summary = []
    for entry in plan:
        name = entry["name"]
        path = os.path.join(run_dir, f"pop_{name}.txt")
        if not os.path.exists(path):
            errors.append(f"{name}: no reads in {path}")
            continue
        lines = read_lines(path)
        errors += read_errors(lines, name)
        if len(lines) != len(entry["gaps"]):
            errors.append(f"{name}: {len(lines)} points ran of {len(entry['gaps'])}")
            continue
        before = 16 if entry["request"] == "push" else 1

        # Pop cycle from the gap, w' being the RING_RD write
        if entry["register"] == "QUEUE_STATUS" and entry["offset"] == 1:
            pop_gap = pop_cycle(errors, entry, lines, before)
            if pop_gap is None:
                continue
            if entry["request"] == "abort" and entry["head"] == "measure":
                reference = pop_gap
        elif reference is None:
            errors.append(f"{name}: no pop cycle from an earlier sweep")
            continue
        else:
            pop_gap = reference
        summary.append(f"{name} pop at w' + {pop_gap}")

        irq_lines = []
        if entry["request"] == "push":
            irq_path = os.path.join(run_dir, f"pop_{name}_irq.txt")
            irq_lines = read_lines(irq_path) if os.path.exists(irq_path) else []
            if len(irq_lines) != len(entry["gaps"]):
                errors.append(f"{name}: {len(irq_lines)} IRQ_STATUS reads")
                irq_lines = []

        armed = []
        for k, (gap, line) in enumerate(zip(entry["gaps"], lines)):
            where = f"{name} gap {gap} (pop in w + {pop_gap - gap})"
            response = int(line[2])
            value = int(line[3], 16)
            image_path = os.path.join(run_dir, f"pop_{name}_{gap}.dump")
            if not os.path.exists(image_path):
                errors.append(f"{where}: no record dump")
                continue
            image = scr.read_image(image_path)
            cookie = entry["cookie"]

            # Reads in cycle w or w + 1 show the state before the request
            if entry["register"] == "QUEUE_STATUS" and entry["offset"] == 0:
                popped = (value & QUEUE_MASK) == queue_level(before - 1)
                if (value & QUEUE_MASK) not in (queue_level(before), queue_level(before - 1)):
                    errors.append(f"{where}: QUEUE_STATUS {value & QUEUE_MASK:03x} in cycle w")
                elif popped != (gap >= pop_gap + 1):
                    errors.append(f"{where}: QUEUE_STATUS {value & QUEUE_MASK:03x} in cycle w")
            if entry["register"] == "STATUS":
                if value & 0x9E:
                    errors.append(f"{where}: STATUS {value:02x} in cycle w + 1")
                if value & 0x1 and gap < pop_gap:
                    errors.append(f"{where}: PRIMARY_BUSY in cycle w + 1 before the pop")
                armed.append(bool(value & 0x1))

            if entry["request"] == "abort":
                if response != scr.OKAY:
                    errors.append(f"{where}: abort answered {response}")
                kept = pop_gap - gap <= 1
                if not kept:
                    status, cause = "FLUSHED", 0
                elif entry["head"] == "invalid":
                    status, cause = "DESC_ERROR", POP_CAUSE
                else:
                    status, cause = "ABORTED", 0
                judge_record(errors, where, record_words(image, 1), "measure", status,
                             cookie + 1, 1, cause)
            else:
                accepted = pop_gap - gap <= -1
                if response != (scr.OKAY if accepted else scr.SLVERR):
                    errors.append(f"{where}: push answered {response}, "
                                  f"{'OKAY' if accepted else 'SLVERR'} expected")
                if irq_lines:
                    overflow = bool(int(irq_lines[k][3], 16) & 0x2)
                    if overflow == accepted:
                        errors.append(f"{where}: QUEUE_OVERFLOW {int(overflow)}")
                last = 17
                if accepted:
                    judge_record(errors, where, record_words(image, 17), "measure", "FLUSHED",
                                 cookie + 0x40, 17)
                    last = 18
                judge_record(errors, where, record_words(image, last), "abort", "DONE",
                             cookie + 0x80, last)
                if not accepted and any(word is not None for word in record_words(image, 18)):
                    errors.append(f"{where}: a record after the abort's own")
        if armed:
            if True in armed:
                first = armed.index(True)
                if not all(armed[first:]):
                    errors.append(f"{name}: PRIMARY_BUSY not monotonic over the sweep")
                summary.append(f"{name} PRIMARY_BUSY from w' + {entry['gaps'][first]}")
            else:
                errors.append(f"{name}: PRIMARY_BUSY never seen in cycle w + 1")
    print("check_case: " + ", ".join(summary))
    return errors


# ---------------------------------------------------------------------------
# Aborts against the end of a scope or a histogram
# ---------------------------------------------------------------------------
HISTO_BASE = 0x22_0000_0000
END_LEAD = 40
END_SWEEPS = {
    # kind: client, base, window, region size, bytes written, gaps
    "scope": (CAPTURE_CLIENT, CAPTURE_BASE, 0x10000, 0x100, 32, tuple(range(2, 101))),
    "histo": (data.HISTO_CLIENT, HISTO_BASE, 0x20000, 0x400, data.HISTO_BYTES,
              tuple(range(2, 241))),
}
END_BUSY = {"scope": 0x2, "histo": 0x8}

# Last burst of a command: offset in the region, AW handshake after E. The
# scope's 32-byte drain window ends short of a 256-byte boundary and of its
# region, so its one burst waits for the close.
LAST_BURST = {"scope": (0x000, 3), "histo": (0x300, 1)}


def end_point(s, kind, info, gap, region, cookie):
    """Abort at x + gap, x a timed write a fixed number of cycles before the gate edge."""
    size = END_SWEEPS[kind][3]
    if kind == "scope":
        s.push(data.scope_descriptor("adc", "rise", 8, 8, offset=region, length=size,
                                     cookie=cookie))
        edge = info.rise_cycle
    else:
        s.push(data.histo_descriptor("adc", 1, offset=region, length=size, cookie=cookie))
        edge = info.fall_cycle
    s.wr("QUEUE_WORD0", scr.descriptor("abort", cookie=cookie + 0x800)[0])
    s.wait_line(edge - END_LEAD)
    wr_timed(s, "IRQ_ENABLE", 0)
    wr_rd_at(s, gap, "QUEUE_WORD7", 0, "STATUS", 1, f"end_{kind}.txt")


@test
def abort_end_timing(build_dir):
    """Aborts swept cycle by cycle across the end of a scope and of a histogram.

    A scope on the ADC probe triggers on a gate rise and drains two beats in
    one burst. A histogram of the ADC over one gate writes its bins in four
    bursts after the gate falls. The AXI4 handshakes are logged, so the check
    finds the end of each command from the AW of its last burst.
    """
    bench = Bench()
    s = bench.script
    infos = {kind: [bench.gate("prbs7", samples=600, gap_cycles=700) for _ in sweep[5]]
             for kind, sweep in END_SWEEPS.items()}
    s.timeout(infos["histo"][-1].fall_cycle + 200000)
    s.record_ring(64)
    for client, base, window, _, _, _ in END_SWEEPS.values():
        data.window_writes(s, client, base, window)
    s.add("axi_b_delay", 0)
    s.add("bus_log", "end_bus.txt")
    s.play()
    plan = []
    number = 0
    previous = None
    for kind, (_, base, window, size, _, gaps) in END_SWEEPS.items():
        s.comment(f"aborts across the end of a {kind}")
        for k, (gap, info) in enumerate(zip(gaps, infos[kind])):
            cookie = (0x1000 if kind == "scope" else 0x2000) + k
            region = (k % (window // size)) * size
            if previous is not None:
                s.wait_line(previous.fall_cycle + 100)
            end_point(s, kind, info, gap, region, cookie)
            s.ring(number + 2, RECORD_TIMEOUT)
            s.expect_head(number + 1, "abort", "DONE", cookie + 0x800)
            s.dump_memory(scr.RING_BASE + (number % 64) * scr.RECORD_BYTES, 64,
                          f"end_{kind}_{gap}.dump")
            s.wr("RING_RD", number + 2)
            plan.append({"kind": kind, "gap": gap, "cookie": cookie, "record": number,
                         "region": base + region, "rise": info.rise_cycle,
                         "edge": info.rise_cycle if kind == "scope" else info.fall_cycle,
                         "samples": channel.LANES * (info.fall_cycle - info.rise_cycle)})
            number += 2
            previous = info
    s.add("bus_log_stop")
    s.wait_play()
    with open(os.path.join(build_dir, "end_plan.json"), "w") as handle:
        json.dump(plan, handle)
    open(os.path.join(build_dir, "check"), "w").close()
    for kind, sweep in END_SWEEPS.items():
        bench.notes[f"{kind}_gaps"] = f"{sweep[5][0]} to {sweep[5][-1]}"
    return finish(bench, build_dir)


def cycle_of(name, offset):
    return f"{name} {'-' if offset < 0 else '+'} {abs(offset)}"


def bus_log(path):
    """Bursts of a handshake log as [AW cycle, address, beats, B cycle], and the cycle of line 0.

    Each log line gives the lines read before its edge, so stimulus line L
    is sampled by the instance in cycle L plus the returned value.
    """
    bursts = []
    responses = 0
    origins = set()
    for fields in read_lines(path):
        origins.add(int(fields[1]) - int(fields[2]) + 1)
        if fields[0] == "aw":
            bursts.append([int(fields[1]), int(fields[3], 16), int(fields[4]), None])
        elif fields[0] == "b":
            if responses >= len(bursts):
                raise ValueError(f"B at cycle {fields[1]} before its AW")
            bursts[responses][3] = int(fields[1])
            responses += 1
    if len(origins) != 1:
        raise ValueError(f"stimulus lines at {len(origins)} offsets from the cycle count")
    return bursts, origins.pop()


def judge_scope(errors, where, record, point, end, rise):
    write, own = point["write"], point["own"]
    results = record[59:64]
    if record[0] >> 8 & 0xFF == checker.STATUS["DONE"]:
        if results != [8, 8, 0, 0, 0]:
            errors.append(f"{where}: DONE record results {results}, expected [8, 8, 0, 0, 0]")
        if record[58] != 2 * (results[0] + results[1]):
            errors.append(f"{where}: DONE with LENGTH {record[58]} and {results[0]} + "
                          f"{results[1]} samples")
        return None

    late = [burst[0] - write for burst in own if burst[0] >= write + 1]
    if late:
        errors.append(f"{where}: ABORTED, and its burst was issued in cycle w + {late[0]}")
    if results not in ([0, 0, 0, 0, 0], [8, 8, 0, 0, 0]):
        errors.append(f"{where}: ABORTED record results {results}")
        return None
    frozen = results[0] != 0
    if frozen and write + 1 < rise:
        errors.append(f"{where}: drain window {results[0]} + {results[1]}, but the gate rise "
                      f"was sampled only in cycle {cycle_of('w', rise - write)}")
    if not frozen and write + 1 >= end - 1:
        errors.append(f"{where}: drain window 0 + 0, but the DMA took its last beat in "
                      f"cycle {cycle_of('w', end - 1 - write)}")
    return frozen


def judge_histo(errors, where, record, point, full_samples):
    write, own = point["write"], point["own"]
    results = record[59:64]
    if record[0] >> 8 & 0xFF == checker.STATUS["DONE"]:
        if results != [full_samples, 0, 1, 0, 0]:
            errors.append(f"{where}: DONE record results {results}, expected "
                          f"[{full_samples}, 0, 1, 0, 0]")
        return

    late = [burst[0] - write for burst in own if burst[0] > write + 1]
    if late:
        errors.append(f"{where}: ABORTED, and a burst was issued in cycle w + {late[0]}")
    if results[1:] != [0, 1, 0, 0] or results[0] > full_samples:
        errors.append(f"{where}: ABORTED record results {results}")
    elif own and results[0] != full_samples:
        errors.append(f"{where}: {results[0]} samples counted of {full_samples}, although "
                      f"the readout had begun")


@check("abort_end_timing")
def check_end_sweeps(gen_dir, run_dir):
    """Outcome of each abort against the cycle E in which the command meets its end.

    E follows from the AW handshake of the command's last burst. An abort
    that reaches the unit (cycle w + 1) in cycle E - 1 or earlier must end
    the command ABORTED and one from cycle E on leaves it DONE.
    """
    errors = []
    with open(os.path.join(gen_dir, "end_plan.json")) as handle:
        plan = json.load(handle)
    try:
        bursts, origin = bus_log(os.path.join(run_dir, "end_bus.txt"))
        lines = {kind: read_lines(os.path.join(run_dir, f"end_{kind}.txt"))
                 for kind in END_SWEEPS}
    except (OSError, ValueError) as error:
        return [f"cannot read the run's logs: {error}"]

    for kind, sweep in END_SWEEPS.items():
        size, full = sweep[3], sweep[4]
        last_offset, aw_delay = LAST_BURST[kind]
        errors += read_errors(lines[kind], kind)
        entries = [entry for entry in plan if entry["kind"] == kind]
        if len(lines[kind]) != len(entries):
            errors.append(f"{kind}: {len(lines[kind])} aborts ran of {len(entries)}")
            continue

        # Bursts of each point, between its start write x and the next one
        points = []
        starts = [int(line[1]) - entry["gap"] for entry, line in zip(entries, lines[kind])]
        for k, (entry, line) in enumerate(zip(entries, lines[kind])):
            start = starts[k]
            stop = starts[k + 1] if k + 1 < len(starts) else float("inf")
            slot = scr.RING_BASE + (entry["record"] % 64) * scr.RECORD_BYTES
            points.append({
                "entry": entry,
                "write": int(line[1]),
                "status": int(line[3], 16),
                "edge": origin + entry["edge"],
                "own": [b for b in bursts if entry["region"] <= b[1] < entry["region"] + size
                        and start < b[0] < stop],
                "records": [b for b in bursts if b[1] == slot and start < b[0] < stop],
            })

        # E from the last burst, as an offset from the gate edge
        offsets = set()
        for point in points:
            for burst in point["own"]:
                if burst[1] == point["entry"]["region"] + last_offset:
                    offsets.add(burst[0] - aw_delay - point["edge"])
        if len(offsets) != 1:
            errors.append(f"{kind}: E at gate edge + {sorted(offsets)}, not one offset")
            continue
        end_offset = offsets.pop()

        reached = set()
        aborted_frozen = []
        counts = {"DONE": 0, "ABORTED": 0}
        for point in points:
            entry, write = point["entry"], point["write"]
            end = point["edge"] + end_offset
            reached.add(write + 1 - end)
            where = f"{kind} gap {entry['gap']} (w + 1 = {cycle_of('E', write + 1 - end)})"
            path = os.path.join(run_dir, f"end_{kind}_{entry['gap']}.dump")
            record = scr.read_image(path) if os.path.exists(path) else [None]
            if any(word is None for word in record):
                errors.append(f"{where}: record not written whole")
                continue

            # Record head, flags, length and issue
            status = record[0] >> 8 & 0xFF
            expected = "DONE" if write + 1 >= end else "ABORTED"
            counts[expected] += 1
            if status != checker.STATUS[expected]:
                errors.append(f"{where}: status {status}, {expected} expected")
            if record[0] & 0xFFFF00FF != (entry["cookie"] << 16) | scr.OPCODE[kind]:
                errors.append(f"{where}: record head {record[0]:08x}")
            if record[1] & 0xF07 or any(record[3:56]):
                errors.append(f"{where}: record FLAGS or counters nonzero")
            written = 16 * sum(burst[2] for burst in point["own"])
            address = record[56] | ((record[57] & 0xFF) << 32)
            if record[58] != written or (written and address != entry["region"]):
                errors.append(f"{where}: record LENGTH {record[58]} ADDRESS {address:x}, "
                              f"{written} bytes written from {entry['region']:x}")
            if status == checker.STATUS["DONE"] and written != full:
                errors.append(f"{where}: DONE with {written} bytes written")
            if not point["records"]:
                errors.append(f"{where}: no record burst")
            elif point["own"] and point["records"][0][0] <= max(b[3] for b in point["own"]):
                errors.append(f"{where}: record issued before the last data response")
            elif status == checker.STATUS["ABORTED"] and point["records"][0][0] <= write + 1:
                errors.append(f"{where}: ABORTED, but its record was issued in cycle "
                              f"{cycle_of('w', point['records'][0][0] - write)}")

            # Results and bursts after the abort
            if kind == "scope":
                frozen = judge_scope(errors, where, record, point, end,
                                     origin + entry["rise"])
                if frozen is not None:
                    aborted_frozen.append((write + 1 - end, frozen))
            else:
                judge_histo(errors, where, record, point, entry["samples"])

            # STATUS in cycle w + 1 is the state before the abort
            if expected == "ABORTED" and not point["status"] & END_BUSY[kind]:
                errors.append(f"{where}: busy bit clear in cycle w + 1")
            if point["status"] & 0x8F & ~END_BUSY[kind]:
                errors.append(f"{where}: STATUS {point['status']:02x} in cycle w + 1")

        if not {-1, 0} <= reached:
            errors.append(f"{kind}: no abort reaches the unit in cycle E - 1 and in cycle E")
        summary = (f"check_case: {kind} E at gate edge + {end_offset}, last AW at E + {aw_delay}, "
                   f"{counts['ABORTED']} ABORTED and {counts['DONE']} DONE expected")
        if aborted_frozen:
            frozen = [cycle for cycle, flag in aborted_frozen if flag]
            if frozen and not all(flag for cycle, flag in aborted_frozen if cycle > frozen[0]):
                errors.append(f"{kind}: the drain window of an aborted scope is lost again "
                              f"after w + 1 = {cycle_of('E', frozen[0])}")
            if frozen:
                summary += (f", drain window in ABORTED records from "
                            f"w + 1 = {cycle_of('E', frozen[0])}")
        print(summary)
    return errors


# ---------------------------------------------------------------------------
# Aborts against the end of a measure
# ---------------------------------------------------------------------------
MEASURE_LEAD = 10
MEASURE_CLOSE = tuple(range(286, 299))


@test
def abort_measure_end(build_dir):
    """Aborts swept across the cycle in which a measure reaches its bits.

    Every abort of the first sweep comes with a read of CHECKED in cycle
    w + 2, which counts the increments up to cycle w + 1. The measure must
    end DONE exactly when that read has reached its bits. A second sweep
    near the end reads CHECKED in cycle w + 1, where bits reached means DONE.
    """
    bench = Bench()
    s = bench.script
    points = [(offset, 2) for offset in sorted(SWEEP_COARSE + SWEEP_FINE)]
    points += [(offset, 1) for offset in MEASURE_CLOSE]
    infos = [bench.gate("prbs7", samples=4300, gap_cycles=1200) for _ in points]
    times = bench.track.bit_times()
    s.timeout(infos[-1].fall_cycle + 200000)
    s.record_ring(64)
    values = bench.channel_registers()
    values.update(bench.checker_registers())
    s.setup(values)
    s.wr("CONTROL", 1)
    s.play()
    plan = []
    checked_low = scr.REG["COUNTER0"] + 8 * checker.COUNTER["CHECKED"]
    for k, ((offset, read), info) in enumerate(zip(points, infos)):
        bits, model, end_line = measure_end(bench, times, info)
        cookie = 0x300 + k
        if k:
            s.wait_line(infos[k - 1].fall_cycle + DRAIN_CYCLES // 3)
        bench.push_measure("prbs7", "epr4", bits, cookie=cookie, commit=k == 0)
        s.wr("QUEUE_WORD0", scr.descriptor("abort", cookie=0x380 + k)[0])
        s.wait_line(end_line + offset - MEASURE_LEAD)
        wr_timed(s, "IRQ_ENABLE", 0)
        wr_rd_at(s, MEASURE_LEAD, "QUEUE_WORD7", 0, checked_low, read, "measure_end.txt")
        s.ring(2 * k + 2, RECORD_TIMEOUT)
        s.expect_head(2 * k + 1, "abort", "DONE", 0x380 + k)
        s.dump_memory(scr.RING_BASE + (2 * k % 64) * scr.RECORD_BYTES, 64,
                      f"measure_end_{k}.dump")
        s.wr("RING_RD", 2 * k + 2)
        plan.append({"offset": offset, "read": read, "bits": bits, "cookie": cookie,
                     "counters": [int(c) for c in model.counters]})
    s.wait_play()
    with open(os.path.join(build_dir, "measure_plan.json"), "w") as handle:
        json.dump(plan, handle)
    open(os.path.join(build_dir, "check"), "w").close()
    bench.notes["measure_points"] = len(points)
    return finish(bench, build_dir)


@check("abort_measure_end")
def check_measure_end(gen_dir, run_dir):
    """DONE with the model's counters where CHECKED read in w + 2 holds the bits.

    A read in cycle w + 1 that holds the bits also asks for DONE, and one
    that does not leaves the outcome open.
    """
    errors = []
    with open(os.path.join(gen_dir, "measure_plan.json")) as handle:
        plan = json.load(handle)
    try:
        lines = read_lines(os.path.join(run_dir, "measure_end.txt"))
    except OSError as error:
        return [f"cannot read the run's log: {error}"]
    if len(lines) != len(plan):
        return [f"{len(lines)} aborts ran of {len(plan)}"]
    errors += read_errors(lines, "measure")
    outcomes = []
    for k, (entry, line) in enumerate(zip(plan, lines)):
        where = f"abort at +{entry['offset']} read in w + {entry['read']}"
        seen = int(line[3], 16)
        image = scr.read_image(os.path.join(run_dir, f"measure_end_{k}.dump"))
        if any(word is None for word in image):
            errors.append(f"{where}: record not written whole")
            continue
        status = (image[0] >> 8) & 0xFF
        counters = [image[4 + 2 * i] | ((image[5 + 2 * i] & 0xFFFF) << 32)
                    for i in range(checker.COUNTERS)]
        checked = counters[checker.COUNTER["CHECKED"]]
        if image[0] & 0xFFFF00FF != (entry["cookie"] << 16) | scr.OPCODE["measure"]:
            errors.append(f"{where}: record head {image[0]:08x}")
        if seen > entry["bits"]:
            errors.append(f"{where}: CHECKED {seen}, above bits {entry['bits']}")
        elif seen == entry["bits"]:
            if status != checker.STATUS["DONE"]:
                errors.append(f"{where}: status {status}, but CHECKED reached bits "
                              f"{entry['bits']} by cycle w + {entry['read'] - 1}")
            for i, name in enumerate(checker.COUNTER_NAMES):
                if name != "MSE" and counters[i] != entry["counters"][i]:
                    errors.append(f"{where}: DONE with {name} {counters[i]}, "
                                  f"model {entry['counters'][i]}")
        elif entry["read"] == 2:
            if status != checker.STATUS["ABORTED"]:
                errors.append(f"{where}: status {status}, but CHECKED was {seen} of "
                              f"{entry['bits']}")
            if not seen <= checked <= entry["bits"]:
                errors.append(f"{where}: ABORTED with CHECKED {checked}, {seen} read")
        outcomes.append(f"+{entry['offset']}/{entry['read']}:{status}:{entry['bits'] - seen}")
    print("check_case: offset/read cycle, status and bits missing at the read "
          + " ".join(outcomes))
    statuses = [outcome.split(":")[1] for outcome in outcomes]
    if "0" not in statuses or "1" not in statuses:
        errors.append("the sweep did not cross the end of the measure")
    return errors


# ---------------------------------------------------------------------------
# Low-SNR gear
# ---------------------------------------------------------------------------
@test
def gear_end(build_dir):
    """TR_GEAR read back under its mask, and measures with gear_end 64, 4000 and 0.

    Each measure commits its own gear_end and must give the model's exact
    counts, so the gear ending early or late in the gate costs no bit. The
    gates of gear_end 4000 carry more noise and run 3,000 T past its end.
    """
    bench = Bench(rate=3.0, pw50=2.5, freq_offset=0.001)
    s = bench.script
    plan = ((64, 3, 4300, None), (4000, 2, 7000, 1.5), (0, 1, 4300, None))
    infos = []
    for gear, gates, samples, noise in plan:
        infos.append([bench.gate("prbs15", samples=samples, gap_cycles=1500, noise_rms=noise)
                      for _ in range(gates)])
    s.timeout(infos[-1][-1].fall_cycle + 200000)

    s.comment("reset value and mask")
    s.rd("TR_GEAR", 0x400)
    for value in (0xFFFFFFFF, 0x12345678, 0xABCD0000, 0, 64, 4000):
        s.wr("TR_GEAR", value)
        s.rd("TR_GEAR", value & 0xFFFF)
    s.wr("TR_GEAR", 0x400)

    for k, ((gear, _, _, _), group) in enumerate(zip(plan, infos)):
        per_gate = bench.checked_per_gate("prbs15", "epr4", group)
        bits = sum(per_gate[:-1]) + per_gate[-1] * 3 // 4
        model = bench.measure_model("prbs15", "epr4", bits, group)
        s.comment(f"measure with gear_end {gear}")
        if k == 0:
            bench.start(extra={"TR_GEAR": gear})
            s.play()
        else:
            s.wait_line(infos[k - 1][-1].fall_cycle + DRAIN_CYCLES)
            s.wr("TR_GEAR", gear)
            s.wr("CONTROL", 1)
        s.rd("TR_GEAR", gear)
        bench.push_measure("prbs15", "epr4", bits, cookie=0x700 + k, commit=True)
        s.ring(k + 1, group[-1].fall_cycle + RECORD_TIMEOUT)
        bench.expect_measure(model, 0x700 + k, "DONE")
        s.rd("CONTROL", 0)
        bench.notes[f"gear_{gear}"] = f"bits {bits} errors {model.counter('ERRORS')}"
    s.wait_play()
    return finish(bench, build_dir)
