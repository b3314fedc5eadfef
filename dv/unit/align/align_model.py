#!/usr/bin/env python3
"""Reference of dr_align: case generation, bit-exact model and checks."""

import argparse
import importlib.util
import math
import pathlib
import sys
from fractions import Fraction

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/unit/solve"))
from fp_model import decode, encode  # noqa: E402

LAG_MIN = -64
LAG_MAX = 64
LAG_FIRST = -70
LANES = 8
PASSES = 18
TAPS = 12
CENTER = TAPS // 2 - 1
PHASES = 64
MARGIN = 80
PART_TOP = 14
WINDOW_TOP = 13
FIXED_BASE = 140
SHIFT_MAX = 32
LAG_BUDGET = 75_000
FRACTION_BUDGET = 25_000
PASS_START_LIMIT = 40
GAIN_TOLERANCE = 2.0**-18
TRUTH_GAIN_TOLERANCE = 0.02
SPREAD_FIRST = 9
SPREAD_CAPTURES = 12
SPREAD_LOG2 = 10
SPREAD_BANDWIDTH = 0.11
SPREAD_RMS = 0.2
SPREAD_CLIP_DB = 7.5
SPREAD_SNR_DB = 50.0
SPREAD_DEVIATION_LIMIT = 1.0
SPREAD_SPAN_LIMIT = 3


