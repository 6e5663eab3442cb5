# ---------------------------------------------------------------------------
# fit_stimulus.py  Readback gates for the zero-phase start fit tests
# ---------------------------------------------------------------------------

import importlib.util
from pathlib import Path

_LOOP_PATH = Path(__file__).resolve().parent.parent / "timing_loop" / "gen.py"
_spec = importlib.util.spec_from_file_location("timing_loop_gen", _LOOP_PATH)
loop = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(loop)

MODE_RESIDUAL = 1
MODE_SPAN = 2
MODE_WINDOWS = 4

# Reset value of TR_FIT: the fit starts at T-sample 8 and covers 15 windows
FIT_START = getattr(loop, "FIT_START", 8)
FIT_LEN = getattr(loop, "FIT_LEN", 240)


class FitStream(loop.Stream):
    """Stream of the loop testbench with the starting phase of each gate kept."""

    def __init__(self):
        super().__init__()
        self.fractions = []

    def fit_gate(self, rng, rate, offset, data_bits, mode, fraction, noise=loop.NOISE_RMS,
                 seed=loop.SEED):
        self.fractions.append(fraction)
        self.gate(rng, rate, offset, data_bits, mode, loop.default_settings(), noise=noise,
                  start_fraction=fraction, seed=seed)


def write_sweep(build, seed, offsets, fractions, data_bits, mode, **options):
    """Gates at both rate ends for every offset and starting phase, written to build."""
    build = Path(build)
    build.mkdir(parents=True, exist_ok=True)
    rng = loop.np.random.default_rng(seed)
    stream = FitStream()
    stream.idle(40)
    for rate in (1.92, 3.6):
        for offset in offsets:
            for fraction in fractions:
                stream.fit_gate(rng, rate, offset, data_bits, mode, fraction, seed=seed, **options)
    stream.idle(60)
    write(build, stream)


def equalizer():
    rng = loop.np.random.default_rng(loop.SEED)
    code, _, _ = loop.design_equalizer(rng, loop.SAMPLE_RATE_GSPS / 3.6, loop.TARGETS["epr4"])
    return {"epr4": code}


def write(build, stream):
    """stream.hex and bits.hex as the loop testbench reads them, fit_gates.txt for ours."""
    code = equalizer()
    loop.write_files(build, stream, code)
    with open(Path(build) / "fit_gates.txt", "w") as out:
        out.write(f"{len(stream.lines)} {len(stream.gates)}\n")
        for g, fraction in zip(stream.gates, stream.fractions):
            fields = (
                g["first"], g["last"], g["mode"], g["step"], g["kp_acq"], g["ki_acq"],
                g["kp_trk"], g["ki_trk"], g["acq_len"], FIT_START, FIT_LEN,
                f"{g['period']:.12f}", f"{g['start_phase']:.9f}", g["bit_offset"], g["nbits"],
                f"{g['rate']:.2f}", f"{g['freq_offset']:.4f}", f"{fraction:.6f}",
                g["first_block"], g["last_block"], g["seed"])
            taps = [int(v) for v in code[g["target"]]] + list(loop.TARGETS[g["target"]])
            shift = loop.sampling_shift(loop.TARGETS[g["target"]])
            out.write(" ".join(str(v) for v in list(fields) + taps)
                      + f" {shift:.6f} {g['preamble_bits']}\n")
