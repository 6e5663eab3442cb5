# ---------------------------------------------------------------------------
# gen.py  Averager ends: sync and progress limits, aborts and reset
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_averager into the folder given.

The cases end with SYNC_FAIL, NO_PROGRESS, an abort in mid-pass, in the
correlation, in the output and in the calculation, and a reset in mid-pass
that is followed by a command armed in the first cycle after the reset.
Gates of an earlier command and gates that fail only for a while are mixed
into cases that still end with DONE.
"""

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "averager_banks"))
import avg_stim as stim  # noqa: E402

SEED = 57


def main(out_dir):
    rng = random.Random(SEED)
    cases = []

    # Sync misses below the limit, a gate of an earlier command first
    case = stim.Case(rng, "misses_below_limit", pattern=0, periods=4, phases=2, delay=60,
                     sync_fail=3, no_progress=4)
    case.gate(900, sync_at=40, cmd_first=0)
    case.gate(900, sync_at=40, cmd_first=1)
    case.gate(600, sync_at=None)
    case.gate(600, sync_at=None)
    case.gates_until_done(nbits=700, sync_at=50)
    cases.append(case)

    # SYNC_FAIL after three gates without a mark, in mid-pass
    case = stim.Case(rng, "sync_fail", pattern=1, periods=2, phases=1, delay=40, sync_fail=3,
                     no_progress=0)
    case.gate(600, sync_at=40, cmd_first=1)
    for _ in range(3):
        case.gate(800, sync_at=None)
    cases.append(case)

    # NO_PROGRESS: gates too short to reach the position due
    case = stim.Case(rng, "no_progress", pattern=1, periods=2, phases=2, delay=40, sync_fail=0,
                     no_progress=2)
    case.gate(400, sync_at=40, cmd_first=1)
    case.gate(200, sync_at=40)
    case.gate(150, sync_at=None)
    cases.append(case)

    # abort in mid-pass, in the middle of a gate
    case = stim.Case(rng, "abort_mid_pass", pattern=0, periods=8, phases=4, delay=30)
    case.gate(1000, sync_at=40, cmd_first=1)
    case.gate(1000, sync_at=40, stop_after=60)
    case.abort()
    case.extra_flags = stim.NO_GAP
    cases.append(case)

    # a short command after the abort still runs
    case = stim.Case(rng, "after_abort", pattern=0, periods=1, phases=1, delay=30)
    case.gates_until_done(nbits=400, sync_at=40)
    cases.append(case)

    # abort during the clear, the next command armed right after done
    case = stim.Case(rng, "abort_clearing", pattern=0, periods=1, phases=1, delay=30)
    case.entries = case.entries[:20]
    case.abort()
    case.extra_flags = stim.NO_GAP
    cases.append(case)

    case = stim.Case(rng, "after_clear_abort", pattern=0, periods=2, phases=4, delay=30)
    case.gates_until_done(nbits=600, sync_at=40)
    cases.append(case)

    # abort in the correlation
    case = stim.Case(rng, "abort_correlating", pattern=2, periods=1, phases=2, delay=80)
    case.gates_until_done(nbits=4096, sync_at=40)
    case.abort_after_passes(700)
    cases.append(case)

    # abort while the region is written, with backpressure
    case = stim.Case(rng, "abort_output", pattern=1, periods=1, phases=4, delay=80, ready=40)
    case.gates_until_done(nbits=4096, sync_at=40)
    case.abort_in_output(after_open=100)
    cases.append(case)

    # abort in the calculation after the region was closed
    case = stim.Case(rng, "abort_calculating", pattern=0, periods=2, phases=4, delay=80)
    case.gates_until_done(nbits=2000, sync_at=40)
    case.abort_in_output(after_close=300)
    cases.append(case)

    # reset in mid-pass, then a command armed in the first cycle after it
    case = stim.Case(rng, "reset_mid_pass", pattern=0, periods=6, phases=2, delay=30)
    case.gate(900, sync_at=40, cmd_first=1)
    case.gate(900, sync_at=40, stop_after=40)
    case.reset(3)
    cases.append(case)

    case = stim.Case(rng, "after_reset", pattern=0, periods=2, phases=2, delay=30)
    case.gates_until_done(nbits=700, sync_at=40)
    cases.append(case)

    stim.write(out_dir, cases)


if __name__ == "__main__":
    main(sys.argv[1])
