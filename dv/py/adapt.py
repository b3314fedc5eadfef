#!/usr/bin/env python3
"""Closed-loop predistortion figures (ACLR by Welch PSD, NMSE, iteration
cycles) and the loop's update against numpy.linalg.lstsq."""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cfr  # noqa: E402

TARGET_ACLR_GAIN_DB = 15.0
TARGET_NMSE_DB = -35.0
TARGET_ITER_CYCLES = 600_000
ITERATIONS = 4
FULL_SCALE = 32768
SEGMENT = 8192
MAX_LAG = 512
FRACTIONS = 64


def load_amplifier(path):
    table = np.loadtxt(path, ndmin=2)
    if table.shape[0] < 2 * SEGMENT // 2 or table.shape[1] != 8:
        raise ValueError(f"{path}: expected lines of eight values, at least {SEGMENT} of them")
    drive = (table[:, 0:4:2] + 1j * table[:, 1:4:2]).reshape(-1)
    output = (table[:, 4:8:2] + 1j * table[:, 5:8:2]).reshape(-1)
    return drive, output


def load_reference(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if table.shape[0] < SEGMENT // 2 or table.shape[1] != 6:
        raise ValueError(f"{path}: expected lines of cycle, window and four sample codes")
    if not np.all(table[:, 1] == 1):
        raise ValueError(f"{path}: the dump leaves the TX window")
    codes = table[:, 2:]
    return (codes[:, 0::2] + 1j * codes[:, 1::2]).reshape(-1) / FULL_SCALE


def aclr_db(x):
    """Worse of the two outer carriers against the band 20 MHz outside them."""
    frequencies, density = signal.welch(x, cfr.COMPOSITE_RATE, window="blackmanharris",
                                        nperseg=SEGMENT, return_onesided=False,
                                        scaling="density")
    first, last = cfr.CARRIER_FREQUENCIES[0], cfr.CARRIER_FREQUENCIES[-1]
    width = cfr.MEASURE_BANDWIDTH

    def band(center):
        return cfr.band_power(frequencies, density, center, width)

    lower = band(first) / band(first - cfr.CHANNEL_BANDWIDTH)
    upper = band(last) / band(last + cfr.CHANNEL_BANDWIDTH)
    return 10 * np.log10(min(lower, upper))


def delayed(x, delay):
    """x delayed by a real number of samples, through the FFT."""
    count = len(x)
    frequency = np.fft.fftfreq(count)
    return np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * frequency * delay))


def nmse_db(reference, observation):
    """NMSE of the reference against the observation after alignment and a
    least-squares complex gain. The lag is found by correlation and refined
    to 1/64 sample."""
    count = min(len(reference), len(observation))
    reference, observation = reference[:count], observation[:count]
    size = 1 << int(np.ceil(np.log2(2 * count)))
    correlation = np.fft.ifft(np.fft.fft(observation, size) * np.conj(np.fft.fft(reference, size)))
    lags = np.concatenate([np.arange(0, MAX_LAG + 1), np.arange(-MAX_LAG, 0)])
    lag = lags[np.argmax(np.abs(correlation[lags]))]
    margin = MAX_LAG + 8
    inner = slice(margin, count - margin)
    best = np.inf
    for step in range(-FRACTIONS, FRACTIONS + 1):
        shifted = delayed(observation, -(lag + step / FRACTIONS))[inner]
        wanted = reference[inner]
        gain = np.vdot(shifted, wanted) / np.vdot(shifted, shifted)
        error = np.sum(np.abs(wanted - gain * shifted) ** 2) / np.sum(np.abs(wanted) ** 2)
        best = min(best, error)
    return 10 * np.log10(best)


def read_loop(path):
    values = {}
    for line in path.read_text().splitlines():
        parts = line.split()
        if len(parts) == 2:
            values[parts[0]] = float(parts[1])
        elif len(parts) == 3:
            values.setdefault(parts[0], {})[int(parts[1])] = float(parts[2])
    return values