def load_taps():
    spec = importlib.util.spec_from_file_location("gen_align_taps", ROOT / "scripts/gen_align_taps.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return [module.phase_taps(phase) for phase in range(PHASES)]


TAP_TABLE = load_taps()
STREAM_TAPS = [[(tap + 8) >> 4 for tap in taps] for taps in TAP_TABLE]
METRIC_DROP = 4


# Float format: sign, 8-bit exponent with bias 127, 23-bit fraction, no subnormals
class Float:
    def __init__(self, sign=0, exponent=0, fraction=0):
        self.sign, self.exponent, self.fraction = sign, exponent, fraction

    @staticmethod
    def from_bits(bits):
        return Float(bits >> 31 & 1, bits >> 23 & 0xFF, bits & 0x7FFFFF)

    def bits(self):
        return self.sign << 31 | self.exponent << 23 | self.fraction

    def value(self):
        return decode(self.bits())

    def __float__(self):
        return float(self.value())


def round_float(value):
    """Round an exact value to nearest even, flush below range, saturate above."""
    bits, overflow = encode(Fraction(value))
    return Float.from_bits(bits), overflow


def seed_table(index):
    """The dr_rsqrt seed: 1/sqrt at the middle of the index interval, at 2^-15."""
    return min((1 << 12) - 1, round(2**15 / math.sqrt(index + 0.5)))


THREE_HALVES = Float(0, 127, 1 << 22)
NEWTON_STEPS = 2


def saturate(values):
    return np.clip(values, -32768, 32767)


def conj_sum(a, b):
    """sum a * conj(b) over rows of (I, Q) pairs, exact."""
    real = int(np.sum(a[:, 0] * b[:, 0] + a[:, 1] * b[:, 1]))
    imag = int(np.sum(a[:, 1] * b[:, 0] - a[:, 0] * b[:, 1]))
    return real, imag


def interpolate(observation, lag, fraction, positions):
    taps = np.array(STREAM_TAPS[fraction], dtype=np.int64)
    total = np.zeros((len(positions), 2), dtype=np.int64)
    for k in range(TAPS):
        total += taps[k] * observation[positions + lag - CENTER + k]
    return saturate((total + (1 << 13)) >> 14)


def model(reference, observation, length_log2, ref_gain_bits):
    """Everything dr_align reports and streams for one capture."""
    reference = reference.astype(np.int64)
    observation = observation.astype(np.int64)
    length = 1 << length_log2
    window = np.arange(length // 4, length // 4 + length // 2)

    # Integer lag
    sums = {}
    for lag in range(LAG_FIRST, LAG_FIRST + LANES * PASSES):
        sums[lag] = conj_sum(reference[window], observation[window + lag])
    best_lag, best_metric = None, None
    for lag in range(LAG_MIN, LAG_MAX + 1):
        real, imag = (abs(part) for part in sums[lag])
        top = (real | imag).bit_length() - 1
        shift = max(0, top - PART_TOP)
        metric = ((real >> shift) ** 2 + (imag >> shift) ** 2) << (2 * shift)
        if best_metric is None or metric > best_metric:
            best_lag, best_metric = lag, metric

    # Window energies of the observation around the peak
    side = TAPS // 2
    energies = [int(np.sum(observation[window + lag] ** 2))
                for lag in range(best_lag - side, best_lag + side + 1)]
    steps = [energy - energies[side] for energy in energies]
    top = max(abs(step) for step in steps).bit_length() - 1
    step_shift = max(0, top - WINDOW_TOP)
    steps = [step >> step_shift for step in steps]
    centre_energy = (energies[side] << 18) >> step_shift

    # Fractional search on the interpolated correlations and energies
    around = [sums[lag] for lag in range(best_lag - side, best_lag + side + 1)]
    top = max((abs(real) | abs(imag)) for real, imag in around).bit_length() - 1
    shift = max(0, top - WINDOW_TOP)
    scaled = [(real >> shift, imag >> shift) for real, imag in around]
    best_candidate, best_metric, best_energy = None, None, None
    for candidate in range(PHASES):
        phase = (candidate + PHASES // 2) % PHASES
        upper = candidate >= PHASES // 2
        real = sum(TAP_TABLE[phase][k] * scaled[k + upper][0] for k in range(TAPS))
        imag = sum(TAP_TABLE[phase][k] * scaled[k + upper][1] for k in range(TAPS))
        energy = centre_energy + sum(TAP_TABLE[phase][k] * steps[k + upper] for k in range(TAPS))
        metric = round_float((real >> METRIC_DROP) ** 2 + (imag >> METRIC_DROP) ** 2)[0]
        energy = round_float(energy)[0]
        if best_metric is not None:
            ahead = round_float(metric.value() * best_energy.value())[0].value()
            behind = round_float(best_metric.value() * energy.value())[0].value()
        if best_metric is None or ahead > behind:
            best_candidate, best_metric, best_energy = candidate, metric, energy
    lag = best_lag if best_candidate >= PHASES // 2 else best_lag - 1
    fraction = (best_candidate + PHASES // 2) % PHASES

    # Gain pass over the pairs that a pass carries
    positions = np.arange(MARGIN, length - MARGIN)
    interpolated = interpolate(observation, lag, fraction, positions)
    corr = conj_sum(reference[positions], interpolated)
    power = conj_sum(interpolated, interpolated)[0]

    failed = False
    overflow = False

    def multiply(a, b):
        nonlocal overflow
        result, flag = round_float(a.value() * b.value())
        overflow |= flag
        return result

    def add(a, b):
        nonlocal overflow
        result, flag = round_float(a.value() + b.value())
        overflow |= flag
        return result

    def reciprocal_root(value):
        if value.exponent == 0 or value.sign:
            return None
        odd = value.exponent & 1
        index = (value.fraction >> 17) | 0x40 if odd else (value.fraction >> 16) | 0x80
        exponent = 111 + (158 - value.exponent - odd) // 2
        root = Float(0, exponent, (seed_table(index) & 0x7FF) << 12)
        for _ in range(NEWTON_STEPS):
            scaled = multiply(value, multiply(root, root))
            half = Float(1 - scaled.sign, scaled.exponent - 1, scaled.fraction)
            if scaled.exponent <= 1:
                half = Float()
            root = multiply(root, add(THREE_HALVES, half))
        return root

    gain = (Float(), Float())
    magnitude = Float()
    target = (Float(), Float())
    inverse_root = reciprocal_root(round_float(power)[0])
    if inverse_root is None:
        failed = True
    else:
        reciprocal = multiply(inverse_root, inverse_root)
        gain = (multiply(round_float(corr[0])[0], reciprocal),
                multiply(round_float(corr[1])[0], reciprocal))
        square_sum = add(multiply(gain[0], gain[0]), multiply(gain[1], gain[1]))
        inverse_magnitude = reciprocal_root(square_sum)
        if inverse_magnitude is None:
            failed = True
        else:
            magnitude = multiply(square_sum, inverse_magnitude)
            target = gain
            ref_gain = Float.from_bits(ref_gain_bits)
            if ref_gain.exponent != 0:
                factor = multiply(ref_gain, inverse_magnitude)
                target = (multiply(gain[0], factor), multiply(gain[1], factor))
    failed |= overflow

    # Fixed-point gain
    top = max(target[0].exponent, target[1].exponent)
    if failed or top == 0 or top >= FIXED_BASE:
        failed = True
    scale, scale_shift = (0, 0), SHIFT_MAX
    if failed:
        gain, magnitude = (Float(), Float()), Float()
    else:
        parts = []
        for part in target:
            if part.exponent == 0:
                parts.append(0)
                continue
            aligned = ((1 << 23) + part.fraction) >> (top - part.exponent)
            value = (aligned + (1 << 9)) >> 10
            parts.append(-value if part.sign else value)
        scale = tuple(parts)
        scale_shift = min(FIXED_BASE - top, SHIFT_MAX)

    # Pair stream
    positions = np.arange(MARGIN, length - MARGIN)
    stream = interpolate(observation, lag, fraction, positions)
    half = 1 << (scale_shift - 1)
    real = scale[0] * stream[:, 0] - scale[1] * stream[:, 1]
    imag = scale[0] * stream[:, 1] + scale[1] * stream[:, 0]
    pairs = np.stack([reference[positions, 0], reference[positions, 1],
                      saturate((real + half) >> scale_shift),
                      saturate((imag + half) >> scale_shift)], axis=1)
    return {
        "failed": int(failed), "lag": lag, "fraction": fraction,
        "gain": (gain[0].bits(), gain[1].bits()), "magnitude": magnitude.bits(),
        "pairs": pairs, "corr": corr, "power": power, "peak": best_lag,
    }


# Cases
def band_noise(rng, length, bandwidth):
    spectrum = rng.standard_normal(length) + 1j * rng.standard_normal(length)
    frequencies = np.fft.fftfreq(length)
    centre = rng.uniform(-0.05, 0.05)
    spectrum[np.abs(frequencies - centre) > bandwidth / 2] = 0
    return spectrum


def make_case(rng, number, length_log2, delay, gain, ref_gain, passes, stall, reset_at,
              snr_db=40.0, silent=False):
    length = 1 << length_log2
    spectrum = band_noise(rng, length, rng.uniform(0.2, 0.5))
    frequencies = np.fft.fftfreq(length)
    clean = np.fft.ifft(spectrum)
    clean *= 4000 / np.sqrt(np.mean(np.abs(clean) ** 2))
    delayed = np.fft.ifft(np.fft.fft(clean) * np.exp(-2j * np.pi * frequencies * delay))
    observed = delayed * gain
    noise = rng.standard_normal(length) + 1j * rng.standard_normal(length)
    observed += noise * np.sqrt(np.mean(np.abs(observed) ** 2) / 2) * 10 ** (-snr_db / 20)
    if silent:
        observed[:] = 0
    quantize = lambda x: np.stack([saturate(np.round(x.real)), saturate(np.round(x.imag))],
                                  axis=1).astype(np.int64)
    ref_bits = round_float(Fraction(ref_gain))[0].bits() if ref_gain else 0
    return {
        "number": number, "length_log2": length_log2, "ref_gain": ref_bits,
        "passes": passes, "stall": stall, "reset_at": reset_at, "delay": delay,
        "true_gain": complex(gain), "silent": silent,
        "reference": quantize(clean), "observation": quantize(observed),
    }


# Repeated short captures of one four-carrier-wide signal through a compressing
# amplifier. The delay they report must hold still from capture to capture.
def spread_cases(rng, first, delay):
    length = 1 << SPREAD_LOG2
    total = SPREAD_CAPTURES * length
    spectrum = band_noise(rng, total, SPREAD_BANDWIDTH)
    frequencies = np.fft.fftfreq(total)
    clean = np.fft.ifft(spectrum)
    clean *= SPREAD_RMS / np.sqrt(np.mean(np.abs(clean) ** 2))
    limit = SPREAD_RMS * 10 ** (SPREAD_CLIP_DB / 20)
    clean = np.where(np.abs(clean) > limit, clean / np.abs(clean) * limit, clean)
    level = np.abs(clean)
    amplified = clean / (1 + 0.6 * level**2) * np.exp(0.35j * level**2 / (1 + 0.6 * level**2))
    delayed = np.fft.ifft(np.fft.fft(amplified) * np.exp(-2j * np.pi * frequencies * delay))
    observed = 0.8 * np.exp(0.7j) * delayed
    noise = rng.standard_normal(total) + 1j * rng.standard_normal(total)
    observed += noise * np.sqrt(np.mean(np.abs(observed) ** 2) / 2) * 10 ** (-SPREAD_SNR_DB / 20)
    quantize = lambda x: np.stack([saturate(np.round(x.real * 32768)),
                                   saturate(np.round(x.imag * 32768))], axis=1).astype(np.int64)
    reference, observation = quantize(clean), quantize(observed)
    cases = []
    for capture in range(SPREAD_CAPTURES):
        span = slice(capture * length, (capture + 1) * length)
        cases.append({
            "number": first + capture, "length_log2": SPREAD_LOG2, "ref_gain": 0,
            "passes": 0, "stall": 0, "reset_at": 0, "delay": delay,
            "true_gain": complex(0.8 * np.exp(0.7j)), "silent": False,
            "reference": reference[span], "observation": observation[span],
        })
    return cases


def generate(path, seed):
    rng = np.random.default_rng(seed)
    phase = lambda: np.exp(2j * np.pi * rng.uniform())
    cases = [
        make_case(rng, 0, 13, rng.uniform(-50, 50), 0.9 * phase(), 0.0, 2, 0, 0),
        make_case(rng, 1, 13, -rng.uniform(10, 40), 1.2 * phase(), 0.75, 3, 1, 0),
        make_case(rng, 2, 10, 60 + rng.uniform(0, 3.4), 0.6 * phase(), 0.0, 2, 1, 0),
        make_case(rng, 3, 11, rng.uniform(-20, 20), 1.0 * phase(), 1.5, 2, 0, 30_000),
        make_case(rng, 4, 12, float(rng.integers(-30, 30)), 0.8 * phase(), 0.0, 1, 0, 0),
        make_case(rng, 5, 12, -64.3, 1.1 * phase(), 0.0, 1, 0, 0),
        make_case(rng, 6, 10, 5.5, 1.0, 0.0, 1, 0, 0, silent=True),
        make_case(rng, 7, 13, 63.6, 0.7 * phase(), 0.9, 0, 0, 0),
        make_case(rng, 8, 12, rng.uniform(-64, 64), 1.3 * phase(), 0.0, 2, 1, 0),
    ]
    cases += spread_cases(rng, SPREAD_FIRST, rng.uniform(-40, 40))
    with open(path, "w") as out:
        for case in cases:
            out.write(f"case {case['number']} {case['length_log2']} {case['ref_gain']} "
                      f"{case['passes']} {case['stall']} {case['reset_at']}\n")
            for (ui, uq), (yi, yq) in zip(case["reference"], case["observation"]):
                out.write(f"{ui} {uq} {yi} {yq}\n")
            out.write(f"truth {case['number']} {case['delay']!r} {case['true_gain'].real!r} "
                      f"{case['true_gain'].imag!r} {int(case['silent'])}\n")
        out.write("end\n")


def read_cases(path):
    cases = []
    with open(path) as source:
        lines = iter(source.read().split("\n"))
        for line in lines:
            words = line.split()
            if not words or words[0] == "end":
                break
            number, length_log2, ref_gain, passes, stall, reset_at = map(int, words[1:])
            length = 1 << length_log2
            samples = np.array([list(map(int, next(lines).split())) for _ in range(length)],
                               dtype=np.int64)
            truth = next(lines).split()
            cases.append({
                "number": number, "length_log2": length_log2, "ref_gain": ref_gain,
                "passes": passes, "stall": stall, "reset_at": reset_at,
                "reference": samples[:, :2], "observation": samples[:, 2:],
                "delay": float(truth[2]), "true_gain": complex(float(truth[3]), float(truth[4])),
                "silent": bool(int(truth[5])),
            })
    return cases


def read_results(path):
    results = {}
    current = None
    with open(path) as source:
        for line in source:
            words = line.split()
            if not words:
                continue
            if words[0] == "response":
                number = int(words[1])
                current = results.setdefault(number, {"passes": []})
                current["response"] = [int(word) for word in words[2:]]
            elif words[0] == "pass":
                current["passes"].append({"pairs": []})
            elif words[0] == "timing":
                current["passes"][-1].update(start=int(words[1]), cycles=int(words[2]),
                                             stalled=int(words[3]))
            elif words[0] == "p":
                current["passes"][-1]["pairs"].append([int(word) for word in words[1:]])
            elif words[0] == "reset":
                results.setdefault(int(words[1]), {"passes": []})["reset"] = True
            else:
                raise ValueError(f"unparsed result line: {line.strip()}")
    return results


def check(cases_path, results_path):
    cases = read_cases(cases_path)
    results = read_results(results_path)
    failures = 0

    def fail(case, text):
        nonlocal failures
        failures += 1
        print(f"case {case['number']}: {text}")

    spread = []
    for case in cases:
        got = results.get(case["number"])
        if got is None or "response" not in got:
            fail(case, "no response")
            continue
        if case["reset_at"] and not got.get("reset"):
            fail(case, "the reset in the middle of the alignment was not run")
        expected = model(case["reference"], case["observation"], case["length_log2"],
                         case["ref_gain"])
        failed, lag, fraction, gain_re, gain_im, magnitude, lag_cycles, fraction_cycles = \
            got["response"]
        fields = {"failed": failed, "lag": lag, "fraction": fraction,
                  "gain": (gain_re, gain_im), "magnitude": magnitude}
        for name, value in fields.items():
            if value != expected[name]:
                fail(case, f"{name} is {value}, the model gives {expected[name]}")
        if lag_cycles > LAG_BUDGET:
            fail(case, f"integer lag took {lag_cycles} cycles, budget {LAG_BUDGET}")
        if fraction_cycles > FRACTION_BUDGET:
            fail(case, f"fraction and gain took {fraction_cycles} cycles, budget {FRACTION_BUDGET}")
        print(f"case {case['number']}: N = {1 << case['length_log2']}, lag {lag}, fraction "
              f"{fraction}, integer lag {lag_cycles} cycles, fraction and gain "
              f"{fraction_cycles} cycles")

        # Against the truth and against a float computation of the gain
        if case["silent"]:
            if not failed:
                fail(case, "a silent observation must fail")
        elif case["number"] >= SPREAD_FIRST:
            spread.append((lag * PHASES + fraction, case["delay"]))
        else:
            delay = lag + fraction / PHASES
            if abs(delay - case["delay"]) > 1 / PHASES + 1e-9:
                fail(case, f"delay {delay:.4f}, true delay {case['delay']:.4f}")
            if expected["peak"] != round(case["delay"]) and abs(case["delay"] % 1 - 0.5) > 0.05:
                fail(case, f"integer peak {expected['peak']}, true delay {case['delay']:.3f}")
            corr = complex(*expected["corr"])
            exact = corr / expected["power"]
            measured = complex(float(Float.from_bits(gain_re)), float(Float.from_bits(gain_im)))
            if abs(measured - exact) > GAIN_TOLERANCE * abs(exact):
                fail(case, f"gain {measured} against {exact} from NumPy")
            if abs(float(Float.from_bits(magnitude)) - abs(exact)) > GAIN_TOLERANCE * abs(exact):
                fail(case, f"magnitude {float(Float.from_bits(magnitude))} against {abs(exact)}")
            truth = 1 / case["true_gain"]
            if abs(measured - truth) > TRUTH_GAIN_TOLERANCE * abs(truth):
                fail(case, f"gain {measured} far from the true inverse gain {truth}")

        # Every pass carries the model's pairs, started in time and without gaps
        if len(got["passes"]) != case["passes"]:
            fail(case, f"{len(got['passes'])} passes, expected {case['passes']}")
        for index, run in enumerate(got["passes"]):
            pairs = np.array(run["pairs"], dtype=np.int64).reshape(-1, 5)
            want = expected["pairs"]
            if len(pairs) != len(want):
                fail(case, f"pass {index}: {len(pairs)} pairs, expected {len(want)}")
                continue
            wrong = np.nonzero(np.any(pairs[:, :4] != want, axis=1))[0]
            if len(wrong):
                n = wrong[0]
                fail(case, f"pass {index}: {len(wrong)} pairs differ, first at {n}: "
                     f"{pairs[n, :4].tolist()} against {want[n].tolist()}")
            lasts = np.nonzero(pairs[:, 4])[0].tolist()
            if lasts != [len(want) - 1]:
                fail(case, f"pass {index}: last set on pairs {lasts[:4]}")
            if run["start"] > PASS_START_LIMIT:
                fail(case, f"pass {index}: first pair {run['start']} cycles after the handshake")
            if not run["stalled"] and run["cycles"] != len(want):
                fail(case, f"pass {index}: {run['cycles']} cycles for {len(want)} pairs")
            print(f"case {case['number']}: pass {index}, {len(pairs)} pairs, first after "
                  f"{run['start']} cycles, {run['cycles']} cycles"
                  f"{' with backpressure' if run['stalled'] else ''}")

    # Spread of the delay over the repeated short captures, in 1/64 sample
    if len(spread) != SPREAD_CAPTURES:
        failures += 1
        print(f"spread: {len(spread)} of {SPREAD_CAPTURES} captures reported")
    else:
        delays = np.array([delay for delay, _ in spread], dtype=float)
        truth = spread[0][1] * PHASES
        deviation, width = delays.std(), delays.max() - delays.min()
        offset = delays.mean() - truth
        print(f"spread: {SPREAD_CAPTURES} captures of {1 << SPREAD_LOG2} samples, standard "
              f"deviation {deviation:.2f}/64, span {width:.0f}/64, mean {offset:+.2f}/64 from "
              f"the true delay")
        if deviation > SPREAD_DEVIATION_LIMIT or width > SPREAD_SPAN_LIMIT:
            failures += 1
            print(f"spread: limits {SPREAD_DEVIATION_LIMIT}/64 and {SPREAD_SPAN_LIMIT}/64 exceeded")
        if abs(offset) > 1:
            failures += 1
            print("spread: the mean delay is more than 1/64 sample from the true delay")

    print("PASS" if failures == 0 else f"{failures} mismatches\nFAIL")
    return failures == 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    make = commands.add_parser("generate")
    make.add_argument("cases")
    make.add_argument("--seed", type=int, default=1)
    test = commands.add_parser("check")
    test.add_argument("cases")
    test.add_argument("results")
    args = parser.parse_args()
    if args.command == "generate":
        generate(args.cases, args.seed)
        return 0
    return 0 if check(args.cases, args.results) else 1


if __name__ == "__main__":
    sys.exit(main())
