# ---------------------------------------------------------------------------
# cases_review.py  Top-level tests of gates that rise 40 cycles apart
# ---------------------------------------------------------------------------

import checker
from bench import CUSTOM_TARGET, Bench, RECORD_TIMEOUT
from cases import finish, test_table
from cases_data import windows

PATTERN = "prbs15"

# Gates that rise RISE_CYCLES apart, the closest the interface allows, each
# high for TINY_CYCLES and closing inside its preamble
RISE_CYCLES = 40
TINY_CYCLES = 20
TINY_PREAMBLE = 40
WHOLE_SAMPLES = 4300

# The mark is searched only from bit 240, past the end of every tiny gate,
# so that no tiny gate can find one in its preamble, and sync misses in a
# row never end the measure
SETUP = checker.Setup(custom_target=CUSTOM_TARGET, sync_start=240, sync_length=32, sync_fail=0)


def tiny_run_case(build_dir, rate, tiny_gates):
    """One measure over a run of tiny gates and a whole gate, all 40 cycles apart.

    Every tiny gate lies wholly in its preamble and has no mark, so each is
    a measured gate and a sync miss. The whole gate rises 40 cycles after
    the last tiny one, while seven gates are still between the front end
    and the detector output, and the measure ends DONE halfway through its
    checked bits. The context queue, the equalizer's gate queues and the
    copies behind the detector must keep every gate's context apart for the
    counters to match the model.
    """
    bench = Bench(rate=rate, pw50=2.0, setup=SETUP)
    s = bench.script
    tiny = [bench.gate(PATTERN, cycles=TINY_CYCLES, preamble=TINY_PREAMBLE, sync=False,
                       ends_in_preamble=True, gap_cycles=RISE_CYCLES - TINY_CYCLES)
            for _ in range(tiny_gates)]
    whole = bench.gate(PATTERN, samples=WHOLE_SAMPLES, gap_cycles=1500)
    infos = tiny + [whole]
    bits = bench.checked_per_gate(PATTERN, "epr4", [whole])[0] // 2
    model = bench.measure_model(PATTERN, "epr4", bits, infos)

    s.timeout(whole.fall_cycle + 100000)
    s.axi_ready(60)
    bench.start()
    windows(bench)
    bench.push_measure(PATTERN, "epr4", bits, cookie=0x7A0, adapt=False)
    s.play()
    s.ring(1, whole.fall_cycle + RECORD_TIMEOUT)
    bench.expect_measure(model, 0x7A0, "DONE")
    s.wait_play()
    s.rd("STATUS", 0, 0xF)
    bench.notes.update(rises=[g.rise_cycle for g in infos], bits=bits,
                       gates=model.counter("GATES"), sync_miss=model.counter("SYNC_MISS"))
    return finish(bench, build_dir)


TINY_RUNS = {
    "close_tiny_gates_slow": (1.92, 10),
    "close_tiny_gates_fast": (3.6, 10),
}
test_table(tiny_run_case, TINY_RUNS)
