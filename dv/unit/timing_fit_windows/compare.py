# ---------------------------------------------------------------------------
# compare.py  phi(j) of the timing unit against the fit model
# ---------------------------------------------------------------------------

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

# Largest difference of one window's phi(j), in T, that the quantization of
# the unit's phase arithmetic explains. The terms are listed in the
# comparison's output.
TOLERANCE_TERMS = {}
TOLERANCE = sum(TOLERANCE_TERMS.values())


def wrap(value):
    return value - round(value)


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
                                  rtl_count=int(words[7]), rtl=[], samples=[], corrections=[]))
            elif words[0] == "window":
                gates[-1]["rtl"].append(float(words[2]))
            elif words[0] == "samples":
                gates[-1]["samples"].append([int(v) for v in words[1:]])
            elif words[0] == "corrections":
                gates[-1]["corrections"].append([float(v) for v in words[1:]])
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
        model = [float(v) for v in window_phis(samples, corrections, gate["goal"])]
        if len(model) != gate["windows"]:
            print(f"windows {label}: the model gave {len(model)} phases for "
                  f"{gate['windows']} windows")
            failed += 1
            continue
        split = sum(1 for window in gate["corrections"]
                    if max(window) - min(window) > 0.01)
        differences = [wrap(r - m) for r, m in zip(gate["rtl"], model)]
        steps = [(gate["rtl"][j] - gate["rtl"][j - 1]) - (model[j] - model[j - 1])
                 for j in range(1, len(model))]
        gate_worst = max(abs(d) for d in differences)
        worst = max(worst, gate_worst)
        print(f"windows {label}: {split} of {len(model)} windows split, phi(j) off by at most "
              f"{gate_worst:.4f} T")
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