def closed_loop_figures(folder):
    """ACLR of every dumped set, the NMSE after the last iteration and the
    worst ITER_CYCLES of one closed-loop run."""
    loop = read_loop(folder / "loop.txt")
    rows = []
    for k in range(ITERATIONS + 1):
        pa_file, ref_file = folder / f"pa_set{k}.txt", folder / f"ref_set{k}.txt"
        if not pa_file.exists() or not ref_file.exists():
            raise ValueError(f"set {k} was not dumped ({pa_file.name}, {ref_file.name})")
        _, output = load_amplifier(pa_file)
        reference = load_reference(ref_file)
        rows.append((k, aclr_db(output), nmse_db(reference, output)))
    cycles = loop.get("iter_cycles", {})
    if any(k not in cycles for k in range(1, ITERATIONS + 1)):
        raise ValueError(f"loop.txt holds {len(cycles)} iteration cycle counts")
    return {
        "loop": loop,
        "rows": rows,
        "cycles": cycles,
        "aclr_gain": rows[ITERATIONS][1] - rows[0][1],
        "nmse": rows[ITERATIONS][2],
        "iter_cycles": max(cycles[k] for k in range(1, ITERATIONS + 1)),
    }


def target_rows(figures):
    return [
        (f"ACLR gain after {ITERATIONS} iterations", figures["aclr_gain"], TARGET_ACLR_GAIN_DB,
         "dB", "min"),
        (f"NMSE after {ITERATIONS} iterations", figures["nmse"], TARGET_NMSE_DB, "dB", "max"),
        ("end of capture to commit", figures["iter_cycles"], TARGET_ITER_CYCLES, "cycles", "max"),
    ]


def print_targets(rows):
    met = True
    print(f"  {'figure':<34}{'measured':>12}{'target':>12}")
    for name, value, target, unit, kind in rows:
        ok = value >= target if kind == "min" else value <= target
        met &= bool(ok)
        bound = ">=" if kind == "min" else "<="
        shown = f"{value:>12.0f}" if unit == "cycles" else f"{value:>12.2f}"
        print(f"  {name:<34}{shown} {unit:<6} {bound} {target:<8} "
              f"{'met' if ok else 'missed'}")
    return met


def measure(folder):
    figures = closed_loop_figures(folder)
    loop, cycles = figures["loop"], figures["cycles"]
    print(f"closed loop, {int(loop.get('coefficients', 0))} coefficients, "
          f"{int(loop.get('capture_samples', 0))}-sample captures")
    print(f"  {'set':<12}{'ACLR dBc':>10}{'NMSE dB':>10}{'NMSE reg':>10}{'cycles':>10}")
    for k, aclr, nmse in figures["rows"]:
        register = loop.get("path_nmse_db", {}).get(k)
        name = "no DPD" if k == 0 else f"iteration {k}"
        print(f"  {name:<12}{aclr:>10.2f}{nmse:>10.2f}"
              f"{register if register is not None else float('nan'):>10.2f}"
              f"{int(cycles.get(k, 0)):>10}")
    return print_targets(target_rows(figures))


def simulation_verdict(folder):
    """Last PASS or FAIL line of the simulation log, or None."""
    log = folder / "sim.log"
    if not log.exists():
        return None
    verdicts = [line.strip() for line in log.read_text(errors="replace").splitlines()
                if line.strip() in ("PASS", "FAIL")]
    return verdicts[-1] if verdicts else None


