# ---------------------------------------------------------------------------
# cases_np.py  Noise-predictive detector figures against the model
# ---------------------------------------------------------------------------

import json
import os

import numpy as np

import calibrate
import channel
import checker
import npml
import reference
import script as scr
from bench import Bench
from cases import check, finish, test
from cases_path import (fit_first_gate, free_ranges, gate_receiver, measure_model, model_receive,
                        noise_at_rate, path_registers, play_measures, settle_noise)

RATE = 2.7
PW50 = 2.5
AMPLITUDE = 90.0
PER_GATE = 16000
SKIP = 64

BER_RATIO = 1.3
TAP_TOLERANCE = 0.05
GAIN_TOLERANCE_DB = 0.3


# ---------------------------------------------------------------------------
# Model pieces
# ---------------------------------------------------------------------------

def model_gate(bench, stimulus, info):
    """Floating-point receiver over one gate's data bits, with its error sequence."""
    result, levels = model_receive(bench, stimulus, info, "epr4", phase=0.0)
    result["e"] = result["y"] - reference.ideal_output(result["bits"], levels)
    return result, levels


def instance_errors(bench, stimulus, info, fe_gain, codes):
    """Equalizer error e(k) over a gate's data bits in the instance's arithmetic.

    The T-samples come from the timing unit's sub-filters at the true
    instants, and the front end, T-samples and equalizer outputs are rounded
    as the instance rounds them.
    """
    levels = np.asarray(checker.target_levels("epr4", bench.setup), dtype=np.float64)
    span = slice(info.data_bit, info.data_end_bit)
    bits = bench.track.bits()[span]
    times = bench.sample_times(info)[span]
    front = calibrate.frontend(stimulus.samples, fe_gain)
    x = np.clip(np.rint(reference.interpolate_farrow(front, times)), -512, 511)
    matrix = calibrate.causal_matrix(x, bench.delay("epr4"))
    y = np.clip(np.rint(matrix @ (np.asarray(codes) / calibrate.TAP_UNITY)), -512, 511)
    return (y - reference.ideal_output(bits, levels))[SKIP:-SKIP]


def np_ber(results, p1, p2):
    """Errors and bits of the NPML detector over received gates."""
    errors = bits = 0
    for result, levels in results:
        decided = npml.npml_detect(result["y"], levels, p1, p2)
        errors += int(np.sum(decided[SKIP:] != result["bits"][SKIP:]))
        bits += len(decided) - SKIP
    return errors, bits


def ml_ber(results):
    errors = sum(int(result["errors"][SKIP:].sum()) for result, _ in results)
    bits = sum(len(result["errors"]) - SKIP for result, _ in results)
    return errors, bits


def predictor_of(results):
    return npml.least_squares_predictor(
        np.concatenate([result["e"][SKIP:-SKIP] for result, _ in results]))


def noise_for_np_ber(config, levels, target_ber=1e-3, bits=100000):
    """ADC noise rms at which the floating-point NPML receiver gives target_ber."""
    receive = gate_receiver(config, levels, config.seed + 100, bits)

    def ber(noise):
        result, written = receive(noise)
        result["e"] = result["y"] - reference.ideal_output(written, levels)
        errors, count = np_ber([(result, levels)], *predictor_of([(result, levels)]))
        return max(errors / count, 1e-7)

    return noise_at_rate(ber, 1.0, 20.0, 10, target_ber)


