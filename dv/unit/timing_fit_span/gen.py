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

build = Path(sys.argv[1])
build.mkdir(parents=True, exist_ok=True)
rng = fit.loop.np.random.default_rng(SEED)
stream = fit.FitStream()
stream.idle(40)
for rate in (1.92, 3.6):
    for offset in (-0.002, 0.0, 0.002):
        for step in range(STEPS):
            stream.fit_gate(rng, rate, offset, DATA_BITS, fit.MODE_SPAN, (step + 0.5) / STEPS,
                            seed=SEED)
stream.idle(60)
fit.write(build, stream)
