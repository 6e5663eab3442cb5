#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# gen.py  Level table cases for detector_levels
# ---------------------------------------------------------------------------
#
# python3 dv/unit/detector_levels/gen.py BUILD_DIR
#
# Writes BUILD_DIR/cases.txt: the case count, then one line per case with
# tag, mode, p1, p2, g0 to g3 and, for copies 0 and 1, the taps in force,
# the eight quantized ML levels, the five prediction taps and the 32 squares
# of the whitened levels.

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "detector_stream"))
import det_model as model  # noqa: E402

SEED = 20261222
GAIN_MAX = 1023
TAP_MIN, TAP_MAX = -256, 255
ML, NP = 0, 1


def pr4(gain):
    return (gain, 0, -gain, 0)


def epr4(gain):
    return (gain, gain, -gain, -gain)


def table(target, mode, taps):
    """Taps in force, ML levels, prediction taps and squares of one copy."""
    taps = tuple(taps) if mode == NP else (0, 0)
    levels = [int(v) for v in model.half_levels(target)]
    pred = [int(v) for v in model.prediction_taps(target, taps)]
    squares = [int(v) ** 2 for v in model.np_levels(target, taps)]
    return list(taps) + levels + pred + squares


def cases(rng):
    gains = [512, 513, 600, 767, 768, 1000, 1022, 1023, 64, 255, 256, 511]
    gains += [int(g) for g in rng.integers(512, GAIN_MAX + 1, 24)]
    targets = [shape(g) for g in gains for shape in (pr4, epr4)]
    targets += [tuple(int(v) for v in rng.integers(-512, 512, 4)) for _ in range(12)]
    corner_taps = [(TAP_MIN, TAP_MIN), (TAP_MAX, TAP_MAX), (TAP_MIN, TAP_MAX), (0, 0)]
    for index, target in enumerate(targets):
        for mode in (ML, NP):
            if index % 3 == 0:
                taps = corner_taps[(index // 3) % len(corner_taps)]
            else:
                taps = tuple(int(v) for v in rng.integers(TAP_MIN, TAP_MAX + 1, 2))
            yield int(rng.integers(0, 2)), mode, taps, target


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen.py BUILD_DIR")
    rng = np.random.default_rng(SEED)
    copies = [((64, 64, -64, -64), ML), ((64, 64, -64, -64), ML)]
    lines = []
    for tag, mode, taps, target in cases(rng):
        copies[tag] = (target, mode)
        fields = [tag, mode, *taps, *target]
        for copy_target, copy_mode in copies:
            fields += table(copy_target, copy_mode, taps)
        lines.append(" ".join(str(v) for v in fields))
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    (out / "cases.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    print(f"gen: {len(lines)} cases")


if __name__ == "__main__":
    main()
