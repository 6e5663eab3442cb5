# ---------------------------------------------------------------------------
# cases_data.py  Top-level tests of the scope, stream and histogram
# ---------------------------------------------------------------------------

import os

import numpy as np

import channel
import checker
import data
import script as scr
from bench import Bench, RECORD_TIMEOUT
from cases import check, expect_abort, finish, test, test_table

STREAM_BASE = 0x30_0000_0000
CAPTURE_BASE = 0x31_0000_0000
HISTO_BASE = 0x32_0000_0000
STREAM_WINDOW = 0x0010_0000
CAPTURE_WINDOW = 0x0002_0000
HISTO_WINDOW = 0x0000_1000
DEFAULTS_RESET = 0x13
GATE_BITS = 4096
LONG_GATE_BITS = 1_000_100
FLIPS = (700, 1900, 3100)
STREAM_PREAMBLE = 320
IRQ_TRUNCATED = 1 << 4
IRQ_OVERRUN = 1 << 5


# ---------------------------------------------------------------------------
# Memory image commands
# ---------------------------------------------------------------------------
@test
def memory_images(build_dir):
    """A record in memory through mem, memrange, dump, nowrite and forget."""
    bench = Bench()
    s = bench.script
    s.timeout(100000)
    s.record_ring(4)
    s.push(scr.descriptor(0, cookie=0x0C0D))
    s.ring(1, RECORD_TIMEOUT)
    head = 0 | (checker.STATUS["DESC_ERROR"] << 8) | (0x0C0D << 16)
    words = [head, 1 << 8, 0] + [0] * 61
    masks = [scr.WORD_MASK, 0xF0F, 0xFFFF] + [scr.WORD_MASK] * 53 + [0] * 3 + \
        [scr.WORD_MASK] * 5
    scr.write_image(build_dir, "record.hex", words, masks)
    s.mem(scr.RING_BASE, 64, "record.hex")
    scr.write_image(build_dir, "record_range.hex", [head, 0x100], [head, 0x1FF])
    s.memrange(scr.RING_BASE, 2, "record_range.hex")
    s.memslide(scr.RING_BASE, 4, "record.hex", 0, 0)
    s.dump_memory(scr.RING_BASE, 68, "record.dump")
    s.nowrite(scr.RING_BASE + 256, 3 * 256)
    s.forget(scr.RING_BASE, 256)
    s.nowrite(scr.RING_BASE, 4 * 256)
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Common steps
# ---------------------------------------------------------------------------
def data_bench(rate=3.0, freq_offset=0.0, pw50=None, **kwargs):
    if pw50 is None:
        pw50 = 2.0 if rate < 2.5 else 2.5
    return Bench(rate=rate, pw50=pw50, freq_offset=freq_offset, **kwargs)


def fixed_loops(bench, target="epr4"):
    """Setup with the offset and gain loops off, so the front end is exact."""
    values = bench.channel_registers(target)
    return {"FE_DC": 0x00000C00, "FE_AGC": values["FE_AGC"] & ~1}


def windows(bench, stream=STREAM_WINDOW, capture=CAPTURE_WINDOW, histo=HISTO_WINDOW):
    s = bench.script
    data.window_writes(s, data.STREAM_CLIENT, STREAM_BASE, stream)
    data.window_writes(s, data.CAPTURE_CLIENT, CAPTURE_BASE, capture)
    data.window_writes(s, data.HISTO_CLIENT, HISTO_BASE, histo)


def commit_gate(bench, pattern="prbs15", extra=None, slots=64, gap_cycles=1500,
                cookie=0x0C00, samples=4300):
    """A first gate whose measure commits the setup and ends DONE in it."""
    info = bench.gate(pattern, samples=samples, gap_cycles=gap_cycles)
    bits = bench.checked_per_gate(pattern, bench.target, [info])[0] // 2
    model = bench.measure_model(pattern, bench.target, bits, [info])
    bench.start(slots=slots, extra=extra)
    windows(bench)
    bench.push_measure(pattern, bench.target, bits, cookie=cookie, adapt=False)
    return info, model


def expect_commit(bench, model, cookie=0x0C00):
    return bench.expect_measure(model, cookie, "DONE")


def image(build_dir, name, words, masks=None):
    scr.write_image(build_dir, name, words, masks)
    return len(words)


def stream_gates(bench, count, samples=GATE_BITS, gap_cycles=64, flips=FLIPS,
                 pattern="prbs15", last_gap=1500):
    """Gates whose bits a stream judges, with flipped bits for the error flags.

    The preamble is long enough that the mark starts after the 300 T from
    the preamble start within which the residual phase must settle, so
    every bit of the mark is decided with a settled phase.
    """
    infos = []
    if samples > 4 * GATE_BITS:
        flips = tuple(range(flips[0], samples - 400, 40000))
    for k in range(count):
        edits = [("flip", p + 37 * k, 1) for p in flips if p < samples - 400]
        infos.append(bench.gate(pattern, samples=samples, edits=edits, preamble=STREAM_PREAMBLE,
                                gap_cycles=last_gap if k == count - 1 else gap_cycles))
    return infos


def stream_gate_bits(bench, count, **options):
    """Stream gates and the PRBS15 bits detected in each."""
    infos = stream_gates(bench, count, **options)
    return infos, [data.gate_bits(bench, info, "prbs15") for info in infos]


# ---------------------------------------------------------------------------
# Stream regions judged after the run
# ---------------------------------------------------------------------------
# The zero-phase start may add or drop one T-sample in the preamble, so a
# gate's bit indices can sit one off the model's. Each gate's bits are
# therefore judged from 300 T after the preamble start (where the residual
# phase target applies) at the offset that matches, and the regions are read
# back with dump and judged by check_streams.
SHIFTS = (-1, 0, 1)