class NpMedia:
    """Gates of one channel at the noise where the model's NPML gives 1e-3.

    The noise is settled on the first six gates of this very media. The
    model's predictor is the least-squares one of its own error sequence, and
    the instance's taps are the least-squares predictor of the error that its
    own arithmetic forms with the fitted gain and equalizer taps.
    """

    def __init__(self, gates, seed=9, settle_gates=6):
        self.bench = Bench(rate=RATE, pw50=PW50, amplitude=AMPLITUDE, seed=seed)
        bench = self.bench
        self.levels = np.asarray(checker.target_levels("epr4", bench.setup), dtype=np.float64)
        noise = noise_for_np_ber(bench.config, self.levels)
        self.infos = [bench.gate("prbs31", samples=PER_GATE + 400) for _ in range(gates)]
        stimulus, clean = channel.build_stimulus(bench.track)
        unit = channel.unit_noise(bench.config, len(clean))

        def settle():
            results = [model_gate(bench, stimulus, info) for info in self.infos[:settle_gates]]
            errors, bits = np_ber(results, *predictor_of(results))
            return errors / bits

        self.noise = settle_noise(bench, stimulus, clean, unit, noise, settle)
        bench.config.noise_rms = self.noise
        self.stimulus = stimulus
        self.fe_gain, self.codes, self.fit_snr = fit_first_gate(bench, stimulus, self.infos[0],
                                                                self.levels)
        self.results = [model_gate(bench, stimulus, info) for info in self.infos]
        self.model_taps = predictor_of(self.results[:settle_gates])
        errors = np.concatenate([instance_errors(bench, stimulus, info, self.fe_gain, self.codes)
                                 for info in self.infos[:settle_gates]])
        self.instance_taps = npml.least_squares_predictor(errors)
        self.tap_codes = npml.quantize_taps(*self.instance_taps)

    def registers(self, np_ctrl, tap_codes=None):
        codes = self.tap_codes if tap_codes is None else tap_codes
        return path_registers(self.fe_gain, self.codes, NP_TAPS=scr.np_taps_word(*codes),
                              NP_CTRL=np_ctrl)

    def decisions(self, index, mode):
        result, levels = self.results[index]
        if mode == "ml":
            return result["decided"]
        return npml.npml_detect(result["y"], levels, *self.model_taps)

    def measure_model(self, mode, bits, first_gate):
        """Checker model of a measure from gate first_gate on, and the gate it ends in."""
        model, last = measure_model(self.bench, self.infos, bits,
                                    lambda index: self.decisions(index, mode), first_gate)
        if model.status is None:
            raise ValueError(f"{mode} measure of {bits} bits needs more gates")
        return model, last


def gates_for(bits):
    return int(np.ceil(bits / (PER_GATE - 500))) + 1


def write_plan(build_dir, plan, judged=True):
    os.makedirs(build_dir, exist_ok=True)
    with open(os.path.join(build_dir, "np_plan.json"), "w") as handle:
        json.dump(plan, handle, indent=1)
    if judged:
        open(os.path.join(build_dir, "check"), "w").close()


def read_plan(gen_dir):
    with open(os.path.join(gen_dir, "np_plan.json")) as handle:
        return json.load(handle)


def read_record(run_dir, name):
    image = scr.read_image(os.path.join(run_dir, name))
    if len(image) != scr.RECORD_BYTES // 4 or any(word is None for word in image):
        raise ValueError(f"{name}: record not written whole")
    return image


def record_counter(image, name):
    i = checker.COUNTER[name]
    return image[4 + 2 * i] | ((image[5 + 2 * i] & 0xFFFF) << 32)


def record_pred_err(image):
    return image[scr.RESULT_PRED_ERR] | ((image[scr.RESULT_PRED_ERR + 1] & 0xFFFF) << 32)


# ---------------------------------------------------------------------------
# BER and the ML to NP ratio
# ---------------------------------------------------------------------------

