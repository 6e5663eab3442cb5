# ---------------------------------------------------------------------------
# gen.py  Starting phase over one T at both rate ends and 0.2 % offsets
# ---------------------------------------------------------------------------

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fit_stimulus as fit  # noqa: E402

STEPS = 16
SEED = 41

fit.write_sweep(sys.argv[1], SEED, (-0.002, 0.002), [step / STEPS for step in range(STEPS)],
                fit.loop.SWEEP_DATA_BITS, fit.MODE_RESIDUAL)