def expect_streams(bench, build_dir, gates, streams):
    """Dump each stream region and its record for check_streams.

    streams lists dicts with: offset, length (bytes of the region), first
    (index of its first gate in `gates`), count (gates), errors, status,
    record (number), cookie, and cut (trailer flags of a cut last gate).
    """
    s = bench.script
    for k, spec in enumerate(streams):
        base = STREAM_BASE + spec["offset"]
        s.dump_memory(base, spec["length"] // 4, f"stream{k}.dump")
        s.expect_head(spec["record"], "stream", spec["status"], spec["cookie"])
        s.expect_zero_counters(spec["record"])
        s.dump_memory(scr.RING_BASE + 256 * (spec["record"] % s.ring_slots), 64,
                      f"stream{k}.record")
    np.savez(os.path.join(build_dir, "streams.npz"),
             **{f"bits{k}": g.detected for k, g in enumerate(gates)},
             **{f"error{k}": g.error for k, g in enumerate(gates)},
             **{f"judge{k}": np.array([int(np.argmax(g.care))]) for k, g in enumerate(gates)})
    with open(os.path.join(build_dir, "streams.txt"), "w") as handle:
        for spec in streams:
            handle.write(" ".join(f"{key}={spec[key]}" for key in
                                  ("offset", "length", "first", "count", "errors", "cut",
                                   "status")) + "\n")
    open(os.path.join(build_dir, "check"), "w").close()


def stream_spec(offset=0, length=STREAM_WINDOW, first=0, count=1, errors=True, status="DONE",
                record=1, cookie=0, cut=0):
    return {"offset": offset, "length": length, "first": first, "count": count,
            "errors": int(errors), "status": status, "record": record, "cookie": cookie,
            "cut": cut}


def judge_gate(bits, flags, model_bits, model_flags, start, complete, errors):
    """Shift of a gate against the model, or an error text."""
    count = len(bits)
    results = []
    for shift in SHIFTS:
        if complete and count != len(model_bits) + shift:
            continue
        end = min(count, len(model_bits) + shift)
        index = np.arange(start + shift, end)
        if len(index) == 0:
            results.append((0, shift))
            continue
        wrong = np.sum(bits[index] != model_bits[index - shift])
        if errors:
            wrong += np.sum(flags[index] != model_flags[index - shift])
        results.append((int(wrong), shift))
    if not results:
        return None, f"{count} bits, the model has {len(model_bits)}"
    wrong, shift = min(results)
    if wrong:
        return None, f"{wrong} bits or flags differ from the model past the settling point"
    return shift, None


def check_streams(gen_dir, run_dir):
    errors = []
    stored = np.load(os.path.join(gen_dir, "streams.npz"))
    specs = []
    for line in open(os.path.join(gen_dir, "streams.txt")):
        spec = dict(item.split("=") for item in line.split())
        specs.append(spec)
    for k, spec in enumerate(specs):
        first, count = int(spec["first"]), int(spec["count"])
        with_errors = spec["errors"] == "1"
        cut = int(spec["cut"])
        words = scr.read_image(os.path.join(run_dir, f"stream{k}.dump"))
        record = scr.read_image(os.path.join(run_dir, f"stream{k}.record"))
        gates, used = parse_stream(words, with_errors)
        label = f"stream {k}"
        if len(gates) != count:
            errors.append(f"{label}: {len(gates)} trailers, {count} expected")
        shifts = []
        for g, (bits, flags, trailer, filled) in enumerate(gates[:count]):
            model = first + g
            if not filled:
                errors.append(f"{label} gate {g}: partial last beat not filled with zeros")
            last = g == count - 1
            expected_flags = cut if last else 0
            if trailer[1] != expected_flags:
                errors.append(f"{label} gate {g}: trailer flags {trailer[1]}, "
                              f"{expected_flags} expected")
            shift, problem = judge_gate(bits, flags, stored[f"bits{model}"],
                                        stored[f"error{model}"], int(stored[f"judge{model}"][0]),
                                        not (last and cut), with_errors)
            if problem:
                errors.append(f"{label} gate {g}: {problem}")
            shifts.append(shift)
        if any(w is not None for w in words[4 * used:]):
            errors.append(f"{label}: words written after its last trailer")
        total = sum(len(g[0]) for g in gates)
        if record is None or None in record[56:63]:
            errors.append(f"{label}: record not in memory")
            continue
        if record[59] | (record[60] << 32) != total:
            errors.append(f"{label}: record counts {record[59]} bits, trailers {total}")
        if record[61] != len(gates) or record[62] != used:
            errors.append(f"{label}: record gates {record[61]} beats {record[62]}, memory "
                          f"holds {len(gates)} gates in {used} beats")
        if record[58] != 16 * used:
            errors.append(f"{label}: LENGTH {record[58]}, {16 * used} bytes written")
        base = STREAM_BASE + int(spec["offset"])
        if record[56] | ((record[57] & 0xFF) << 32) != base:
            errors.append(f"{label}: ADDRESS {record[57]:02x}{record[56]:08x}, {base:010x} "
                          "expected")
        print(f"check: {label} {len(gates)} gates, {total} bits, {used} beats, shifts {shifts}")
    return errors


# ---------------------------------------------------------------------------
# Stream
# ---------------------------------------------------------------------------
def stream_case(build_dir, rate, freq_offset, gate_count, samples, ready=60):
    """Bits and error flags of every gate against the model, port ready on `ready` %."""
    bench = data_bench(rate, freq_offset)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos, gates = stream_gate_bits(bench, gate_count, samples=samples)
    model = data.StreamModel(errors=True, gates=gate_count)
    for gate in gates:
        model.gate(gate)
    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(ready)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(gate_count, errors=True, cookie=0x51))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.ring(2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_streams(bench, build_dir, gates, [stream_spec(count=gate_count, cookie=0x51)])
    s.rd("STATUS", 0, 0xF)
    s.wait_play()
    bench.notes.update(bits=[len(g.detected) for g in gates],
                       errors=[int(g.error.sum()) for g in gates], beats=model.beats)
    return finish(bench, build_dir)


# Streams at rate and media speed
#
# The gates flavour has eight 4,096-bit gates 64 cycles apart, the long one a
# single gate of more than 10^6 bits. The port is ready 60% of cycles.
test_table(stream_case, {
    "stream_gates_low_slow":  (1.92, -0.002, 8, GATE_BITS),
    "stream_gates_low_fast":  (1.92,  0.002, 8, GATE_BITS),
    "stream_gates_high_slow": (3.6,  -0.002, 8, GATE_BITS),
    "stream_gates_high_fast": (3.6,   0.002, 8, GATE_BITS),
    "stream_long_low_slow":   (1.92, -0.002, 1, LONG_GATE_BITS),
    "stream_long_low_fast":   (1.92,  0.002, 1, LONG_GATE_BITS),
    "stream_long_high_slow":  (3.6,  -0.002, 1, LONG_GATE_BITS),
    "stream_long_high_fast":  (3.6,   0.002, 1, LONG_GATE_BITS),  # R12
})


@test
def stream_defaults(build_dir):
    """A stream alone in its gates with DEFAULTS at reset (PRBS15, EPR4, no adaptation).

    The setup is committed by a PRBS7 measure on the first gate, so the
    checker of the stream's gates runs PRBS15 only if DEFAULTS is used.
    """
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench, pattern="prbs7")
    infos, gates = stream_gate_bits(bench, 3, samples=4300, gap_cycles=400)
    s.timeout(infos[-1].fall_cycle + 200000)
    s.rd(scr.REG["DEFAULTS"], DEFAULTS_RESET)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(3, errors=True, cookie=0x16))
    s.ring(2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    expect_streams(bench, build_dir, gates, [stream_spec(count=3, cookie=0x16)])
    s.wait_play()
    bench.notes.update(errors=[int(g.error.sum()) for g in gates])
    return finish(bench, build_dir)


@test
def stream_bits_only(build_dir):
    """Source 0, 128 detected bits a beat, at 3.0 Gb/s with a region offset."""
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos, gates = stream_gate_bits(bench, 3, samples=4500, gap_cycles=64)
    offset = 0x4000
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(3, errors=False, offset=offset, length=0x2000,
                                  cookie=0x50))
    s.ring(2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    expect_streams(bench, build_dir, gates,
                   [stream_spec(offset=offset, length=0x2000, count=3, errors=False,
                                cookie=0x50)])
    s.nowrite(STREAM_BASE + offset + 0x2000, STREAM_WINDOW - offset - 0x2000)
    s.nowrite(STREAM_BASE, offset)
    s.wait_play()
    return finish(bench, build_dir)


@test
def stream_queued(build_dir):
    """Streams queued for 4,096-bit gates 64 cycles apart: no gate of a stream lost.

    Three streams of three gates each are queued to separate regions. A
    stream covers consecutive gates, and the next one starts at the first
    gate after it is armed. The check after the run finds which gates each
    region holds and compares them with the model.
    """
    bench = data_bench(3.6)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos, gates = stream_gate_bits(bench, 14, samples=GATE_BITS)
    region = 0x10000
    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(60)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    for k in range(3):
        s.push(data.stream_descriptor(3, errors=True, offset=k * region, length=region,
                                      cookie=0x520 + k))
    s.ring(4, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    for k in range(3):
        s.expect_head(1 + k, "stream", "DONE", 0x520 + k)
        s.rec(1 + k, data.RECORD_RESULT + 2, 3)
        s.rec(1 + k, data.RECORD_ADDRESS, (STREAM_BASE + k * region) & scr.WORD_MASK)
        s.dump_memory(STREAM_BASE + k * region, region // 4, f"stream{k}.dump")
        s.dump_memory(scr.RING_BASE + 256 * (1 + k), 64, f"record{k}.dump")
    s.nowrite(STREAM_BASE + 3 * region, STREAM_WINDOW - 3 * region)
    s.wait_play()
    np.savez(os.path.join(build_dir, "gates.npz"),
             **{f"bits{k}": g.detected for k, g in enumerate(gates)},
             **{f"error{k}": g.error for k, g in enumerate(gates)},
             **{f"judge{k}": np.array([int(np.argmax(g.care))]) for k, g in enumerate(gates)})
    open(os.path.join(build_dir, "check"), "w").close()
    return finish(bench, build_dir)


def parse_stream(words, errors=True):
    """Gates of a stream region: (bits, flags, trailer) per gate, and the beats used."""
    per_beat = 64 if errors else 128
    gates = []
    beat = 0
    beats = len(words) // 4
    pending_bits = []
    pending_flags = []
    while beat < beats:
        chunk = words[4 * beat:4 * beat + 4]
        if any(w is None for w in chunk):
            break
        # A trailer counts the bits of the beats before it and numbers the gate
        trailer_like = chunk[3] == 0 and chunk[2] == len(gates) and chunk[1] < 8
        bits_so_far = sum(len(b) for b in pending_bits)
        if trailer_like and chunk[0] <= bits_so_far and bits_so_far - chunk[0] < per_beat:
            every_bit = np.concatenate(pending_bits) if pending_bits else np.zeros(0)
            every_flag = np.concatenate(pending_flags) if pending_flags else np.zeros(0)
            filled = not np.any(every_bit[chunk[0]:]) and not np.any(every_flag[chunk[0]:])
            gates.append((every_bit[:chunk[0]].astype(np.uint8),
                          every_flag[:chunk[0]].astype(np.uint8), chunk, filled))
            pending_bits, pending_flags = [], []
        else:
            value = 0
            for k, w in enumerate(chunk):
                value |= w << (32 * k)
            line = np.array([(value >> i) & 1 for i in range(128)], dtype=np.uint8)
            if errors:
                pending_bits.append(line[:64])
                pending_flags.append(line[64:])
            else:
                pending_bits.append(line)
                pending_flags.append(np.zeros(128, dtype=np.uint8))
        beat += 1
    return gates, beat


@check("stream_queued")
def check_stream_queued(gen_dir, run_dir):
    errors = []
    stored = np.load(os.path.join(gen_dir, "gates.npz"))
    count = len([k for k in stored.files if k.startswith("bits")])
    model = [(stored[f"bits{k}"], stored[f"error{k}"], int(stored[f"judge{k}"][0]))
             for k in range(count)]
    last = -1
    for k in range(3):
        words = scr.read_image(os.path.join(run_dir, f"stream{k}.dump"))
        record = scr.read_image(os.path.join(run_dir, f"record{k}.dump"))
        gates, used = parse_stream(words)
        if len(gates) != 3:
            errors.append(f"stream {k}: {len(gates)} gates in its region, 3 expected")
            continue
        if any(w is not None for w in words[4 * used:]):
            errors.append(f"stream {k}: words written after its last trailer")
        matched = []
        for number, (bits, flags, trailer, filled) in enumerate(gates):
            found = None
            if not filled:
                errors.append(f"stream {k} gate {number}: partial beat not filled with zeros")
            for g, (model_bits, model_flags, start) in enumerate(model):
                shift, problem = judge_gate(bits, flags, model_bits, model_flags, start, True,
                                            True)
                if problem is None:
                    found = g
                    break
            if found is None:
                errors.append(f"stream {k} gate {number}: matches no gate of the model")
            matched.append(found)
            if trailer[1] != 0:
                errors.append(f"stream {k} gate {number}: trailer flags {trailer[1]}")
        if None in matched:
            continue
        if matched != list(range(matched[0], matched[0] + 3)):
            errors.append(f"stream {k}: gates {matched} are not consecutive")
        if matched[0] <= last:
            errors.append(f"stream {k}: starts at gate {matched[0]}, the one before ended at "
                          f"{last}")
        last = matched[-1]
        bits_total = sum(len(g[0]) for g in gates)
        if record is None or record[59] != bits_total or record[62] != used:
            errors.append(f"stream {k}: record bits {record[59]} beats {record[62]}, "
                          f"memory holds {bits_total} bits in {used} beats")
        if record[58] != 16 * used:
            errors.append(f"stream {k}: LENGTH {record[58]}, {16 * used} bytes written")
        print(f"check: stream {k} holds gates {matched}, {bits_total} bits, {used} beats")
    return errors


@test
def stream_regions(build_dir):
    """Two queued streams of one kind to separate regions, nothing overwritten."""
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos, gates = stream_gate_bits(bench, 4, samples=4300, gap_cycles=1500)
    region = 0x8000
    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(80)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(2, offset=0, length=region, cookie=0x530))
    s.push(data.stream_descriptor(2, offset=region, length=region, cookie=0x531))
    s.ring(3, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    expect_streams(bench, build_dir, gates,
                   [stream_spec(0, region, 0, 2, record=1, cookie=0x530),
                    stream_spec(region, region, 2, 2, record=2, cookie=0x531)])
    s.nowrite(STREAM_BASE + 2 * region, STREAM_WINDOW - 2 * region)
    s.wait_play()
    return finish(bench, build_dir)


@test
def stream_truncated(build_dir):
    """A region of 16 beats: 15 data beats, then the trailer with the truncated flag."""
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos, gates = stream_gate_bits(bench, 2, samples=4300, gap_cycles=400)
    region = 256
    model = data.StreamModel(errors=True, gates=2, region_bytes=region)
    for gate in gates:
        model.gate(gate)
    s.timeout(infos[-1].fall_cycle + 200000)
    s.wr("IRQ_ENABLE", IRQ_TRUNCATED)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(2, offset=0x1000, length=region, cookie=0x54))
    s.ring(2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    expect_streams(bench, build_dir, gates,
                   [stream_spec(0x1000, STREAM_WINDOW - 0x1000, 0, 1, status="TRUNCATED",
                                cookie=0x54, cut=data.TRAILER_TRUNCATED)])
    s.rec(1, data.RECORD_LENGTH, region)
    s.nowrite(STREAM_BASE, 0x1000)
    s.rd("IRQ_STATUS", IRQ_TRUNCATED, IRQ_TRUNCATED)
    s.irq(1)
    s.wait_play()
    bench.notes.update(status=model.status, bits=model.bits_written)
    return finish(bench, build_dir)


@test
def stream_overrun(build_dir):
    """Port stalled for 1,500 cycles at 3.6 Gb/s: OVERRUN, exact bit count, nothing after.

    The place of the loss hangs on the buffer depth, so the check after the
    run compares the bits in memory with the model up to the trailer, and
    the trailer and record with what memory holds.
    """
    bench = data_bench(3.6)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos, gates = stream_gate_bits(bench, 2, samples=30000, gap_cycles=64)
    s.timeout(infos[-1].fall_cycle + 200000)
    s.wr("IRQ_ENABLE", IRQ_OVERRUN)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(2, errors=True, cookie=0x55))
    s.wait_line(infos[0].rise_cycle + 600)
    s.axi_ready(0)
    s.idle(1500)
    s.axi_ready(100)
    s.ring(2, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.rd("IRQ_STATUS", IRQ_OVERRUN, IRQ_OVERRUN)
    s.irq(1)
    s.wait_play()
    expect_streams(bench, build_dir, gates,
                   [stream_spec(count=1, status="OVERRUN", cookie=0x55,
                                cut=data.TRAILER_OVERRUN)])
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Histogram
# ---------------------------------------------------------------------------
def histo_case(build_dir, plans, rate=3.0, amplitude=100.0, exact_frontend=False):
    """Histograms of the ADC or front end, each over its own gates, bin by bin."""
    bench = data_bench(rate, amplitude=amplitude)
    s = bench.script
    extra = fixed_loops(bench) if exact_frontend else None
    first, commit_model = commit_gate(bench, extra=extra)
    gates_per = [p[1] for p in plans]
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500)
             for _ in range(sum(gates_per))]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    fe_gain = bench.channel_registers()["FE_GAIN"]
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    used = 0
    number = 1
    for k, (source, gates, shift, offset) in enumerate(plans):
        owned = infos[used:used + gates]
        start = first if used == 0 else infos[used - 1]
        s.wait_line(start.rise_cycle + 20)
        region = k * data.HISTO_BYTES
        s.push(data.histo_descriptor(source, gates, shift, offset, offset=region,
                                     length=data.HISTO_BYTES, cookie=0x600 + k))
        samples = np.concatenate([data.gate_adc(stimulus, info) for info in owned])
        if source == "frontend":
            fe = data.frontend_output(stimulus, fe_gain).reshape(-1, channel.LANES)
            samples = np.concatenate([fe[i.rise_cycle:i.fall_cycle].reshape(-1)
                                      for i in owned])
        bins = data.histogram(samples, shift, offset)
        name = f"histo{k}.hex"
        image(build_dir, name, bins)
        if k == 0:
            s.ring(1, RECORD_TIMEOUT)
            expect_commit(bench, commit_model)
        s.ring(number + 1, owned[-1].fall_cycle + RECORD_TIMEOUT)
        s.mem(HISTO_BASE + region, data.HISTO_BINS, name)
        data.expect_data_record(s, number, "histo", "DONE", 0x600 + k,
                                address=HISTO_BASE + region, length=data.HISTO_BYTES,
                                results=[len(samples), 0, gates, 0, 0])
        bench.notes[f"histo{k}"] = (f"{source} shift {shift} offset {offset}: bin 0 {bins[0]}, "
                                    f"bin 255 {bins[255]}, {len(samples)} samples")
        number += 1
        used += gates
    s.nowrite(HISTO_BASE + len(plans) * data.HISTO_BYTES,
              HISTO_WINDOW - len(plans) * data.HISTO_BYTES)
    s.wait_play()
    return finish(bench, build_dir)


@test
def histo_adc(build_dir):
    """ADC histograms over one, two and three gates, both clamping bins filled."""
    return histo_case(build_dir, [("adc", 1, 0, 128), ("adc", 2, 0, 200), ("adc", 3, 1, 40)])


@test
def histo_frontend(build_dir):
    """Front-end histograms with the loops off, exact, with clamping at both ends."""
    return histo_case(build_dir, [("frontend", 2, 2, 128), ("frontend", 1, 1, 100),
                                  ("frontend", 1, 1, 160)], exact_frontend=True)


@test
def histo_path(build_dir):
    """Interpolated, equalized and error histograms against the floating-point model.

    The model has no bit-exact interpolator, so each histogram is judged by
    its sample count (within one T-sample a gate), its mean and rms, and the largest distance
    between its distribution and the model's, with the bounds of the check.
    The model takes the T-samples of the zero-phase start's fit where its
    corrections place them and every later one at its true T-instant.
    """
    return histo_path_case(build_dir, samples=4300, settled_only=False)


@test
def histo_path_settled(build_dir):
    """The histograms of histo_path on long gates, judged from 300 T after the preamble start.

    The instance need only reach its sampling phase 300 T after the preamble
    start, so the distribution distance lets the T-samples before that fall in
    any bin.
    """
    return histo_path_case(build_dir, samples=16000, settled_only=True)


def histo_path_case(build_dir, samples, settled_only):
    bench = data_bench(1.92, noise_rms=0.4)
    s = bench.script
    extra = fixed_loops(bench)
    first, commit_model = commit_gate(bench, extra=extra)
    infos = [bench.gate("prbs15", samples=samples, gap_cycles=1500) for _ in range(6)]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    registers = bench.channel_registers()
    fe_gain = registers["FE_GAIN"]
    taps = [((registers[f"EQ_TAP{i}"] + 512) & 0x3FF) - 512 for i in range(10)]
    plans = [("interpolated", 0, 128, "x"), ("equalized", 0, 128, "y"), ("error", 0, 128, "e")]
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    stored = {}
    for k, (source, shift, offset, key) in enumerate(plans):
        owned = infos[2 * k:2 * k + 2]
        start = first if k == 0 else infos[2 * k - 1]
        s.wait_line(start.rise_cycle + 20)
        region = k * data.HISTO_BYTES
        s.push(data.histo_descriptor(source, 2, shift, offset, offset=region,
                                     length=data.HISTO_BYTES, cookie=0x610 + k))
        gate_samples = []
        settled = []
        for info in owned:
            path = data.path_samples(bench, stimulus, info, fe_gain, taps, acquiring=True)
            gate_samples.append(path[key])
            first = max(info.preamble_bit + data.SETTLED_BITS - info.first_sample_bit, 0)
            settled.append(path[key][first:])
        gate_samples = np.concatenate(gate_samples)
        stored[f"samples{k}"] = gate_samples
        stored[f"settled{k}"] = np.concatenate(settled)
        stored[f"map{k}"] = np.array([shift, offset])
        if k == 0:
            s.ring(1, RECORD_TIMEOUT)
            expect_commit(bench, commit_model)
        s.ring(k + 2, owned[-1].fall_cycle + RECORD_TIMEOUT)
        data.expect_data_record(s, k + 1, "histo", "DONE", 0x610 + k,
                                address=HISTO_BASE + region, length=data.HISTO_BYTES,
                                results=[(len(gate_samples) - 2, len(gate_samples) + 2), 0, 2, 0, 0])
        s.dump_memory(HISTO_BASE + region, data.HISTO_BINS, f"histo{k}.dump")
    s.wait_play()
    stored["settled_only"] = np.array([settled_only])
    np.savez(os.path.join(build_dir, "histo.npz"), **stored)
    open(os.path.join(build_dir, "check"), "w").close()
    return finish(bench, build_dir)


HISTO_MEAN_BINS = 1.0
HISTO_RMS_FRACTION = 0.05
HISTO_CDF_DISTANCE = 0.05
ERROR_TAIL = 48
PREAMBLE_SAMPLES = 300


@check("histo_path")
@check("histo_path_settled")
def check_histo_path(gen_dir, run_dir):
    errors = []
    stored = np.load(os.path.join(gen_dir, "histo.npz"))
    settled_only = bool(stored["settled_only"][0])
    names = ("interpolated", "equalized", "error")
    for k, name in enumerate(names):
        shift, offset = stored[f"map{k}"]
        model = data.histogram(stored[f"samples{k}"], int(shift), int(offset))
        seen = scr.read_image(os.path.join(run_dir, f"histo{k}.dump"))
        if any(v is None for v in seen):
            errors.append(f"{name}: bins not written")
            continue
        seen = np.asarray(seen, dtype=np.float64)
        model = model.astype(np.float64)
        # Each gate may hold one T-sample more or less than the model's
        if abs(seen.sum() - model.sum()) > 2:
            errors.append(f"{name}: {seen.sum():.0f} samples counted, model {model.sum():.0f}")
            continue
        centres = np.arange(data.HISTO_BINS)
        mean_seen = np.sum(seen * centres) / seen.sum()
        mean_model = np.sum(model * centres) / model.sum()
        rms_seen = np.sqrt(np.sum(seen * (centres - offset) ** 2) / seen.sum())
        rms_model = np.sqrt(np.sum(model * (centres - offset) ** 2) / model.sum())
        whole = np.max(np.abs(np.cumsum(seen) - np.cumsum(model))) / model.sum()

        # Distance to the nearest distribution that puts the unsettled samples anywhere
        settled = data.histogram(stored[f"settled{k}"], int(shift), int(offset))
        low = np.cumsum(settled.astype(np.float64))
        high = low + model.sum() - settled.sum()
        seen_cdf = np.cumsum(seen)
        outside = np.maximum(np.maximum(low - seen_cdf, seen_cdf - high), 0.0)
        distance = np.max(outside) / model.sum() if settled_only else whole
        print(f"check: {name} mean {mean_seen:.2f} (model {mean_model:.2f}) rms {rms_seen:.2f} "
              f"(model {rms_model:.2f}) distribution distance {distance:.3f} "
              f"({whole:.3f} against every model sample, "
              f"{model.sum() - settled.sum():.0f} samples before settling)")
        if abs(mean_seen - mean_model) > HISTO_MEAN_BINS:
            errors.append(f"{name}: mean bin {mean_seen:.2f}, model {mean_model:.2f}")
        if name == "error":
            # Decisions before the zero-phase start are not judged, so up to
            # PREAMBLE_SAMPLES a gate may carry large errors.
            tail = np.abs(centres - offset) > ERROR_TAIL
            allowed = np.sum(model[tail]) + PREAMBLE_SAMPLES * 2
            if np.sum(seen[tail]) > allowed:
                errors.append(f"{name}: {np.sum(seen[tail]):.0f} samples beyond "
                              f"{ERROR_TAIL} LSB, at most {allowed:.0f} allowed")
        elif abs(rms_seen - rms_model) > HISTO_RMS_FRACTION * rms_model + 1.0:
            errors.append(f"{name}: rms {rms_seen:.2f} bins, model {rms_model:.2f}")
        if distance > HISTO_CDF_DISTANCE:
            errors.append(f"{name}: distribution {distance:.3f} from the model's")
    return errors


# ---------------------------------------------------------------------------
# Scope
# ---------------------------------------------------------------------------
def adc_cycles(stimulus):
    return stimulus.samples.reshape(-1, channel.LANES).astype(np.int64)


def level_cycle(cycles, start, level, falling=False):
    """Probe cycle and lane of the first level crossing from cycle `start` on."""
    flat = cycles[start:].reshape(-1)
    previous = flat[:-1]
    current = flat[1:]
    if falling:
        hit = np.nonzero((previous > level) & (level >= current))[0]
    else:
        hit = np.nonzero((previous < level) & (level <= current))[0]
    index = int(hit[0]) + 1
    return start + index // channel.LANES, index % channel.LANES


def level_crossings(cycles, trigger, lane, end, level, falling=False):
    """Level crossings after the one at (trigger, lane), up to the start of cycle `end`."""
    flat = cycles[:end].reshape(-1)
    first = trigger * channel.LANES + lane
    previous = flat[first:-1]
    current = flat[first + 1:]
    if falling:
        return int(np.sum((previous > level) & (level >= current)))
    return int(np.sum((previous < level) & (level <= current)))


# A capture of 1,024 samples drains in well under this many cycles
DRAIN_BOUND = 2000


def expect_scope(bench, build_dir, number, cookie, name, cycles, trigger, pre, post,
                 offset=0, lane=None, ignored=0, tolerance=None):
    """Exact (or within a tolerance) capture of the probe cycles around T0."""
    s = bench.script
    window, before = data.capture_window(cycles, trigger, pre, post)
    samples = window.reshape(-1)
    words = data.sample_words(samples)
    base = CAPTURE_BASE + offset
    image(build_dir, name, words)
    if tolerance is None:
        s.mem(base, len(words), name)
    else:
        s.memtol(base, len(words), name, tolerance)
    length = 2 * len(samples)
    data.expect_data_record(s, number, "scope", "DONE", cookie, address=base, length=length,
                            results=[8 * before, post, ignored, lane, 0])
    return length


def expect_scope_shifted(bench, build_dir, number, cookie, name, make, pre, post, offset=0,
                         tolerance=None):
    """Capture of a probe of the sample path, for each preamble shift of SHIFTS.

    make(shift) returns the probe cycles, their care masks (or None) and
    the trigger cycle. The memory must match one alternative whole.
    """
    s = bench.script
    names = []
    lengths = set()
    for shift in SHIFTS:
        cycles, care, trigger = make(shift)
        window, before = data.capture_window(cycles, trigger, pre, post)
        words = data.sample_words(window.reshape(-1))
        masks = None
        if care is not None:
            care_window, _ = data.capture_window(care, trigger, pre, post)
            masks = data.mask16(care_window)
        alternative = f"{name}.{shift + 1}"
        image(build_dir, alternative, words, masks)
        names.append(alternative)
        lengths.add((len(words), before))
    if len(lengths) != 1:
        raise ValueError("alternatives of one capture differ in length")
    (words, before), = lengths
    base = CAPTURE_BASE + offset
    if tolerance is None:
        s.mem(base, words, ",".join(names))
    else:
        s.memtol(base, words, ",".join(names), tolerance)
    data.expect_data_record(s, number, "scope", "DONE", cookie, address=base, length=4 * words,
                            results=[8 * before, post, 0, None, 0])


def expect_scope_near(bench, build_dir, number, cookie, name, cycles, event, pre, post,
                      offset=0, slack=4):
    """Capture whose T0 lies within `slack` cycles of the event cycle."""
    s = bench.script
    first = event - pre // 8 - 2 * slack
    last = event + post // 8 + 2 * slack
    words = data.sample_words(cycles[first:last].reshape(-1))
    image(build_dir, name, words)
    base = CAPTURE_BASE + offset
    s.memslide(base, (pre + post) // 2, name, slack, 3 * slack)
    length = pre + post
    data.expect_data_record(s, number, "scope", "DONE", cookie, address=base,
                            length=2 * length, results=[pre, post, 0, (0, 7), 0])


def push_scope_between(bench, previous, *args, **kwargs):
    bench.script.wait_line(previous.fall_cycle + 200)
    bench.script.push(data.scope_descriptor(*args, **kwargs))
    return previous.fall_cycle + 200


@test
def scope_adc_triggers(build_dir):
    """ADC probe with every trigger kind; checker triggers within 4 cycles (R7)."""
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    plan = ["rise", "fall", "level", "level_falling", "sync", "event", "position"]
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500,
                        edits=[("flip", 1500, 1)] if kind == "event" else ())
             for kind in plan]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    cycles = adc_cycles(stimulus)
    pre, post = 512, 512
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    previous = first
    for k, (kind, info) in enumerate(zip(plan, infos)):
        cookie = 0x700 + k
        number = k + 1
        ignored = 0
        gate = data.gate_bits(bench, info, "prbs15")
        data_start = gate.sync_index + 32
        if kind == "rise":
            push_scope_between(bench, previous, "adc", "rise", pre, post, cookie=cookie)
            trigger, lane = info.rise_cycle, 0
        elif kind == "fall":
            push_scope_between(bench, previous, "adc", "fall", pre, post, cookie=cookie)
            trigger, lane = info.fall_cycle - 1, 7
        elif kind in ("level", "level_falling"):
            falling = kind == "level_falling"
            level = -40 if falling else 40
            pushed = push_scope_between(bench, previous, "adc", "level", pre, post,
                                        level=level, falling=falling, cookie=cookie)
            trigger, lane = level_cycle(cycles, pushed + 100, level, falling)
            quiet, _ = level_cycle(cycles, pushed - 50, level, falling)
            if quiet != trigger:
                raise ValueError("level crossing near the arming time")
            end = trigger + post // 8
            ignored = (level_crossings(cycles, trigger, lane, end, level, falling),
                       level_crossings(cycles, trigger, lane, end + DRAIN_BOUND, level,
                                       falling))
        else:
            position = 2000
            if kind == "sync":
                bit = data_start
            elif kind == "event":
                bit = data.first_event(gate, data_start)
            else:
                bit = data_start + position
            push_scope_between(bench, previous, "adc", kind, pre, post, position=position,
                               cookie=cookie)
            event = data.event_cycle(bench, info, bit)
        if k == 0:
            s.ring(1, RECORD_TIMEOUT)
            expect_commit(bench, commit_model)
        s.ring(number + 1, info.fall_cycle + RECORD_TIMEOUT)
        name = f"scope{k}.hex"
        if kind in ("sync", "event", "position"):
            expect_scope_near(bench, build_dir, number, cookie, name, cycles, event, pre, post)
            bench.notes[kind] = f"event bit {bit} in cycle {event}"
        else:
            expect_scope(bench, build_dir, number, cookie, name, cycles, trigger, pre, post,
                         lane=lane, ignored=ignored)
            bench.notes[kind] = f"T0 cycle {trigger} lane {lane}, ignored {ignored}"
        s.wr("RING_RD", number + 1)
        previous = info
    s.nowrite(CAPTURE_BASE + 2 * (pre + post), CAPTURE_WINDOW - 2 * (pre + post))
    s.wait_play()
    return finish(bench, build_dir)


