# ---------------------------------------------------------------------------
# gen.py  Averager results: peak and PW50 over pulse shapes and phases
# ---------------------------------------------------------------------------
"""Writes the bench files for tb_averager into the folder given.

Transition responses of PW50 1.5T to 3T, with the peak on and off the
sub-phase grid (T/8 among others), at one, two and four phases, give peak
values, times and widths that the design must match bit for bit. The model
checks its own results against a floating-point calculation on the same h
within the bounds of the specification. Two offset-only inputs put the peak
at the first and at the last sample of h.
"""

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "averager_banks"))
import avg_stim as stim  # noqa: E402

SEED = 83


def main(out_dir):
    rng = random.Random(SEED)
    cases = []
    shapes = [(1.5, 0.125, 4), (1.5, 0.0, 1), (2.0, 0.125, 2), (2.0, -0.3, 4), (2.5, 0.4, 1),
              (2.5, 0.125, 4), (3.0, 0.0, 2), (3.0, 0.125, 1), (1.8, 0.45, 4), (2.2, -0.1, 2)]
    for pw50, skew, phases in shapes:
        name = "pw50_%.1f_skew_%+.3f_x%d" % (pw50, skew, phases)
        case = stim.Case(rng, name, pattern=0, periods=2, phases=phases, delay=40, pw50=pw50,
                         skew=skew, amplitude=rng.choice([60.0, 150.0, 230.0]), noise=1.5)
        case.gates_until_done(nbits=1200, sync_at=40)
        cases.append(case)

    # a small response, where the fraction bits of H matter
    case = stim.Case(rng, "small_response", pattern=0, periods=1, phases=4, delay=40, pw50=2.4,
                     skew=0.2, amplitude=3.0, noise=0.3)
    case.gates_until_done(nbits=1200, sync_at=40)
    cases.append(case)

    # offset only: h rises to its last sample, or falls from its first
    for name, dc in (("peak_at_end", 40.0), ("peak_at_start", -40.0)):
        case = stim.Case(rng, name, pattern=0, periods=1, phases=1, delay=40, amplitude=0.0,
                         noise=0.0, dc=dc)
        case.gates_until_done(nbits=1200, sync_at=40)
        cases.append(case)

    # all-ones user pattern at a high level: h saturates, the peak is on the
    # saturated plateau and the right side has no crossing
    ones = [0xFFFFFFFF] * stim.USER_WORDS
    case = stim.Case(rng, "saturated_response", pattern=6, user_len=127, user_words=ones,
                     periods=600, phases=1, delay=40, amplitude=0.0, noise=0.0, dc=511.0)
    case.gates_until_done(nbits=4096, sync_at=40)
    cases.append(case)

    stim.write(out_dir, cases)


if __name__ == "__main__":
    main(sys.argv[1])