def np_ber_case(build_dir, np_bits, ml_bits=0, ber_check=True):
    """An NP measure of np_bits, then an ML measure of ml_bits, on one media.

    Both measures are queued before the first gate, so the ML measure takes
    the gates from the one after the NP measure's end. The NP measure runs
    with the predictor fixed at the instance's least-squares taps.
    """
    media = NpMedia(gates_for(np_bits) + (gates_for(ml_bits) if ml_bits else 0))
    bench = media.bench
    s = bench.script
    np_model, np_last = media.measure_model("np", np_bits, 0)
    measures = [("np", np_bits, np_model, 0x9A0)]
    if ml_bits:
        ml_model, _ = media.measure_model("ml", ml_bits, np_last + 1)
        measures.append(("ml", ml_bits, ml_model, 0x9A1))
    taps_word = scr.np_taps_word(*media.tap_codes)

    play_measures(bench, media.infos, media.registers(scr.np_ctrl_word(adapt=False)),
                  [(bits, cookie, mode) for mode, bits, _, cookie in measures],
                  (checker.COUNTER["SLIPS"], checker.COUNTER["ERRORS"], scr.PRED_ERR),
                  note="slips and errors after every gate, for the log")
    for mode, bits, model, cookie in measures:
        number = bench.expect_measure(model, cookie, "DONE", ranges=free_ranges(bits), mode=mode,
                                      taps_word=taps_word)
        if mode == "np" and ber_check:
            s.ber(number, model.counter("ERRORS"), int(round(100 * BER_RATIO)))
        s.dump_record(number, f"record_{mode}.dump")
    s.wait_play()
    s.livecnt(len(measures) - 1, scr.PRED_ERR)

    np_errors, np_count = np_ber(media.results, *media.model_taps)
    ml_errors, ml_count = ml_ber(media.results)
    plan = {"np_model_errors": np_model.counter("ERRORS"), "np_bits": np_bits,
            "model_np_ber": np_errors / np_count, "model_ml_ber": ml_errors / ml_count}
    if ml_bits:
        plan.update(ml_model_errors=ml_model.counter("ERRORS"), ml_bits=ml_bits)
    write_plan(build_dir, plan, judged=bool(ml_bits))
    bench.notes.update(noise=f"{media.noise:.3f}", fit_snr=f"{media.fit_snr:.2f}",
                       model_taps="{:.4f} {:.4f}".format(*media.model_taps),
                       instance_taps="{:.4f} {:.4f}".format(*media.instance_taps),
                       tap_codes=media.tap_codes, **{k: v for k, v in plan.items()})
    return finish(bench, build_dir)


@test
def np_ber_short(build_dir):
    """NP BER within 1.3 times the model's NPML BER at its 1e-3 point, 10^5 bits."""
    return np_ber_case(build_dir, 100000)


@test
def np_ber_long(build_dir):
    """NP BER within 1.3 times the model's NPML BER at its 1e-3 point, 10^6 bits."""
    return np_ber_case(build_dir, 1000000)


@test
def np_ml_ratio(build_dir):
    """ML to NP BER ratio at the model's NPML 1e-3 point, at least the model's over 1.3.

    The NP measure covers 3 * 10^5 bits and the ML measure, on the gates after
    it, 10^5 bits. The ratio is taken from the two records after the run.
    """
    return np_ber_case(build_dir, 300000, ml_bits=100000, ber_check=False)


@check("np_ml_ratio")
def check_np_ml_ratio(gen_dir, run_dir):
    plan = read_plan(gen_dir)
    try:
        records = {mode: read_record(run_dir, f"record_{mode}.dump") for mode in ("np", "ml")}
    except (OSError, ValueError) as error:
        return [str(error)]
    rates = {}
    for mode, image in records.items():
        checked = record_counter(image, "CHECKED")
        if checked == 0:
            return [f"{mode} measure checked no bits"]
        rates[mode] = record_counter(image, "ERRORS") / checked
    if rates["np"] == 0:
        return ["NP measure without errors, ratio undefined"]
    ratio = rates["ml"] / rates["np"]
    model_ratio = plan["model_ml_ber"] / plan["model_np_ber"]
    print(f"np_ml_ratio: instance ML {rates['ml']:.3e} NP {rates['np']:.3e} ratio {ratio:.3f}, "
          f"model ratio {model_ratio:.3f}, bound {model_ratio / BER_RATIO:.3f}")
    if ratio < model_ratio / BER_RATIO:
        return [f"ML to NP ratio {ratio:.3f} below the model's {model_ratio:.3f} / {BER_RATIO}"]
    return []


# ---------------------------------------------------------------------------
# Predictor taps and prediction gain
# ---------------------------------------------------------------------------

