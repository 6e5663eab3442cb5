# ---------------------------------------------------------------------------
# gen.py  Correction span of every window at both rate ends
# ---------------------------------------------------------------------------

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "timing_fit_phase"))
import fit_stimulus as fit  # noqa: E402

STEPS = 8
SEED = 42
DATA_BITS = 200

fit.write_sweep(sys.argv[1], SEED, (-0.002, 0.0, 0.002),
                [(step + 0.5) / STEPS for step in range(STEPS)], DATA_BITS, fit.MODE_SPAN)
