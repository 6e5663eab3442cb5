# ---------------------------------------------------------------------------
# compare.py  phi(j) of the timing unit against the fit model
# ---------------------------------------------------------------------------

import math
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

# Largest difference of one window's phi(j), in T, that the quantization of
# the unit's phase arithmetic explains. The arctangent term is the worst
# angle error inside one cell of the 32 by 128 table on the normalized a and
# b, taken at the cell centre. The bias term is that error times the
# steepest slope of the harmonic bias, 0.19. The reciprocal term is the
# table's error on c(x) within 1 T as the Sample Path Arithmetic document
# bounds it. The last term is the mu truncation to 2^-10 samples of the
# T-instants from which the testbench forms c(x), at a T of 1.064 samples.
TOLERANCE_TERMS = {
    "arctangent table": 0.0080,
    "harmonic bias table": 0.0015,
    "reciprocal of nco_step": 0.0010,
    "logged T-instants": 0.0010,
}
TOLERANCE = sum(TOLERANCE_TERMS.values())

SPLIT_STEP = 0.01


def wrap(value):
    return value - round(value)


def split_window(corrections):
    """A correction reached the NCO inside the window.

    c(x) falls by the step's drift across a window, well under 0.005 T, and
    a correction moves it by far more.
    """
    return any(abs(b - a) > SPLIT_STEP for a, b in zip(corrections, corrections[1:]))


def read_log(path):
    gates = []
    with open(path) as log:
        for line in log:
            words = line.split()
            if not words:
                continue
            if words[0] == "gate":
                gates.append(dict(number=int(words[1]), rate=float(words[2]),
                                  offset=float(words[3]), fraction=float(words[4]),
                                  goal=0.5 if int(words[5]) else 0.0, windows=int(words[6]),
                                  rtl_count=int(words[7]), step=float(words[8]), rtl=[],
                                  samples=[], corrections=[], skips=[]))
            elif words[0] == "window":
                gates[-1]["rtl"].append(float(words[2]))
            elif words[0] == "samples":
                gates[-1]["samples"].append([int(v) for v in words[1:]])
            elif words[0] == "corrections":
                gates[-1]["corrections"].append([float(v) for v in words[1:]])
            elif words[0] == "skips":
                gates[-1]["skips"].append([int(v) for v in words[1:]])
    return gates


def main():
    try:
        from timing_fit import window_phis
    except ImportError as error:
        print(f"model comparison cannot run: {error}")
        return 2
    if TOLERANCE <= 0.0:
        print("model comparison cannot run: no tolerance")
        return 2
    gates = read_log(sys.argv[1])
    if not gates:
        print("model comparison cannot run: no gate in the log")
        return 2
    print("phi(j) tolerance %.4f T: %s" % (TOLERANCE, ", ".join(
        f"{name} {value:.4f}" for name, value in TOLERANCE_TERMS.items())))
    failed = 0
    worst = 0.0
    for gate in gates:
        label = (f"{gate['rate']:.2f} Gb/s {100 * gate['offset']:+.2f} % "
                 f"start {gate['fraction']:.2f} T")
        if gate["rtl_count"] < gate["windows"]:
            print(f"windows {label}: the unit gave phi(j) for {gate['rtl_count']} "
                  f"of {gate['windows']} windows")
            failed += 1
            continue
        samples = [v for window in gate["samples"] for v in window]
        corrections = [v for window in gate["corrections"] for v in window]
        skips = [v for window in gate["skips"] for v in window]
        if len(skips) != len(samples) or len(corrections) != len(samples):
            print(f"windows {label}: the log holds {len(samples)} T-samples, "
                  f"{len(corrections)} corrections and {len(skips)} skip counts")
            failed += 1
            continue
        model = [float(v) for v in window_phis(samples, corrections, gate["goal"],
                                               step=gate["step"], skips=skips)]
        if len(model) != gate["windows"]:
            print(f"windows {label}: the model gave {len(model)} phases for "
                  f"{gate['windows']} windows")
            failed += 1
            continue
        if any(math.isnan(v) for v in model):
            print(f"windows {label}: the model found a window without a usable tone")
            failed += 1
            continue
        split = sum(1 for window in gate["corrections"] if split_window(window))
        skipped = skips[-1] if skips else 0
        differences = [wrap(r - m) for r, m in zip(gate["rtl"], model)]
        steps = [(gate["rtl"][j] - gate["rtl"][j - 1]) - (model[j] - model[j - 1])
                 for j in range(1, len(model))]
        gate_worst = max(abs(d) for d in differences)
        worst = max(worst, gate_worst)
        print(f"windows {label}: {split} of {len(model)} windows split, {skipped} skips, "
              f"phi(j) off by at most {gate_worst:.4f} T")
        print("  unit  " + " ".join(f"{v:.4f}" for v in gate["rtl"]))
        print("  model " + " ".join(f"{v:.4f}" for v in model))
        if split == 0:
            print(f"windows {label}: no window split by a correction")
            failed += 1
        if gate_worst > TOLERANCE:
            print(f"windows {label}: phi(j) differs from the model by more than the tolerance")
            failed += 1
        if any(abs(s) > 0.5 for s in steps):
            print(f"windows {label}: phi(j) unwrapped to another turn than the model's")
            failed += 1
    print(f"windows summary: {len(gates)} gates, worst difference {worst:.4f} T, "
          f"{failed} failed checks")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