def measure_seeds(folder, seeds):
    """One closed-loop run per seed in folder/seed<n>, one line each, then the
    worst of each figure against its target. Returns whether every figure
    could be computed and whether every simulation passed its own checks."""
    print(f"closed loop on path 0 over seeds {', '.join(str(seed) for seed in seeds)}")
    print(f"  {'seed':<6}{'sim':<6}{'ACLR 0':>10}{'ACLR 4':>10}{'gain dB':>10}{'NMSE dB':>10}"
          f"{'NMSE reg':>10}{'cycles':>10}")
    computed, simulated, results = True, True, []
    for seed in seeds:
        run = folder / f"seed{seed}"
        verdict = simulation_verdict(run)
        simulated &= verdict == "PASS"
        try:
            figures = closed_loop_figures(run)
        except (OSError, ValueError, KeyError) as error:
            print(f"  {seed:<6}{verdict or 'none':<6}figures could not be computed: {error}")
            computed = False
            continue
        results.append(figures)
        rows = figures["rows"]
        register = figures["loop"].get("path_nmse_db", {}).get(ITERATIONS, float("nan"))
        print(f"  {seed:<6}{verdict or 'none':<6}{rows[0][1]:>10.2f}{rows[ITERATIONS][1]:>10.2f}"
              f"{figures['aclr_gain']:>10.2f}{figures['nmse']:>10.2f}{register:>10.2f}"
              f"{int(figures['iter_cycles']):>10}")
    if results:
        worst = {
            "aclr_gain": min(figures["aclr_gain"] for figures in results),
            "nmse": max(figures["nmse"] for figures in results),
            "iter_cycles": max(figures["iter_cycles"] for figures in results),
        }
        print(f"worst over {len(results)} of {len(seeds)} seeds")
        print_targets(target_rows(worst))
    if not simulated:
        print("a simulation did not pass its own checks (column sim)")
    return computed and len(results) == len(seeds), simulated


def measure_eight(folder, paths=8):
    """ACLR gain and NMSE of every path after its own four iterations."""
    loop = read_loop(folder / "loop.txt")
    iterations = loop.get("iterations", {})
    print(f"closed loop on {paths} paths, {int(loop.get('coefficients', 0))} coefficients, "
          f"{int(loop.get('capture_samples', 0))}-sample captures")
    print(f"  {'path':<6}{'iter':>6}{'ACLR 0':>10}{'ACLR 4':>10}{'gain dB':>10}"
          f"{'NMSE dB':>10}{'NMSE reg':>10}  verdict")
    met = True
    for p in range(paths):
        outputs = {}
        for tag in ("set0", "set4"):
            pa_file, ref_file = folder / f"pa_p{p}_{tag}.txt", folder / f"ref_p{p}_{tag}.txt"
            if not pa_file.exists() or not ref_file.exists():
                raise ValueError(f"path {p}: {tag} was not dumped ({pa_file.name}, {ref_file.name})")
            outputs[tag] = load_amplifier(pa_file)[1]
        count = int(iterations.get(p, -1))
        if count < 0:
            raise ValueError(f"loop.txt gives no iteration count for path {p}")
        before, after = aclr_db(outputs["set0"]), aclr_db(outputs["set4"])
        gain = after - before
        nmse = nmse_db(load_reference(folder / f"ref_p{p}_set4.txt"), outputs["set4"])
        ok = gain >= TARGET_ACLR_GAIN_DB and nmse <= TARGET_NMSE_DB and 0 < count <= ITERATIONS
        met &= ok
        register = loop.get("path_nmse_db", {}).get(p, float("nan"))
        print(f"  {p:<6}{count:>6}{before:>10.2f}{after:>10.2f}{gain:>10.2f}"
              f"{nmse:>10.2f}{register:>10.2f}  {'met' if ok else 'missed'}")
    print(f"  targets: ACLR gain >= {TARGET_ACLR_GAIN_DB} dB and NMSE <= {TARGET_NMSE_DB} dB "
          f"after at most {ITERATIONS} iterations of the path")
    if "last_iter_cycles" in loop:
        print(f"  end of capture to commit of the last iteration: "
              f"{int(loop['last_iter_cycles'])} cycles")
    return met


LSTSQ_MARGIN_DB = 0.5
ALIGN_LAGS = 64
ALIGN_WINDOW = 4096
EDGE = 96


