# ---------------------------------------------------------------------------
# gen.py  Averager banks: every period class, phases, passes and backpressure
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_averager into the folder given.

The cases cover the three classes of P mod 16 (0, 1 to 7, 8 to 15), the PRBS
periods and user patterns, one, two and four phases, gates that end in the
middle of a block and of a pass, sparse and dense block streams, and DMA
backpressure.
"""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import avg_stim as stim  # noqa: E402

SEED = 31


def user_case(rng, name, length, **kwargs):
    words = [rng.getrandbits(32) for _ in range(stim.USER_WORDS)]
    return stim.Case(rng, name, pattern=6, user_len=length, user_words=words, **kwargs)


def main(out_dir):
    rng = random.Random(SEED)
    cases = []

    # P mod 16 = 15, one phase, short gates that end in mid-pass
    case = stim.Case(rng, "prbs7_one_phase", pattern=0, periods=3, phases=1, delay=30)
    first = True
    while not case.acc.done:
        case.gate(rng.randrange(300, 700), sync_at=rng.randrange(32, 60), cmd_first=int(first))
        first = False
    cases.append(case)

    # P mod 16 = 1, the period wrap meets a bank twice in most blocks
    case = user_case(rng, "user129_four_phases", 129, periods=2, phases=4, delay=200, ready=60,
                     skew=0.3)
    case.gates_until_done(nbits=2048, sync_at=45)
    cases.append(case)

    # P mod 16 = 7 with sparse blocks
    case = user_case(rng, "user135_two_phases", 135, periods=3, phases=2, delay=64, ready=30,
                     pw50=2.0, step=0x10C00000)
    case.gates_until_done(nbits=1500, sync_at=33, density=0.6)
    cases.append(case)

    # P mod 16 = 0
    case = user_case(rng, "user256_two_phases", 256, periods=2, phases=2, delay=100, pw50=3.0,
                     skew=-0.2, step=0x20000000)
    case.gates_until_done(nbits=3000, sync_at=52)
    cases.append(case)

    # P mod 16 = 15, PRBS9, four phases
    case = stim.Case(rng, "prbs9_four_phases", pattern=1, periods=1, phases=4, delay=250,
                     ready=80, skew=0.125)
    case.gates_until_done(nbits=4096, sync_at=40)
    cases.append(case)

    # P mod 16 = 3, user pattern just under the longest period class
    case = user_case(rng, "user1011_one_phase", 1011, periods=2, phases=1, delay=20, ready=50)
    case.gates_until_done(nbits=4000, sync_at=64)
    cases.append(case)

    # PRBS11, the longest period
    case = stim.Case(rng, "prbs11_two_phases", pattern=2, periods=1, phases=2, delay=150,
                     pw50=1.5, skew=0.4, step=0x10000000)
    case.gates_until_done(nbits=4096, sync_at=48)
    cases.append(case)

    stim.write(out_dir, cases)


if __name__ == "__main__":
    main(sys.argv[1])
