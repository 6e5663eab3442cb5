# ---------------------------------------------------------------------------
# gen.py  Noise-free preambles whose corrections split windows
# ---------------------------------------------------------------------------

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "timing_fit_phase"))
import fit_stimulus as fit  # noqa: E402

SEED = 43
DATA_BITS = 100

# Starting phases a third of a T or more away from the goal give corrections
# of that size, which the cycle boundaries cut inside most windows.
FRACTIONS = (0.15, 0.35, 0.65, 0.85)

fit.write_sweep(sys.argv[1], SEED, (-0.002, 0.002), FRACTIONS, DATA_BITS, fit.MODE_WINDOWS,
                noise=0.0)