def read_lstsq(path):
    settings, luts, pairs = {}, {}, []
    for line in path.read_text().splitlines():
        parts = line.split()
        if parts[0] == "lut":
            k, b, *values = (int(v) for v in parts[1:])
            luts[(k, b)] = values
        elif parts[0] == "pair":
            pairs.append([int(v) for v in parts[1:]])
        else:
            settings[parts[0]] = [float(v) for v in parts[1:]]
    if len(luts) != 8 * 128 or len(pairs) < 1024:
        raise ValueError(f"{path}: expected 1,024 LUT lines and at least 1,024 pairs")
    pairs = np.array(pairs)
    reference = (pairs[:, 0] + 1j * pairs[:, 1]) / FULL_SCALE
    observation = (pairs[:, 2] + 1j * pairs[:, 3]) / FULL_SCALE
    before = np.zeros((8, 128), complex)
    after = np.zeros((8, 128), complex)
    for (k, b), (bi, bq, ai, aq) in luts.items():
        before[k, b] = (bi + 1j * bq) / 16384
        after[k, b] = (ai + 1j * aq) / 16384
    enable, sample_delays, bin_delays, orders = (int(v) for v in settings["structure"])
    branches = []
    for k in range(8):
        if enable >> k & 1:
            field = 4 * k
            branches.append((k, sample_delays >> field & 15, bin_delays >> field & 15,
                             orders >> field & 15))
    return settings, reference, observation, pairs[:, :2], before, after, branches


def actuator_bins(codes):
    power = codes[:, 0] ** 2 + codes[:, 1] ** 2
    bins = np.minimum(np.floor(np.sqrt(power / 65536.0)).astype(np.int64), 127)
    bins -= (bins * bins * 65536 > power)
    bins += ((bins + 1) ** 2 * 65536 <= power) & (bins < 127)
    return bins


def align(reference, observation):
    """Integer lag by correlation over plus or minus 64 samples, then the
    fractional delay to 1/64 sample with the smallest least-squares error."""
    best = (-1.0, 0)
    span = slice(ALIGN_LAGS, ALIGN_LAGS + ALIGN_WINDOW)
    for lag in range(-ALIGN_LAGS, ALIGN_LAGS + 1):
        value = abs(np.vdot(np.roll(observation, -lag)[span], reference[span]))
        best = max(best, (value, lag))
    lag = best[1]
    inner = slice(EDGE, len(reference) - EDGE)
    chosen = None
    for step in range(-FRACTIONS, FRACTIONS + 1):
        shifted = delayed(observation, -(lag + step / FRACTIONS))
        gain = np.vdot(shifted[inner], reference[inner]) / np.vdot(shifted[inner], shifted[inner])
        error = np.sum(np.abs(reference[inner] - gain * shifted[inner]) ** 2)
        if chosen is None or error < chosen[0]:
            chosen = (error, shifted, gain, lag + step / FRACTIONS)
    return chosen[1], chosen[2], chosen[3]


def lstsq_check(folder):
    settings, reference, observation, codes, before, after, branches = read_lstsq(
        folder / "lstsq.txt")
    step = settings["step"][0]
    reference_gain = settings["reference_gain"][0]
    shifted, gain, delay = align(reference, observation)
    normalized = reference_gain * gain / abs(gain) * shifted
    error = reference - normalized
    bins = actuator_bins(codes)
    centre = (bins + 0.5) / 128
    n = np.arange(EDGE, len(reference) - EDGE)
    columns, update = [], np.zeros(len(n), complex)
    for k, m, l, order in branches:
        for p in range(order):
            columns.append(reference[n - m] * centre[n - l] ** p)
        update += reference[n - m] * (after[k] - before[k])[bins[n - l]] / step
    basis = np.array(columns).T
    solution = np.linalg.lstsq(basis, error[n], rcond=None)[0]
    energy = np.sum(np.abs(reference[n]) ** 2)
    error_db = 10 * np.log10(np.sum(np.abs(error[n]) ** 2) / energy)
    numpy_db = 10 * np.log10(np.sum(np.abs(error[n] - basis @ solution) ** 2) / energy)
    hardware_db = 10 * np.log10(np.sum(np.abs(error[n] - update) ** 2) / energy)
    print(f"capture of {len(reference)} samples, {basis.shape[1]} coefficients, "
          f"delay {delay:.3f} samples, gain {abs(gain):.4f}")
    print(f"  NMSE of the error before the update  {error_db:8.2f} dB")
    print(f"  after the update by numpy.linalg.lstsq {numpy_db:8.2f} dB")
    print(f"  after the hardware's update            {hardware_db:8.2f} dB")
    met = hardware_db <= numpy_db + LSTSQ_MARGIN_DB
    print(f"  hardware within {LSTSQ_MARGIN_DB} dB of lstsq: {'met' if met else 'missed'}")
    return met