@test
def scope_near_full(build_dir):
    """ADC probe, error-event trigger, pre 32,000 and post 768 (pre + post = 32,768).

    The first sample in memory must be exactly 32,000 samples before T0, and
    T0 within 4 cycles of the cycle of the error's samples, so no sample
    from after the trigger can sit at the start of the region.
    """
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    info = bench.gate("prbs15", samples=40000, gap_cycles=1500, edits=[("flip", 33000, 1)])
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    cycles = adc_cycles(stimulus)
    gate = data.gate_bits(bench, info, "prbs15")
    bit = data.first_event(gate, gate.sync_index + 32)
    event = data.event_cycle(bench, info, bit)
    pre, post = 32000, 768
    s.timeout(info.fall_cycle + 200000)
    s.play()
    push_scope_between(bench, first, "adc", "event", pre, post, cookie=0x720)
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.ring(2, info.fall_cycle + RECORD_TIMEOUT)
    expect_scope_near(bench, build_dir, 1, 0x720, "scope.hex", cycles, event, pre, post)
    s.nowrite(CAPTURE_BASE + 2 * (pre + post), CAPTURE_WINDOW - 2 * (pre + post))
    s.wait_play()
    bench.notes.update(event_bit=bit, event_cycle=event, arm_margin=event - first.fall_cycle)
    return finish(bench, build_dir)


