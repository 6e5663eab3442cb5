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

build = Path(sys.argv[1])
build.mkdir(parents=True, exist_ok=True)
rng = fit.loop.np.random.default_rng(SEED)
stream = fit.FitStream()
stream.idle(40)
for rate in (1.92, 3.6):
    for offset in (-0.002, 0.002):
        for fraction in FRACTIONS:
            stream.fit_gate(rng, rate, offset, DATA_BITS, fit.MODE_WINDOWS, fraction, noise=0.0,
                            seed=SEED)
stream.idle(60)
fit.write(build, stream)