def np_predictor_case(build_dir, bits, adapt, mu_shift=10):
    """One NP measure with the taps adapting from zero or fixed at least squares."""
    media = NpMedia(gates_for(bits))
    bench = media.bench
    s = bench.script
    model, _ = media.measure_model("np", bits, 0)
    codes = (0, 0) if adapt else media.tap_codes
    control = scr.np_ctrl_word(adapt=adapt, mu_shift=mu_shift)

    play_measures(bench, media.infos, media.registers(control, codes), [(bits, 0x9B0, "np")],
                  (scr.PRED_ERR, checker.COUNTER["MSE"]))
    number = bench.expect_measure(model, 0x9B0, "DONE", ranges=free_ranges(bits), mode="np",
                                  taps_word=0 if adapt else scr.np_taps_word(*codes),
                                  taps_mask=0 if adapt else scr.WORD_MASK)
    s.dump_record(number, "record_np.dump")
    s.wait_play()
    s.livecnt(number, scr.PRED_ERR)

    errors = np.concatenate([instance_errors(bench, media.stimulus, info, media.fe_gain,
                                             media.codes) for info in media.infos])
    taps = npml.least_squares_predictor(errors)
    p1, p2 = (c / npml.TAP_UNIT for c in codes)
    integer = np.rint(errors).astype(np.int64)
    eps = integer - np.floor((codes[0] * np.roll(integer, 1) + codes[1] * np.roll(integer, 2))
                             / npml.TAP_UNIT).astype(np.int64)
    gain = 10.0 * np.log10(np.sum(integer[2:] ** 2.0) / np.sum(eps[2:] ** 2.0))
    plan = {"least_squares": list(taps), "start": list(codes), "gain_db": gain,
            "float_gain_db": npml.prediction_gain_db(errors, p1, p2) if not adapt else None}
    write_plan(build_dir, plan)
    bench.notes.update(noise=f"{media.noise:.3f}", fit_snr=f"{media.fit_snr:.2f}",
                       least_squares="{:.4f} {:.4f}".format(*taps), tap_codes=codes,
                       model_gain_db=f"{gain:.3f}")
    return finish(bench, build_dir)


@test
def np_taps_adapt(build_dir):
    """Taps adapted from zero over 2 * 10^5 bits within 0.05 of the least-squares predictor."""
    return np_predictor_case(build_dir, 200000, adapt=True)


@check("np_taps_adapt")
def check_np_taps_adapt(gen_dir, run_dir):
    plan = read_plan(gen_dir)
    try:
        image = read_record(run_dir, "record_np.dump")
    except (OSError, ValueError) as error:
        return [str(error)]
    taps = npml.taps_from_word(image[scr.RESULT_TAPS])
    errors = []
    for i, (code, target) in enumerate(zip(taps, plan["least_squares"])):
        value = code / npml.TAP_UNIT
        print(f"np_taps_adapt: p{i + 1} {value:.4f} ({code}), least squares {target:.4f}")
        if abs(value - target) > TAP_TOLERANCE:
            errors.append(f"p{i + 1} {value:.4f} more than {TAP_TOLERANCE} from the "
                          f"least-squares {target:.4f}")
    return errors


@test
def np_pred_gain(build_dir):
    """Prediction gain MSE over PRED_ERR within 0.3 dB of the model's, 10^5 bits."""
    return np_predictor_case(build_dir, 100000, adapt=False)


@check("np_pred_gain")
def check_np_pred_gain(gen_dir, run_dir):
    plan = read_plan(gen_dir)
    try:
        image = read_record(run_dir, "record_np.dump")
    except (OSError, ValueError) as error:
        return [str(error)]
    mse = record_counter(image, "MSE")
    pred_err = record_pred_err(image)
    if mse == 0 or pred_err == 0:
        return [f"MSE {mse} and PRED_ERR {pred_err}, no gain to take"]
    gain = 10.0 * np.log10(mse / pred_err)
    print(f"np_pred_gain: MSE {mse} PRED_ERR {pred_err} gain {gain:.3f} dB, "
          f"model {plan['gain_db']:.3f} dB")
    if abs(gain - plan["gain_db"]) > GAIN_TOLERANCE_DB:
        return [f"prediction gain {gain:.3f} dB, model {plan['gain_db']:.3f} dB"]
    return []