def block_cycles(values, count):
    """Per-bit values of a gate as blocks of eight lanes, zero past the count."""
    blocks = (count + 7) // 8
    out = np.zeros(blocks * 8, dtype=np.int64)
    out[:count] = values[:count]
    return out.reshape(-1, 8)


@test
def scope_bits(build_dir):
    """Bits probe with gate rise, sync, position and error-event triggers, bit for bit."""
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    plan = ["rise", "sync", "position", "event"]
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500,
                        edits=[("flip", 1200, 1), ("flip", 1203, 1)]) for _ in plan]
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    previous = first
    for k, (kind, info) in enumerate(zip(plan, infos)):
        gate = data.gate_bits(bench, info, "prbs15")
        data_start = gate.sync_index + 32
        position = 1000
        pre, post = (0, 512) if kind == "rise" else (64, 256)
        if kind == "rise":
            bit = 0
        elif kind == "sync":
            bit = data_start
        elif kind == "position":
            bit = data_start + position
        else:
            bit = data.first_event(gate, data_start)
        push_scope_between(bench, previous, "bits", kind, pre, post, position=position,
                           cookie=0x730 + k)
        if k == 0:
            s.ring(1, RECORD_TIMEOUT)
            expect_commit(bench, commit_model)
        s.ring(k + 2, info.fall_cycle + RECORD_TIMEOUT)

        def make(shift, gate=gate, bit=bit, kind=kind):
            moved = data.shift_gate(gate, shift)
            samples, care = data.bits_probe_cycles(moved)
            return samples, care, (bit + (shift if kind != "rise" else 0)) // 8

        expect_scope_shifted(bench, build_dir, k + 1, 0x730 + k, f"scope{k}.hex", make, pre,
                             post)
        bench.notes[kind] = f"bit {bit}"
        previous = info
    s.wait_play()
    return finish(bench, build_dir)