def self_check():
    """The measurement must read back a known NMSE and see compression in the ACLR."""
    rng = np.random.default_rng(5)
    clean = cfr.ideal_composite()[20000:60000]
    clean = clean / np.sqrt(np.mean(np.abs(clean) ** 2)) * 0.2
    noise = (rng.standard_normal(len(clean)) + 1j * rng.standard_normal(len(clean))) / np.sqrt(2)
    observed = 0.7 * np.exp(0.3j) * (delayed(clean, 37.3) + 0.2 * 10 ** (-40 / 20) * noise)
    measured = nmse_db(clean, observed)
    compressed = clean * (1 - 0.8 * np.abs(clean) ** 2)
    clean_aclr, compressed_aclr = aclr_db(clean), aclr_db(compressed)
    print(f"self-check: NMSE {measured:.2f} dB for -40 dB, ACLR {clean_aclr:.1f} dBc clean and "
          f"{compressed_aclr:.1f} dBc compressed")
    good = abs(measured + 40) < 1.0 and clean_aclr > 60 and compressed_aclr < 50
    print("measurement self-check", "passed" if good else "FAILED")
    return good


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["measure", "lstsq", "nmse", "selfcheck", "eight",
                                         "seeds"])
    parser.add_argument("--tag", default="after", help="dump to check in nmse mode")
    parser.add_argument("folder", type=Path, nargs="?", default=Path("build/adapt_metrics"))
    parser.add_argument("--strict", action="store_true", help="fail when a target is missed")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4, 5],
                        help="seeds of the runs in FOLDER/seed<n>, in seeds mode")
    args = parser.parse_args()
    if args.mode == "selfcheck":
        return 0 if self_check() else 1
    if args.mode == "nmse":
        try:
            _, output = load_amplifier(args.folder / f"pa_{args.tag}.txt")
            value = nmse_db(load_reference(args.folder / f"ref_{args.tag}.txt"), output)
            met = value < TARGET_NMSE_DB
            print(f"NMSE of dump {args.tag}: {value:.2f} dB, target below {TARGET_NMSE_DB} dB")
        except (OSError, ValueError) as error:
            print(f"NMSE could not be computed: {error}")
            met = False
        print("PASS" if met else "FAIL")
        return 0 if met else 1
    if args.mode == "lstsq":
        try:
            met = lstsq_check(args.folder)
        except (OSError, ValueError, KeyError) as error:
            print(f"lstsq check could not run: {error}")
            met = False
        print("PASS" if met else "FAIL")
        return 0 if met else 1
    if args.mode == "seeds":
        try:
            if not self_check():
                raise ValueError("the measurement failed its own check")
            computed, simulated = measure_seeds(args.folder, args.seeds)
        except (OSError, ValueError, KeyError) as error:
            print(f"adapt metrics could not be computed: {error}")
            computed, simulated = False, False
        if not computed:
            print("adapt metrics could not be computed for every seed")
        print("PASS" if computed and simulated else "FAIL")
        return 0 if computed and simulated else 2
    try:
        if not self_check():
            raise ValueError("the measurement failed its own check")
        met = measure_eight(args.folder) if args.mode == "eight" else measure(args.folder)
    except (OSError, ValueError, KeyError) as error:
        print(f"adapt metrics could not be computed: {error}")
        print("FAIL")
        return 2
    print("all targets met" if met else "targets missed")
    if args.strict:
        print("PASS" if met else "FAIL")
    return 0 if met or not args.strict else 1


if __name__ == "__main__":
    sys.exit(main())
