# ---------------------------------------------------------------------------
# gen.py  Starting phase over one T at both rate ends and 0.2 % offsets
# ---------------------------------------------------------------------------

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fit_stimulus as fit  # noqa: E402

STEPS = 16
SEED = 41

build = Path(sys.argv[1])
build.mkdir(parents=True, exist_ok=True)
rng = fit.loop.np.random.default_rng(SEED)
stream = fit.FitStream()
stream.idle(40)
for rate in (1.92, 3.6):
    for offset in (-0.002, 0.002):
        for step in range(STEPS):
            stream.fit_gate(rng, rate, offset, fit.loop.SWEEP_DATA_BITS, fit.MODE_RESIDUAL,
                            step / STEPS, seed=SEED)
stream.idle(60)
fit.write(build, stream)