PHASE_BOUND = 0.03


def path_tolerance(bench, stimulus, info, fe_gain, taps, key, offset_bits=0.0):
    """Largest change of a model stream when the T-instants move by 3% of T, plus 12 LSB.

    The 12 LSB cover the instance's interpolation error at 1.92 Gb/s (about
    -45 dB of the signal energy, under 4 LSB rms).
    """
    centre = data.path_samples(bench, stimulus, info, fe_gain, taps, 0.0, offset_bits)
    worst = 0
    for shift in (-PHASE_BOUND, PHASE_BOUND):
        moved = data.path_samples(bench, stimulus, info, fe_gain, taps, shift, offset_bits)
        stream = "offs" if key == "offs" else key
        worst = max(worst, int(np.max(np.abs(moved[stream][64:] - centre[stream][64:]))))
    return worst + 12


@test
def scope_path_probes(build_dir):
    """Front-end (exact), interpolated, equalized, error and offset probes at 1.92 Gb/s.

    The loops of the front end are off, so its probe is exact. The other
    probes are compared sample by sample within the tolerance of
    path_tolerance, with T0 at a checked position deep in the gate, and the
    interpolated probe also on the sync and error-event triggers (R7), where
    T0 is the block of the event's own bit index. Samples before 300 T from
    the preamble start, where the residual phase is not yet bounded, are
    not judged.
    """
    bench = data_bench(1.92)
    s = bench.script
    extra = fixed_loops(bench)
    extra["TR_OFFSET"] = 2 << 16
    first, commit_model = commit_gate(bench, extra=extra)
    plan = [("frontend", "rise"), ("interpolated", "position"), ("equalized", "position"),
            ("error", "position"), ("offset", "position"), ("interpolated", "sync"),
            ("interpolated", "event")]
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500,
                        edits=[("flip", 900, 1)] if trigger == "event" else ())
             for _, trigger in plan]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    registers = bench.channel_registers()
    fe_gain = registers["FE_GAIN"]
    taps = [((registers[f"EQ_TAP{i}"] + 512) & 0x3FF) - 512 for i in range(10)]
    fe_cycles = data.frontend_output(stimulus, fe_gain).reshape(-1, channel.LANES)
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    previous = first
    position = 1500
    for k, ((probe, trigger), info) in enumerate(zip(plan, infos)):
        cookie = 0x740 + k
        gate = data.gate_bits(bench, info, "prbs15")
        bit = {"sync": gate.sync_index + 32,
               "event": data.first_event(gate, gate.sync_index + 32),
               "position": gate.sync_index + 32 + position}.get(trigger)
        if probe == "frontend":
            pre, post = 256, 512
        else:
            pre, post = 128, 512
        push_scope_between(bench, previous, probe, trigger, pre, post, position=position,
                           cookie=cookie)
        if k == 0:
            s.ring(1, RECORD_TIMEOUT)
            expect_commit(bench, commit_model)
        s.ring(k + 2, info.fall_cycle + RECORD_TIMEOUT)
        name = f"scope{k}.hex"
        if probe == "frontend":
            expect_scope(bench, build_dir, k + 1, cookie, name, fe_cycles, info.rise_cycle, pre,
                         post, lane=0)
        else:
            offset_bits = 0.5 if probe == "offset" else 0.0
            path = data.path_samples(bench, stimulus, info, fe_gain, taps, 0.0, offset_bits)
            key = {"interpolated": "x", "equalized": "y", "error": "e", "offset": "offs"}[probe]
            tolerance = path_tolerance(bench, stimulus, info, fe_gain, taps,
                                       "offs" if key == "offs" else ("x" if key == "x" else
                                                                     "y"), offset_bits)
            settled = np.zeros(len(path[key]), dtype=np.int64)
            settled[gate.care != 0] = 0xFFFF

            def make(shift, values=path[key], bit=bit, settled=settled):
                moved = data.shift_values(values, shift)
                care = data.shift_values(settled, shift)
                return (block_cycles(moved, len(moved)), block_cycles(care, len(care)),
                        (bit + shift) // 8)

            expect_scope_shifted(bench, build_dir, k + 1, cookie, name, make, pre, post,
                                 tolerance=tolerance)
            bench.notes[f"{probe}_{trigger}"] = f"bit {bit}, tolerance {tolerance} LSB"
        previous = info
    s.wait_play()
    return finish(bench, build_dir)


def scr_step(bench):
    """NCO step of TR_STEP in samples, as committed."""
    return bench.channel_registers()["TR_STEP"] / 2.0 ** 28


def timing_case(build_dir, rate, freq_offset):
    """Timing probe from the gate rise; residual phase from the NCO phase lanes."""
    bench = data_bench(rate, freq_offset)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500) for _ in range(2)]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    post = 2048
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    previous = first
    for k, info in enumerate(infos):
        push_scope_between(bench, previous, "timing", "rise", 0, post, cookie=0x750 + k,
                           offset=k * 2 * post)
        if k == 0:
            s.ring(1, RECORD_TIMEOUT)
            expect_commit(bench, commit_model)
        s.ring(k + 2, info.fall_cycle + RECORD_TIMEOUT)
        data.expect_data_record(s, k + 1, "scope", "DONE", 0x750 + k,
                                address=CAPTURE_BASE + k * 2 * post, length=2 * post,
                                results=[0, post, 0, 0, 0])
        s.dump_memory(CAPTURE_BASE + k * 2 * post, post // 2, f"timing{k}.dump")
        previous = info
    s.wait_play()
    periods = [bench.config.bit_period]
    instants = bench.sample_times(infos[0])
    np.savez(os.path.join(build_dir, "timing.npz"),
             rise=np.array([i.rise_cycle for i in infos]),
             preamble=np.array([instants[i.preamble_bit] for i in infos]),
             period=np.array(periods), post=np.array([post]),
             step=np.array([scr_step(bench)]),
             mm_gain=np.array([mm_gain(bench, stimulus, infos[0])]))
    open(os.path.join(build_dir, "check"), "w").close()
    return finish(bench, build_dir)


def mm_gain(bench, stimulus, info, step=0.02):
    """Slope of the mean lane error y(k-1) yhat(k) - y(k) yhat(k-1) per T of phase.

    The phase error lane of the timing probe is the lane sum over 256, so
    this slope turns its mean into a phase in T for the log.
    """
    registers = bench.channel_registers()
    taps = [((registers[f"EQ_TAP{i}"] + 512) & 0x3FF) - 512 for i in range(10)]
    means = []
    for phase in (-step, step):
        path = data.path_samples(bench, stimulus, info, registers["FE_GAIN"], taps, phase)
        y, yhat = path["y"][300:-16], path["yhat"][300:-16]
        means.append(float(np.mean(y[:-1] * yhat[1:] - y[1:] * yhat[:-1])))
    return (means[1] - means[0]) / (2 * step)


# Residual phase at rate and media speed
test_table(timing_case, {
    "timing_low_slow":  (1.92, -0.002),
    "timing_low_fast":  (1.92,  0.002),
    "timing_high_slow": (3.6,  -0.002),
    "timing_high_fast": (3.6,   0.002),
})


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@check("timing_low_slow")
@check("timing_low_fast")
@check("timing_high_slow")
@check("timing_high_fast")
def check_timing(gen_dir, run_dir):
    """Group residuals of the T-instants, each within 3% of T from bit 300 on.

    Probe cycle j of a gate is taken as gate cycle j, and its NCO phase as
    the place of the first T-instant of block j (or j + 1, as the first
    cycle shows) in samples from that block's start, before the correction
    D, whose mean over a group is near zero once the loop tracks.
    """
    errors = []
    stored = np.load(os.path.join(gen_dir, "timing.npz"))
    period = float(stored["period"][0])
    for k, (rise, origin) in enumerate(zip(stored["rise"], stored["preamble"])):
        words = scr.read_image(os.path.join(run_dir, f"timing{k}.dump"))
        if any(w is None for w in words):
            errors.append(f"gate {k}: timing capture incomplete")
            continue
        samples = []
        for w in words:
            samples.extend([w & 0xFFFF, w >> 16])
        lanes = np.asarray(samples, dtype=np.int64).reshape(-1, 8)
        phase = [signed(int(r[3]) | (int(r[4]) << 16) | ((int(r[5]) & 3) << 32), 34) / 2.0 ** 28
                 for r in lanes]
        # A gate starts with P = 0, so the first cycle tells whether the
        # probe carries the block's own phase (0) or the next block's.
        step = float(stored["step"][0])
        following = 8.0 - step * np.floor(8.0 / step + 1e-9)
        if phase[0] == 0.0:
            lead = 0
        elif abs(phase[0] - following) < 0.01:
            lead = 1
        else:
            errors.append(f"gate {k}: NCO phase {phase[0]:.4f} in the first gate cycle, "
                          f"neither 0 nor the next block's {following:.4f}")
            continue
        times = 8.0 * (rise + lead + np.arange(len(phase))) + np.asarray(phase)
        position = (times - origin) / period
        error = position - np.rint(position)
        keep = np.rint(position) >= 300
        error = error[keep]
        groups = len(error) // 2
        if groups == 0:
            errors.append(f"gate {k}: capture ends before bit 300")
            continue
        # One T-instant a cycle is seen, so a group of 16 T-samples is about
        # two cycles at 3.6 Gb/s and four at 1.92 Gb/s.
        size = max(2, int(round(16 * period / 8.0)))
        groups = len(error) // size
        residual = error[:groups * size].reshape(groups, size).mean(axis=1)
        worst = float(np.max(np.abs(residual)))
        mm = np.asarray([signed(int(r[0]), 16) for r in lanes])
        settled = mm[np.rint((8.0 * (rise + lead + np.arange(len(mm))) - origin) / period)
                     >= 300]
        lanes_per_cycle = 8.0 / period
        field_phase = 256.0 * settled.mean() / (float(stored["mm_gain"][0]) * lanes_per_cycle)
        print(f"check: gate {k} residual max {worst:.4f} T over {groups} groups "
              f"({'next' if lead else 'own'} block phase); phase error field mean "
              f"{settled.mean():.1f} rms {settled.std():.1f}, about {field_phase:+.4f} T by "
              "the model's error slope")
        if worst > PHASE_BOUND:
            errors.append(f"gate {k}: residual phase {worst:.4f} T above {PHASE_BOUND} T")
    return errors


@test
def scope_stalled_drain(build_dir):
    """Gate rises while a capture drains into a stalled port are ignored and counted.

    Nothing lands outside the region, and the scope queued behind completes.
    """
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=400) for _ in range(6)]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    cycles = adc_cycles(stimulus)
    pre, post = 256, 256
    region = 0x1000
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    s.wait_line(first.fall_cycle + 200)
    s.push(data.scope_descriptor("adc", "rise", pre, post, offset=0, length=region,
                                 cookie=0x760))
    s.push(data.scope_descriptor("adc", "rise", pre, post, offset=region, length=region,
                                 cookie=0x761))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.comment("the port stalls from the trigger until three more gates have risen")
    s.wait_line(infos[0].rise_cycle + 2)
    s.axi_ready(0)
    s.wait_line(infos[3].rise_cycle + 100)
    s.rd("RING_WR", 1)
    s.axi_ready(100)
    s.ring(2, RECORD_TIMEOUT)
    expect_scope(bench, build_dir, 1, 0x760, "scope0.hex", cycles, infos[0].rise_cycle, pre,
                 post, lane=0, ignored=3)
    s.ring(3, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_scope(bench, build_dir, 2, 0x761, "scope1.hex", cycles, infos[4].rise_cycle, pre,
                 post, offset=region, lane=0)
    s.nowrite(CAPTURE_BASE + 2 * (pre + post), region - 2 * (pre + post))
    s.nowrite(CAPTURE_BASE + region + 2 * (pre + post), CAPTURE_WINDOW - region - 2 * (pre + post))
    s.wait_play()
    return finish(bench, build_dir)


@test
def scope_abort(build_dir):
    """Abort while the ring fills and while a capture drains; the next scope starts empty.

    The last scope triggers on the first gate rise after it starts, with pre
    far larger than what was written, so its samples before T0 count only
    the cycles since its own start.
    """
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500) for _ in range(4)]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    cycles = adc_cycles(stimulus)
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    s.wait_line(first.fall_cycle + 200)
    s.comment("abort while the ring fills, the level is never reached")
    s.push(data.scope_descriptor("adc", "level", 1024, 1024, level=0x7FFF, cookie=0x770))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.wait_line(infos[0].rise_cycle + 300)
    s.rd("STATUS", 0x2, 0x2)
    bench.push_abort(0x771)
    s.ring(3, RECORD_TIMEOUT)
    data.expect_data_record(s, 1, "scope", "ABORTED", 0x770, length=0)
    s.records = 2
    expect_abort(bench, 0x771)
    s.nowrite(CAPTURE_BASE, CAPTURE_WINDOW)

    s.comment("abort while the capture drains into a stalled port")
    s.wait_line(infos[0].fall_cycle + 200)
    s.push(data.scope_descriptor("adc", "rise", 4096, 4096, cookie=0x772))
    s.wait_line(infos[1].rise_cycle + 2)
    s.axi_ready(5)
    s.wait_line(infos[1].rise_cycle + 700)
    bench.push_abort(0x773)
    s.idle(100)
    s.axi_ready(100)
    s.ring(5, RECORD_TIMEOUT)
    s.expect_head(3, "scope", "ABORTED", 0x772)
    s.expect_zero_counters(3)
    s.records = 4
    expect_abort(bench, 0x773)
    s.rd("STATUS", 0, 0x2)
    s.dump_memory(CAPTURE_BASE, 2 * (4096 + 4096) // 4, "drained.dump")
    s.dump_memory(scr.RING_BASE + 3 * 256, 64, "drained.record")

    s.comment("the next scope starts with an empty ring, pre larger than what it wrote")
    s.forget(CAPTURE_BASE, CAPTURE_WINDOW)
    s.wait_line(infos[2].rise_cycle - 120)
    s.push(data.scope_descriptor("adc", "rise", 16384, 256, cookie=0x774))
    s.ring(6, infos[2].fall_cycle + RECORD_TIMEOUT)
    s.dump_memory(CAPTURE_BASE, 2 * (16384 + 256) // 4, "scope.dump")
    s.dump_memory(scr.RING_BASE + 5 * 256, 64, "record.dump")
    s.wait_play()
    trigger = infos[2].rise_cycle
    words = data.sample_words(cycles[trigger - 200:trigger + 32].reshape(-1))
    scr.write_image(build_dir, "window.hex", words)
    drained = infos[1].rise_cycle
    words = data.sample_words(cycles[drained - 512:drained + 512].reshape(-1))
    scr.write_image(build_dir, "drained.hex", words)
    np.savez(os.path.join(build_dir, "scope.npz"), window_start=np.array([trigger - 200]),
             trigger=np.array([trigger]), post=np.array([256]),
             pushed=np.array([infos[2].rise_cycle - 120]))
    open(os.path.join(build_dir, "check"), "w").close()
    return finish(bench, build_dir)


@check("scope_abort")
def check_scope_abort(gen_dir, run_dir):
    """The last capture holds only cycles from its own start up to T0 + post."""
    errors = []
    stored = np.load(os.path.join(gen_dir, "scope.npz"))
    expected = [int(line, 16) for line in open(os.path.join(gen_dir, "window.hex"))]
    record = scr.read_image(os.path.join(run_dir, "record.dump"))
    memory = scr.read_image(os.path.join(run_dir, "scope.dump"))
    head = record[0]
    if head != (3 | (0 << 8) | (0x774 << 16)):
        return [f"record head {head:08x}, scope DONE 0x774 expected"]
    before, after = record[59], record[60]
    post = int(stored["post"][0])
    trigger = int(stored["trigger"][0])
    window_start = int(stored["window_start"][0])
    pushed = int(stored["pushed"][0])
    if after != post:
        errors.append(f"samples from T0 on {after}, {post} expected")
    if before % 8 or before // 8 > trigger - pushed or before == 0:
        errors.append(f"samples before T0 {before}, at most {8 * (trigger - pushed)} possible "
                      "since the push")
    words = (before + after) // 2
    if record[58] != 2 * (before + after):
        errors.append(f"LENGTH {record[58]}, {2 * (before + after)} expected")
    first_cycle = trigger - before // 8
    offset = 4 * (first_cycle - window_start)
    if offset < 0:
        errors.append("capture reaches back before the model window")
    elif memory[:words] != expected[offset:offset + words]:
        errors.append("captured samples differ from the ADC samples up to T0 + post")
    if any(w is not None for w in memory[words:]):
        errors.append("words written after the capture")
    print(f"check: {before} samples before T0, {after} from T0 on")

    # The capture aborted while it drained holds a prefix of its window
    expected = [int(line, 16) for line in open(os.path.join(gen_dir, "drained.hex"))]
    record = scr.read_image(os.path.join(run_dir, "drained.record"))
    memory = scr.read_image(os.path.join(run_dir, "drained.dump"))
    length = record[58]
    if length % 16 or length >= 4 * len(expected):
        errors.append(f"aborted capture LENGTH {length}, a part of {4 * len(expected)} expected")
    else:
        if memory[:length // 4] != expected[:length // 4]:
            errors.append("aborted capture differs from the start of its window")
        if any(w is not None for w in memory[length // 4:]):
            errors.append("aborted capture wrote beyond its LENGTH")
    if record[56] | ((record[57] & 0xFF) << 32) != CAPTURE_BASE and length:
        errors.append(f"aborted capture ADDRESS {record[57]:02x}{record[56]:08x}")
    print(f"check: aborted capture wrote {length} of {4 * len(expected)} bytes")
    return errors


@test
def scope_queued(build_dir):
    """Two scopes queued to separate regions, and a scope beside a running measure."""
    bench = data_bench(3.0)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500) for _ in range(4)]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    cycles = adc_cycles(stimulus)
    bits = bench.checked_per_gate("prbs15", "epr4", infos[2:4])
    measure = bench.measure_model("prbs15", "epr4", bits[0] + bits[1] // 2, infos[2:4])
    region = 0x2000
    s.timeout(infos[-1].fall_cycle + 200000)
    s.play()
    s.wait_line(first.fall_cycle + 200)
    s.push(data.scope_descriptor("adc", "rise", 1024, 1024, offset=0, length=region,
                                 cookie=0x780))
    s.push(data.scope_descriptor("adc", "fall", 1024, 512, offset=region, length=region,
                                 cookie=0x781))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.ring(2, infos[0].fall_cycle + RECORD_TIMEOUT)
    expect_scope(bench, build_dir, 1, 0x780, "scope0.hex", cycles, infos[0].rise_cycle, 1024,
                 1024, lane=0)
    s.comment("the second scope starts after the first one's record, inside the same gate")
    s.ring(3, infos[1].fall_cycle + RECORD_TIMEOUT)
    expect_scope(bench, build_dir, 2, 0x781, "scope1.hex", cycles, infos[0].fall_cycle - 1,
                 1024, 512, offset=region, lane=7)
    s.nowrite(CAPTURE_BASE + 2 * region, CAPTURE_WINDOW - 2 * region)

    s.comment("a scope beside a measure in the same gates")
    s.wait_line(infos[1].fall_cycle + 200)
    bench.push_measure("prbs15", "epr4", bits[0] + bits[1] // 2, cookie=0x782, adapt=False)
    s.push(data.scope_descriptor("adc", "rise", 512, 512, offset=2 * region, length=region,
                                 cookie=0x783))
    s.ring(4, infos[2].fall_cycle + RECORD_TIMEOUT)
    expect_scope(bench, build_dir, 3, 0x783, "scope2.hex", cycles, infos[2].rise_cycle, 512,
                 512, offset=2 * region, lane=0)
    s.ring(5, infos[3].fall_cycle + RECORD_TIMEOUT)
    s.records = 4
    bench.expect_measure(measure, 0x782, "DONE")
    s.wait_play()
    return finish(bench, build_dir)


@test
def stream_behind_capture(build_dir):
    """Stream of bits and flags at 3.6 Gb/s while eight 16-beat capture bursts drain (R4).

    The port accepts writes on 60% of cycles. The stream must not overflow,
    and both the stream and the capture must be exact.
    """
    bench = data_bench(3.6)
    s = bench.script
    first, commit_model = commit_gate(bench)
    infos = stream_gates(bench, 4, samples=GATE_BITS)
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    cycles = adc_cycles(stimulus)
    gates = [data.gate_bits(bench, info, "prbs15") for info in infos]
    s.timeout(infos[-1].fall_cycle + 200000)
    s.axi_ready(60)
    s.play()
    s.wait_line(first.rise_cycle + 20)
    s.push(data.stream_descriptor(4, errors=True, cookie=0x790))
    s.push(data.scope_descriptor("adc", "rise", 512, 512, cookie=0x791))
    s.ring(1, RECORD_TIMEOUT)
    expect_commit(bench, commit_model)
    s.ring(3, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_scope(bench, build_dir, 1, 0x791, "scope.hex", cycles, infos[0].rise_cycle, 512, 512,
                 lane=0)
    expect_streams(bench, build_dir, gates, [stream_spec(count=4, record=2, cookie=0x790)])
    s.rd("IRQ_STATUS", 0, IRQ_OVERRUN | IRQ_TRUNCATED)
    s.wait_play()
    return finish(bench, build_dir)


# ---------------------------------------------------------------------------
# Engines together
# ---------------------------------------------------------------------------
@test
def engines_together(build_dir):
    """Measure, scope, stream and histo in the same gates, each exact.

    The histo covers two gates, the measure ends in the third and the
    stream covers three, so the records come in a known order.
    """
    bench = data_bench(3.0)
    s = bench.script
    infos = stream_gates(bench, 3, samples=4300, gap_cycles=64)
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    cycles = adc_cycles(stimulus)
    per_gate = bench.checked_per_gate("prbs15", "epr4", infos)
    bits = per_gate[0] + per_gate[1] + per_gate[2] // 2
    measure = bench.measure_model("prbs15", "epr4", bits, infos)
    gates = [data.gate_bits(bench, info, "prbs15") for info in infos]
    adc = np.concatenate([data.gate_adc(stimulus, info) for info in infos[:2]])
    bins = data.histogram(adc, 0, 128)
    s.timeout(infos[-1].fall_cycle + 200000)
    bench.start()
    windows(bench)
    s.axi_ready(70)
    bench.push_measure("prbs15", "epr4", bits, cookie=0x7A0, adapt=False)
    s.push(data.scope_descriptor("adc", "rise", 512, 512, cookie=0x7A1))
    s.push(data.stream_descriptor(3, errors=True, cookie=0x7A2))
    s.push(data.histo_descriptor("adc", 2, 0, 128, cookie=0x7A3))
    s.idle(100)
    s.rd("STATUS", 0xF, 0xF)
    s.play()
    s.ring(4, infos[-1].fall_cycle + RECORD_TIMEOUT)
    expect_scope(bench, build_dir, 0, 0x7A1, "scope.hex", cycles, infos[0].rise_cycle, 512, 512,
                 lane=0)
    image(build_dir, "histo.hex", bins)
    s.mem(HISTO_BASE, data.HISTO_BINS, "histo.hex")
    data.expect_data_record(s, 1, "histo", "DONE", 0x7A3, address=HISTO_BASE,
                            length=data.HISTO_BYTES, results=[len(adc), 0, 2, 0, 0])
    s.records = 2
    bench.expect_measure(measure, 0x7A0, "DONE")
    expect_streams(bench, build_dir, gates, [stream_spec(count=3, record=3, cookie=0x7A2)])
    s.rd("STATUS", 0, 0xF)
    s.wait_play()
    return finish(bench, build_dir)


def start_all_engines(bench, last, cookie):
    """An unbounded measure, scope, stream and histo, cookies from cookie up."""
    s = bench.script
    s.timeout(last.fall_cycle + 200000)
    bench.start()
    windows(bench)
    s.axi_ready(70)
    bench.push_measure("prbs15", "epr4", 0, cookie=cookie, adapt=False)
    s.push(data.scope_descriptor("adc", "level", 512, 512, level=0x7FFF, cookie=cookie + 1))
    s.push(data.stream_descriptor(0, errors=True, cookie=cookie + 2))
    s.push(data.histo_descriptor("adc", 10, 0, 128, cookie=cookie + 3))
    s.play()


@test
def engines_abort(build_dir):
    """An abort with all four engines active, mid-gate: ABORTED in engine order."""
    bench = data_bench(3.0)
    s = bench.script
    infos, gates = stream_gate_bits(bench, 3, samples=4300, gap_cycles=64)
    full = bench.measure_model("prbs15", "epr4", 0, infos[:2])
    ranges = {name: (0, full.counter(name)) for name in checker.COUNTER_NAMES}
    ranges["GATES"] = (2, 2)
    ranges["MSE"] = (0, max(full.counter("CHECKED"), 1) * 4096)
    start_all_engines(bench, infos[-1], 0x7B0)
    s.wait_line(infos[1].rise_cycle + 550)
    s.rd("STATUS", 0xF, 0xF)
    bench.push_abort(0x7B4)
    s.ring(5, RECORD_TIMEOUT)
    bench.expect_measure(full, 0x7B0, "ABORTED", ranges=ranges)
    for k, opcode in ((1, "scope"), (3, "histo")):
        s.expect_head(k, opcode, "ABORTED", 0x7B0 + k)
        s.expect_zero_counters(k)
    s.records = 4
    expect_abort(bench, 0x7B4)
    s.rd("STATUS", 0, 0xF)
    s.comment("the first gate and its trailer are in memory, then gate 1 cut by the abort")
    expect_streams(bench, build_dir, gates,
                   [stream_spec(count=2, record=2, status="ABORTED", cookie=0x7B2,
                                cut=data.TRAILER_ABORT)])
    s.nowrite(CAPTURE_BASE, CAPTURE_WINDOW)
    s.nowrite(HISTO_BASE, HISTO_WINDOW)
    s.wait_play()
    return finish(bench, build_dir)


@test
def engines_reset(build_dir):
    """Reset with all four engines active, an access in the first cycle after it, then work."""
    bench = data_bench(3.0)
    s = bench.script
    infos = stream_gates(bench, 4, samples=4300, gap_cycles=400)
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    adc = data.gate_adc(stimulus, infos[3])
    bins = data.histogram(adc, 1, 100)
    start_all_engines(bench, infos[-1], 0x7C0)
    s.wait_line(infos[1].rise_cycle + 300)
    s.rd("STATUS", 0xF, 0xF)
    s.reset(16)
    s.rd("ID", 0x57475844)
    s.rd("STATUS", 0, 0xCF)
    s.rd("RING_WR", 0)
    s.rd("QUEUE_STATUS", 0x200)
    s.rd("IRQ_STATUS", 0)
    s.rd(scr.REG["DMA_WINDOW0"] + 0x48, 0)
    for i in (0, 1, 7):
        s.rdcnt(i, 0)
    s.comment("a histo after the reset counts the fourth gate exactly")
    s.idle(50)
    s.forget(HISTO_BASE, HISTO_WINDOW)
    s.record_ring(8)
    windows(bench)
    s.wait_line(infos[2].rise_cycle + 20)
    s.push(data.histo_descriptor("adc", 1, 1, 100, cookie=0x7C4))
    s.ring(1, infos[3].fall_cycle + RECORD_TIMEOUT)
    image(build_dir, "histo.hex", bins)
    s.mem(HISTO_BASE, data.HISTO_BINS, "histo.hex")
    data.expect_data_record(s, 0, "histo", "DONE", 0x7C4, address=HISTO_BASE,
                            length=data.HISTO_BYTES, results=[len(adc), 0, 1, 0, 0])
    s.wait_play()
    return finish(bench, build_dir)


@test
def histo_beside_measures(build_dir):
    """Measure M1 runs while histo H and measure M2 wait with a new setup (R15).

    M1 keeps its setup and counts exactly, H counts with its own mapping,
    and a histo with commit_setup is refused with cause 8.
    """
    bench = data_bench(3.0)
    s = bench.script
    infos = [bench.gate("prbs15", samples=4300, gap_cycles=1500) for _ in range(4)]
    stimulus, _ = channel.build_stimulus(bench.track)
    bench.stimulus_override = stimulus
    per_gate = bench.checked_per_gate("prbs15", "epr4", infos[:2])
    bits_one = per_gate[0] + per_gate[1] // 2
    first = bench.measure_model("prbs15", "epr4", bits_one, infos[:2])
    new_setup = checker.Setup(custom_target=bench.setup.custom_target, verify_len=32)
    per_gate_two = bench.checked_per_gate("prbs15", "epr4", infos[2:3], setup=new_setup)
    bits_two = per_gate_two[0] // 2
    second = bench.measure_model("prbs15", "epr4", bits_two, infos[2:3], setup=new_setup)
    adc = np.concatenate([data.gate_adc(stimulus, info) for info in infos[1:3]])
    bins = data.histogram(adc, 2, 90)
    s.timeout(infos[-1].fall_cycle + 200000)
    bench.start()
    windows(bench)
    bench.push_measure("prbs15", "epr4", bits_one, cookie=0x7D0, adapt=False)
    s.play()
    s.wait_line(infos[0].rise_cycle + 50)
    s.wr("CHK_VERIFY", 32)
    s.wr("CONTROL", 1)
    bad = data.histo_descriptor("adc", 2, 2, 90, cookie=0x7D1, commit=True)
    s.push(bad)
    s.push(data.histo_descriptor("adc", 2, 2, 90, cookie=0x7D2))
    bench.push_measure("prbs15", "epr4", bits_two, cookie=0x7D3, adapt=False, commit=True)
    s.ring(1, RECORD_TIMEOUT)
    bench.expect_plain("histo", "DESC_ERROR", 0x7D1, 8)
    s.ring(2, infos[1].fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(first, 0x7D0, "DONE")
    s.rd("CONTROL", 1)
    s.ring(4, infos[2].fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(second, 0x7D3, "DONE")
    image(build_dir, "histo.hex", bins)
    s.mem(HISTO_BASE, data.HISTO_BINS, "histo.hex")
    data.expect_data_record(s, 3, "histo", "DONE", 0x7D2, address=HISTO_BASE,
                            length=data.HISTO_BYTES, results=[len(adc), 0, 2, 0, 0])
    s.rd("CONTROL", 0)
    s.wait_play()
    return finish(bench, build_dir)


for _name in ("stream_defaults", "stream_bits_only", "stream_gates_low_slow",
              "stream_gates_low_fast", "stream_gates_high_slow", "stream_gates_high_fast",
              "stream_long_low_slow", "stream_long_low_fast", "stream_long_high_slow",
              "stream_long_high_fast", "stream_regions", "stream_truncated", "stream_overrun",
              "stream_behind_capture", "engines_together", "engines_abort"):
    check(_name)(check_streams)

