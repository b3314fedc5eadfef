#!/usr/bin/env python3
"""Dual-band amplifier twin, least squares on a pair capture, per-band ACLR and
NMSE, and a closed-loop run of the dual-band basis in NumPy.

A pair capture (pair.txt) holds "name value ..." setting lines and one line
"sample RA_I RA_Q RB_I RB_Q OA_I OA_Q OB_I OB_Q" of 16-bit codes per sample.
"""

import argparse
import os
import sys
from pathlib import Path

# One BLAS thread. On a loaded machine the default thread pool spins against
# the other jobs and makes the least-squares steps about ten times slower.
for _variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_variable, "1")

import numpy as np  # noqa: E402
from scipy import signal  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
import adapt  # noqa: E402
import cfr  # noqa: E402

FULL_SCALE = 32768
LUT_SCALE = 16384
BINS = 128
BRANCHES = 8
BANDS = "ab"

# Composite at four times the band rate, band A at -offset and band B at
# +offset, with offset = 3/16 of the composite rate (552.96 MHz)
RATIO = 4
BAND_RATE = cfr.COMPOSITE_RATE
OFFSET_STEPS = 3
OFFSET_PERIOD = 16
OFFSET = OFFSET_STEPS / OFFSET_PERIOD * RATIO * BAND_RATE

# One Kaiser low-pass serves both the interpolators and the receivers. It is
# flat to 0.35 of the band rate and at least 80 dB down from 0.65 of it.
FILTER_TAPS = 72
FILTER_BETA = 8.0
FILTER_CUTOFF = 0.5 / RATIO
BESSEL_TERMS = 40

SOURCE_OWN, SOURCE_PARTNER, SOURCE_JOINT = 0, 1, 2

TARGET_ACLR_GAIN_DB = adapt.TARGET_ACLR_GAIN_DB
TARGET_NMSE_DB = adapt.TARGET_NMSE_DB
LSTSQ_MARGIN_DB = adapt.LSTSQ_MARGIN_DB
ITERATIONS = adapt.ITERATIONS
TWIN_TOLERANCE = 1e-9
TAP_TOLERANCE = 1e-12
ALIGN_LAGS = 64
FRACTIONS = 64
EDGE = 96
WELCH_SEGMENT = 4096


# Amplifier and receivers

def bessel_i0(x):
    term, total = 1.0, 1.0
    for j in range(1, BESSEL_TERMS):
        term *= (x / (2.0 * j)) ** 2
        total += term
    return total


def prototype():
    """Kaiser-windowed sinc, normalized to unit DC gain. The testbench class
    computes the same taps term by term."""
    taps = np.zeros(FILTER_TAPS)
    centre = (FILTER_TAPS - 1) / 2.0
    for k in range(FILTER_TAPS):
        t = k - centre
        ratio = 2.0 * k / (FILTER_TAPS - 1) - 1.0
        window = bessel_i0(FILTER_BETA * np.sqrt(1.0 - ratio * ratio)) / bessel_i0(FILTER_BETA)
        angle = 2.0 * np.pi * FILTER_CUTOFF * t
        taps[k] = 2.0 * FILTER_CUTOFF * window * (np.sin(angle) / angle if t != 0 else 1.0)
    return taps / taps.sum()


def rotation():
    n = np.arange(OFFSET_PERIOD)
    angle = 2.0 * np.pi * OFFSET_STEPS * n / OFFSET_PERIOD
    return np.cos(angle) + 1j * np.sin(angle)


DEFAULT_AMPLIFIER = {
    "input_tap0": [0.93, 0.0],
    "input_tap1": [0.10, -0.05],
    "input_tap2": [-0.04, 0.02],
    "output_tap0": [0.96, 0.0],
    "output_tap1": [-0.07, 0.04],
    "output_tap2": [0.02, -0.01],
    "am_am": [1.0, 0.6],
    "am_pm": [0.35, 0.6],
}


def taps_of(setup, prefix):
    names = sorted((n for n in setup if n.startswith(prefix) and n[len(prefix):].isdigit()),
                   key=lambda n: int(n[len(prefix):]))
    return np.array([setup[n][0] + 1j * setup[n][1] for n in names])


def spread(taps):
    """Memory taps one band sample apart, as a filter at the composite rate."""
    filter_taps = np.zeros(RATIO * (len(taps) - 1) + 1, complex)
    filter_taps[::RATIO] = taps
    return filter_taps


def dual_amplifier(band_a, band_b, setup=None, prototype_taps=None):
    """Both bands through the composite amplifier and back through each
    receiver's band filter, one output sample per input sample and band."""
    setup = DEFAULT_AMPLIFIER if setup is None else setup
    h = prototype() if prototype_taps is None else prototype_taps
    count = len(band_a)
    turn = rotation()[np.arange(RATIO * count) % OFFSET_PERIOD]

    def interpolate(x):
        stuffed = np.zeros(RATIO * count, complex)
        stuffed[::RATIO] = x
        return signal.lfilter(RATIO * h, 1, stuffed)

    composite = interpolate(band_a) * np.conj(turn) + interpolate(band_b) * turn
    v = signal.lfilter(spread(taps_of(setup, "input_tap")), 1, composite)
    power = v.real ** 2 + v.imag ** 2
    am_alpha, am_beta = setup["am_am"]
    pm_alpha, pm_beta = setup["am_pm"]
    shift = pm_alpha * power / (1.0 + pm_beta * power)
    w = v * (am_alpha / (1.0 + am_beta * power)) * (np.cos(shift) + 1j * np.sin(shift))
    z = signal.lfilter(spread(taps_of(setup, "output_tap")), 1, w)
    observed_a = signal.lfilter(h, 1, z * turn)[RATIO - 1::RATIO]
    observed_b = signal.lfilter(h, 1, z * np.conj(turn))[RATIO - 1::RATIO]
    return observed_a, observed_b


def filter_response_db(frequencies):
    """Prototype gain at frequencies given in units of the band rate."""
    _, response = signal.freqz(prototype(), worN=np.asarray(frequencies) / RATIO, fs=1.0)
    return 20 * np.log10(np.abs(response) + 1e-30)


# Actuator bins and the dual-band basis

def bins_of_power(power):
    """Bin of a power in squared codes, through the squared bin edges."""
    power = np.asarray(power, np.int64)
    bins = np.minimum(np.floor(np.sqrt(power / 65536.0)).astype(np.int64), BINS - 1)
    bins -= (bins * bins * 65536 > power)
    bins += ((bins + 1) ** 2 * 65536 <= power) & (bins < BINS - 1)
    return bins


def code_power(codes):
    return codes[:, 0] ** 2 + codes[:, 1] ** 2


def source_bins(own_codes, partner_codes):
    """Own, partner and joint bins, the joint one from (|x_A|^2 + |x_B|^2)/2
    rounded down. The own bins equal adapt.actuator_bins."""
    own, partner = code_power(own_codes), code_power(partner_codes)
    return np.array([bins_of_power(own), bins_of_power(partner), bins_of_power((own + partner) >> 1)])


def centres(bins):
    return (bins + 0.5) / BINS


def basis(reference, bins, branches, n):
    """phi(k,p)(n) = u(n - m_k) s_k(n - l_k)^p, with s_k the bin centre of
    branch k's index source."""
    centre = centres(bins)
    columns = []
    for _, m, l, order, source in branches:
        for p in range(order):
            columns.append(reference[n - m] * centre[source][n - l] ** p)
    return np.array(columns).T


def regenerate(coefficients, branches):
    """LUT of every branch at the bin centres, rounded to the LUT format."""
    centre = centres(np.arange(BINS))
    tables = np.zeros((BRANCHES, BINS), complex)
    index = 0
    for k, _, _, order, _ in branches:
        for p in range(order):
            tables[k] += coefficients[index] * centre ** p
            index += 1
    return (np.round(tables.real * LUT_SCALE) + 1j * np.round(tables.imag * LUT_SCALE)) / LUT_SCALE


def actuate(reference, bins, tables, branches):
    """Actuator output as codes, with sample and bin delays taking zero
    before the first sample."""
    count = len(reference)
    total = np.zeros(count, complex)
    for k, m, l, _, source in branches:
        sample = np.concatenate([np.zeros(m, complex), reference[:count - m]])
        entry = tables[k][np.concatenate([np.zeros(l, np.int64), bins[source][:count - l]])]
        total += sample * entry
    return to_codes(total)


def to_codes(x):
    i = np.clip(np.round(x.real * FULL_SCALE), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(x.imag * FULL_SCALE), -32768, 32767).astype(np.int64)
    return np.stack([i, q], axis=1)


def from_codes(codes):
    return (codes[:, 0] + 1j * codes[:, 1]) / FULL_SCALE


def identity(branches):
    coefficients = np.zeros(sum(b[3] for b in branches), complex)
    start = 0
    for _, m, _, order, _ in branches:
        if m == 0 and order > 0:
            coefficients[start] = 1.0
            return coefficients
        start += order
    raise ValueError("no branch with sample delay 0 to carry the identity set")


# Measurements

def align(reference, observation):
    """Integer lag by correlation over plus or minus 64 samples, then the
    fractional delay on the 1/64 grid with the smallest least-squares error,
    searched at a stride of 8 and then around the best point. Returns the
    shifted observation, the complex gain and the delay."""
    count = len(reference)
    size = 1 << int(np.ceil(np.log2(2 * count)))
    correlation = np.fft.ifft(np.fft.fft(observation, size) * np.conj(np.fft.fft(reference, size)))
    lags = np.concatenate([np.arange(0, ALIGN_LAGS + 1), np.arange(-ALIGN_LAGS, 0)])
    lag = int(lags[np.argmax(np.abs(correlation[lags]))])
    inner = slice(EDGE, count - EDGE)
    results = {}

    def error_at(step):
        if step not in results:
            shifted = adapt.delayed(observation, -(lag + step / FRACTIONS))
            gain = np.vdot(shifted[inner], reference[inner]) / np.vdot(shifted[inner], shifted[inner])
            error = np.sum(np.abs(reference[inner] - gain * shifted[inner]) ** 2)
            results[step] = (error, shifted, gain)
        return results[step][0]

    best = min(range(-FRACTIONS, FRACTIONS + 1, 8), key=error_at)
    best = min(range(max(best - 7, -FRACTIONS), min(best + 7, FRACTIONS) + 1), key=error_at)
    _, shifted, gain = results[best]
    return shifted, gain, lag + best / FRACTIONS


def nmse_db(reference, observation):
    shifted, gain, _ = align(reference, observation)
    inner = slice(EDGE, len(reference) - EDGE)
    error = reference[inner] - gain * shifted[inner]
    return 10 * np.log10(np.sum(np.abs(error) ** 2) / np.sum(np.abs(reference[inner]) ** 2))


def aclr_db(x, segment=WELCH_SEGMENT):
    """Worse of the two outer carriers of a band against the channel 20 MHz
    outside them, by Welch PSD on the band's own stream."""
    frequencies, density = signal.welch(x, BAND_RATE, window="blackmanharris", nperseg=segment,
                                        return_onesided=False, scaling="density")
    first, last = cfr.CARRIER_FREQUENCIES[0], cfr.CARRIER_FREQUENCIES[-1]

    def band(centre):
        return cfr.band_power(frequencies, density, centre, cfr.MEASURE_BANDWIDTH)

    lower = band(first) / band(first - cfr.CHANNEL_BANDWIDTH)
    upper = band(last) / band(last + cfr.CHANNEL_BANDWIDTH)
    return 10 * np.log10(min(lower, upper))


# Closed loop in NumPy

LOOP_SAMPLES = 16384
LOOP_DRIVE_RMS = 0.16
LOOP_STEP = 1.0
OBSERVATION_GAIN = 2.0
BAND_B_START = 300000

# Eight branches, 30 coefficients: (branch, sample delay, bin delay, order, source)
LOOP_BRANCHES = [
    (0, 0, 0, 6, SOURCE_OWN),
    (1, 1, 1, 4, SOURCE_OWN),
    (2, 2, 2, 3, SOURCE_OWN),
    (3, 0, 0, 4, SOURCE_PARTNER),
    (4, 0, 0, 5, SOURCE_JOINT),
    (5, 3, 3, 2, SOURCE_OWN),
    (6, 1, 1, 3, SOURCE_PARTNER),
    (7, 1, 1, 3, SOURCE_JOINT),
]


def loop_stimulus(drive_rms, count=LOOP_SAMPLES):
    """Band A from the four-carrier composite of the CFR measurement, band B
    from a later stretch of it, mirrored, so the two envelopes are unrelated."""
    composite = cfr.ideal_composite()

    def band(start):
        x = composite[start:start + count]
        return to_codes(x / np.sqrt(np.mean(np.abs(x) ** 2)) * drive_rms)

    a, b = band(20000), band(BAND_B_START)
    b[:, 1] = -b[:, 1]
    return a, b


def closed_loop(codes, branches, setup=None, iterations=ITERATIONS, step=LOOP_STEP, quiet=False):
    """Direct learning on both bands of one pair. Every iteration plays both
    bands' current sets, observes each band through its receiver, and updates
    each band by least squares on the dual-band basis with the error against
    a reference gain fixed at the first capture. Returns one row per set:
    ACLR of both DAC streams, ACLR of both observations and NMSE of both,
    and the first capture with the update made from it."""
    references = [from_codes(c) for c in codes]
    bins = [source_bins(codes[0], codes[1]), source_bins(codes[1], codes[0])]
    coefficients = [identity(branches), identity(branches)]
    reference_gain = [None, None]
    n = np.arange(EDGE, len(references[0]) - EDGE)
    rows, first = [], None
    for iteration in range(iterations + 1):
        dac = [actuate(references[x], bins[x], regenerate(coefficients[x], branches), branches)
               for x in range(2)]
        observed_codes = [to_codes(OBSERVATION_GAIN * y)
                          for y in dual_amplifier(from_codes(dac[0]), from_codes(dac[1]), setup)]
        observed = [from_codes(c) for c in observed_codes]
        if first is None:
            first = {"observation_codes": observed_codes, "before": list(coefficients),
                     "update": [None, None], "reference_gain": reference_gain}
        row = {"dac_aclr": [], "obs_aclr": [], "nmse": []}
        for x in range(2):
            shifted, gain, _ = align(references[x], observed[x])
            if reference_gain[x] is None:
                reference_gain[x] = abs(gain)
            error = references[x] - reference_gain[x] * gain / abs(gain) * shifted
            row["dac_aclr"].append(aclr_db(from_codes(dac[x])))
            row["obs_aclr"].append(aclr_db(observed[x]))
            row["nmse"].append(nmse_db(references[x], observed[x]))
            if iteration < iterations:
                phi = basis(references[x], bins[x], branches, n)
                update = np.linalg.lstsq(phi, error[n], rcond=None)[0]
                if iteration == 0:
                    first["update"][x] = update
                coefficients[x] = coefficients[x] + step * update
        rows.append(row)
        if not quiet:
            name = "no DPD" if iteration == 0 else f"iteration {iteration}"
            print(f"  {name:<12}" + "".join(f"{row[key][x]:>9.2f}" for x in range(2)
                                          for key in ("dac_aclr", "obs_aclr", "nmse")), flush=True)
    return rows, first


# Twin check of the testbench class

def read_setup(path):
    setup = {}
    for line in path.read_text().splitlines():
        if line.strip():
            name, *values = line.split()
            setup[name] = [float(v) for v in values]
    return setup


def read_twin(folder):
    setup = read_setup(folder / "dual_setup.txt")
    data = np.loadtxt(folder / "dual.txt", ndmin=2)
    if data.shape[1] != 8:
        raise ValueError(f"{folder / 'dual.txt'}: expected lines of eight values")
    return {"setup": setup, "data": data}


def twin_faults(record):
    """Differences between a recorded run of dr_dual_pa_model and this twin."""
    setup, data = record["setup"], record["data"]
    faults = []
    if len(data) < 1000:
        faults.append(f"only {len(data)} samples recorded")
    if setup.get("ratio") != [RATIO] or setup.get("offset") != [OFFSET_STEPS, OFFSET_PERIOD]:
        faults.append(f"band plan {setup.get('ratio')} {setup.get('offset')} is not this twin's")
    recorded = np.array([setup.get(f"filter_tap{k}", [np.nan])[0] for k in range(FILTER_TAPS)])
    tap_error = np.max(np.abs(recorded - prototype()))
    if not tap_error <= TAP_TOLERANCE:
        faults.append(f"filter taps differ by {tap_error:.3g}")
    codes = data[:, :4]
    if np.any(codes != np.round(codes)) or np.any(np.abs(codes) > FULL_SCALE):
        faults.append("band inputs are not 16-bit codes")
    band_a = (codes[:, 0] + 1j * codes[:, 1]) / FULL_SCALE
    band_b = (codes[:, 2] + 1j * codes[:, 3]) / FULL_SCALE
    seen = [data[:, 4] + 1j * data[:, 5], data[:, 6] + 1j * data[:, 7]]
    try:
        wanted = dual_amplifier(band_a, band_b, setup)
    except (KeyError, ValueError) as error:
        return faults + [f"amplifier settings unreadable: {error}"]
    for receiver in range(2):
        difference = np.abs(wanted[receiver] - seen[receiver])
        worst = int(np.argmax(difference))
        if not difference[worst] <= TWIN_TOLERANCE:
            faults.append(f"receiver {receiver} differs by {difference[worst]:.3g} at sample {worst}")
    if not np.mean(np.abs(seen[0]) ** 2) > 1e-6:
        faults.append("receiver 0 recorded no signal")
    return faults


def twin_alterations(record):
    """Altered copies of a record, each of which the twin check must reject."""
    cases = []

    def case(name, change):
        altered = {"setup": {k: list(v) for k, v in record["setup"].items()},
                   "data": record["data"].copy()}
        change(altered)
        cases.append((name, altered))

    middle = len(record["data"]) // 2

    def swap(r):
        r["data"][:, 4:8] = np.roll(r["data"][:, 4:8], 2, axis=1)
    case("one receiver 0 sample off by 1e-6",
         lambda r: r["data"].__setitem__((middle, 4), r["data"][middle, 4] + 1e-6))
    case("receivers swapped", swap)
    case("receiver 1 one sample late",
         lambda r: r["data"].__setitem__((slice(1, None), slice(6, 8)), r["data"][:-1, 6:8]))
    case("band B code one step off",
         lambda r: r["data"].__setitem__((middle, 2), r["data"][middle, 2] + 1))
    case("filter tap 10 off by 1e-9",
         lambda r: r["setup"]["filter_tap10"].__setitem__(0, r["setup"]["filter_tap10"][0] + 1e-9))
    case("AM/PM of the record 1 % stronger",
         lambda r: r["setup"]["am_pm"].__setitem__(0, r["setup"]["am_pm"][0] * 1.01))
    case("record cut to 900 samples", lambda r: r.__setitem__("data", r["data"][:900]))
    return cases


def twin_check(folder):
    record = read_twin(folder)
    data = record["data"]
    faults = twin_faults(record)
    print(f"dual-band amplifier twin: {len(data)} samples, "
          f"largest output {np.max(np.abs(data[:, 4:8])):.4f}")
    for text in faults:
        print(f"  {text}")
    if not faults:
        setup = record["setup"]
        codes = data[:, :4] / FULL_SCALE
        wanted = dual_amplifier(codes[:, 0] + 1j * codes[:, 1], codes[:, 2] + 1j * codes[:, 3], setup)
        worst = max(np.max(np.abs(wanted[r] - (data[:, 4 + 2 * r] + 1j * data[:, 5 + 2 * r])))
                    for r in range(2))
        print(f"  record matches, largest difference {worst:.3g} against {TWIN_TOLERANCE:g} allowed")
    else:
        print("  record DIFFERS")
    missed = 0
    for name, altered in twin_alterations(record):
        found = twin_faults(altered)
        missed += not found
        print(f"  altered record, {name:<36} {'caught: ' + found[0] if found else 'MISSED'}")
    return not faults and missed == 0


# Pair capture

def decode_structure(enable, sample_delays, bin_delays, orders, sources):
    """Enabled branches as (branch, m, l, order, source). Source code 3 is
    reserved and indexes by the own magnitude."""
    branches = []
    for k in range(BRANCHES):
        if enable >> k & 1:
            source = sources >> 2 * k & 3
            branches.append((k, sample_delays >> 4 * k & 15, bin_delays >> 4 * k & 15,
                             orders >> 4 * k & 15, SOURCE_OWN if source == 3 else source))
    return branches


def encode_structure(branches):
    fields = [0, 0, 0, 0, 0]
    for k, m, l, order, source in branches:
        fields[0] |= 1 << k
        fields[1] |= m << 4 * k
        fields[2] |= l << 4 * k
        fields[3] |= order << 4 * k
        fields[4] |= source << 2 * k
    return fields


def read_pair(path):
    bands = {x: {"luts": {}} for x in BANDS}
    samples = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        if not parts:
            continue
        try:
            name = parts[0]
            if name == "sample" and len(parts) == 9:
                samples.append([int(v) for v in parts[1:]])
            elif name == "structure" and len(parts) == 7 and parts[1] in BANDS:
                bands[parts[1]]["branches"] = decode_structure(*(int(v) for v in parts[2:]))
            elif name in ("reference_gain", "step") and len(parts) == 3 and parts[1] in BANDS:
                bands[parts[1]][name] = float(parts[2])
            elif name == "lut" and len(parts) == 8 and parts[1] in BANDS:
                k, b, *values = (int(v) for v in parts[2:])
                bands[parts[1]]["luts"][(k, b)] = values
            else:
                raise ValueError("unknown line")
        except ValueError:
            raise ValueError(f"{path} line {number}: cannot read '{line}'") from None
    if len(samples) < 1024:
        raise ValueError(f"{path}: {len(samples)} samples, at least 1,024 needed")
    samples = np.array(samples, np.int64)
    for x, band in bands.items():
        if "branches" not in band or "reference_gain" not in band:
            raise ValueError(f"{path}: band {x} has no structure or reference_gain line")
        luts = band.pop("luts")
        if luts and (len(luts) != BRANCHES * BINS or not band.get("step")):
            raise ValueError(f"{path}: band {x} has {len(luts)} LUT lines, needs "
                             f"{BRANCHES * BINS} and a nonzero step")
        if luts:
            before, after = np.zeros((BRANCHES, BINS), complex), np.zeros((BRANCHES, BINS), complex)
            for (k, b), (bi, bq, ai, aq) in luts.items():
                before[k, b] = (bi + 1j * bq) / LUT_SCALE
                after[k, b] = (ai + 1j * aq) / LUT_SCALE
            band["before"], band["after"] = before, after
    for index, x in enumerate(BANDS):
        bands[x]["reference_codes"] = samples[:, 2 * index:2 * index + 2]
        bands[x]["observation_codes"] = samples[:, 4 + 2 * index:6 + 2 * index]
    return bands


def write_pair(path, bands):
    lines = []
    for x in BANDS:
        band = bands[x]
        lines.append("structure " + x + " " + " ".join(str(v) for v in encode_structure(band["branches"])))
        lines.append(f"reference_gain {x} {band['reference_gain']:.17g}")
        if "after" in band:
            lines.append(f"step {x} {band['step']:.17g}")
            before = to_lut_codes(band["before"])
            after = to_lut_codes(band["after"])
            for k in range(BRANCHES):
                for b in range(BINS):
                    lines.append(f"lut {x} {k} {b} {before[k, b, 0]} {before[k, b, 1]} "
                                 f"{after[k, b, 0]} {after[k, b, 1]}")
    columns = np.concatenate([bands[x]["reference_codes"] for x in BANDS]
                             + [bands[x]["observation_codes"] for x in BANDS], axis=1)
    lines += ["sample " + " ".join(str(v) for v in row) for row in columns]
    path.write_text("\n".join(lines) + "\n")


def to_lut_codes(tables):
    return np.stack([np.round(tables.real * LUT_SCALE), np.round(tables.imag * LUT_SCALE)],
                    axis=2).astype(np.int64)


def band_lstsq(bands, index):
    """One band of a pair capture: alignment, error, least squares on the
    dual-band basis and, when the record holds the loop's LUTs, the NMSE left
    by the hardware's update."""
    band, partner = bands[BANDS[index]], bands[BANDS[1 - index]]
    codes, partner_codes = band["reference_codes"], partner["reference_codes"]
    reference, observation = from_codes(codes), from_codes(band["observation_codes"])
    shifted, gain, delay = align(reference, observation)
    error = reference - band["reference_gain"] * gain / abs(gain) * shifted
    bins = source_bins(codes, partner_codes)
    n = np.arange(EDGE, len(reference) - EDGE)
    phi = basis(reference, bins, band["branches"], n)
    solution = np.linalg.lstsq(phi, error[n], rcond=None)[0]
    energy = np.sum(np.abs(reference[n]) ** 2)

    def level(residual):
        return 10 * np.log10(np.sum(np.abs(residual) ** 2) / energy)

    result = {
        "coefficients": phi.shape[1], "delay": delay, "gain": abs(gain),
        "error_db": level(error[n]), "numpy_db": level(error[n] - phi @ solution),
        "solution": solution,
        "reference_aclr": aclr_db(reference), "observation_aclr": aclr_db(observation),
        "nmse": nmse_db(reference, observation),
    }
    if "after" in band:
        update = np.zeros(len(n), complex)
        for k, m, l, _, source in band["branches"]:
            update += reference[n - m] * (band["after"][k] - band["before"][k])[bins[source][n - l]]
        result["hardware_db"] = level(error[n] - update / band["step"])
    return result


def lstsq_check(path, quiet=False):
    """Both bands of a pair capture. A band with LUT lines passes when the
    hardware's update leaves at most 0.5 dB more error than lstsq."""
    bands = read_pair(path)
    judged, met = 0, True
    for index, x in enumerate(BANDS):
        result = band_lstsq(bands, index)
        if not quiet:
            print(f"band {x.upper()}: {len(bands[x]['reference_codes'])} samples, "
                  f"{result['coefficients']} coefficients, delay {result['delay']:.3f}, "
                  f"gain {result['gain']:.4f}")
            print(f"  ACLR of the reference {result['reference_aclr']:.2f} dBc, of the observation "
                  f"{result['observation_aclr']:.2f} dBc, NMSE {result['nmse']:.2f} dB")
            print(f"  error before the update {result['error_db']:8.2f} dB, "
                  f"after lstsq {result['numpy_db']:8.2f} dB")
        if "hardware_db" in result:
            judged += 1
            ok = result["hardware_db"] <= result["numpy_db"] + LSTSQ_MARGIN_DB
            met &= ok
            if not quiet:
                print(f"  after the hardware's update {result['hardware_db']:8.2f} dB, "
                      f"{'within' if ok else 'NOT within'} {LSTSQ_MARGIN_DB} dB of lstsq")
        elif not quiet:
            print("  no LUT lines, so this band is not judged")
    if judged == 0:
        if not quiet:
            print("the record holds no update of either band")
        return False
    return met


# Self-check

PASSBAND_EDGE = 0.35
STOPBAND_EDGE = 0.65
PASSBAND_RIPPLE_DB = 0.01
STOPBAND_DB = -80.0
ISOLATION_DB = -70.0


def measured_region():
    """Half width of the span that a band's ACLR reads: the outer carriers
    and the adjacent channel beyond each."""
    return max(abs(f) for f in cfr.CARRIER_FREQUENCIES) + cfr.CHANNEL_BANDWIDTH + \
        cfr.MEASURE_BANDWIDTH / 2


def region_power(x):
    frequencies, density = signal.welch(x, BAND_RATE, window="blackmanharris", nperseg=WELCH_SEGMENT,
                                        return_onesided=False, scaling="density")
    return density[np.abs(frequencies) <= measured_region()].sum()


def check_band_plan(codes):
    """The prototype's passband and stopband, and the power that one band
    alone puts into the other receiver's measured span."""
    passband = filter_response_db(np.linspace(0, PASSBAND_EDGE, 200))
    stopband = filter_response_db(np.linspace(STOPBAND_EDGE, RATIO / 2, 2000))
    ripple, rejection = np.max(np.abs(passband)), np.max(stopband)
    print(f"band plan: bands at -+{OFFSET / 1e6:.2f} MHz on a {RATIO * BAND_RATE / 1e6:.2f} MS/s "
          f"composite, each read over +-{measured_region() / 1e6:.1f} MHz")
    print(f"  prototype of {FILTER_TAPS} taps: passband ripple {ripple:.4f} dB to "
          f"{PASSBAND_EDGE} of the band rate, stopband {rejection:.1f} dB from {STOPBAND_EDGE}")
    good = ripple <= PASSBAND_RIPPLE_DB and rejection <= STOPBAND_DB
    silent = np.zeros_like(from_codes(codes[0]))
    for x in range(2):
        drive = [from_codes(codes[0]), silent] if x == 0 else [silent, from_codes(codes[1])]
        observed = dual_amplifier(*drive)
        isolation = 10 * np.log10(region_power(observed[1 - x]) / region_power(observed[x]))
        good &= isolation <= ISOLATION_DB
        print(f"  band {BANDS[x].upper()} alone: receiver {1 - x} reads {isolation:.1f} dB of it "
              f"(at most {ISOLATION_DB} dB)")
    return good


def check_measurement(codes):
    """NMSE must read back a known error and ACLR must see compression."""
    rng = np.random.default_rng(5)
    clean = from_codes(codes[0])
    noise = (rng.standard_normal(len(clean)) + 1j * rng.standard_normal(len(clean))) / np.sqrt(2)
    rms = np.sqrt(np.mean(np.abs(clean) ** 2))
    observed = 0.7 * np.exp(0.3j) * (adapt.delayed(clean, 17.3) + rms * 10 ** (-40 / 20) * noise)
    measured = nmse_db(clean, observed)
    compressed = clean * (1 - 2.0 * np.abs(clean) ** 2)
    clean_aclr, compressed_aclr = aclr_db(clean), aclr_db(compressed)
    good = abs(measured + 40) < 1.0 and clean_aclr > 60 and compressed_aclr < 50
    print(f"measurement: NMSE {measured:.2f} dB for -40 dB, ACLR {clean_aclr:.1f} dBc clean and "
          f"{compressed_aclr:.1f} dBc compressed")
    return good


def loop_verdict(rows):
    """Per band: ACLR gain of the observation and the final NMSE."""
    gains = [rows[-1]["obs_aclr"][x] - rows[0]["obs_aclr"][x] for x in range(2)]
    nmse = [rows[-1]["nmse"][x] for x in range(2)]
    met = all(g >= TARGET_ACLR_GAIN_DB for g in gains) and all(v <= TARGET_NMSE_DB for v in nmse)
    for x in range(2):
        print(f"  band {BANDS[x].upper()}: ACLR gain {gains[x]:.2f} dB (at least "
              f"{TARGET_ACLR_GAIN_DB}), NMSE {nmse[x]:.2f} dB (at most {TARGET_NMSE_DB})")
    return met


def print_loop_header(title):
    print(title)
    print(f"  {'set':<12}" + "".join(f"{name + ' ' + x.upper():>9}" for x in BANDS
                                     for name in ("DAC", "obs", "NMSE")))


def pair_record(codes, first, branches, step, half_update_b=False, own_sources_a=False):
    """The first capture of a closed loop as a pair record, with the update
    that the loop made from it as the hardware's LUTs."""
    bands = {}
    for x, name in enumerate(BANDS):
        scale = 0.5 if half_update_b and x == 1 else 1.0
        recorded = [(k, m, l, order, SOURCE_OWN if own_sources_a and x == 0 else source)
                    for k, m, l, order, source in branches]
        bands[name] = {
            "branches": recorded, "reference_gain": first["reference_gain"][x], "step": step,
            "before": regenerate(first["before"][x], branches),
            "after": regenerate(first["before"][x] + scale * step * first["update"][x], branches),
            "reference_codes": codes[x], "observation_codes": first["observation_codes"][x],
        }
    return bands


def check_pair_record(codes, first, branches, folder):
    """The reader and lstsq check on a record of the NumPy loop, which must
    pass, and on altered records, which must fail."""
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "pair.txt"
    write_pair(path, pair_record(codes, first, branches, LOOP_STEP))
    print(f"pair record {path}")
    good = lstsq_check(path)
    for name, change in (("band B's LUTs with half the update", {"half_update_b": True}),
                         ("band A's sources recorded as own", {"own_sources_a": True})):
        altered = folder / "pair_altered.txt"
        write_pair(altered, pair_record(codes, first, branches, LOOP_STEP, **change))
        rejected = not lstsq_check(altered, quiet=True)
        good &= rejected
        print(f"  altered record, {name:<36} {'rejected' if rejected else 'ACCEPTED'}")
    text = path.read_text().splitlines()
    broken = folder / "pair_broken.txt"
    broken.write_text("\n".join(line for line in text if not line.startswith("reference_gain b"))
                      + "\n")
    try:
        read_pair(broken)
        print("  a record without band B's reference gain was read")
        good = False
    except ValueError as error:
        print(f"  a record without band B's reference gain is refused: {error}")
    return good


def self_check(folder):
    codes = loop_stimulus(LOOP_DRIVE_RMS)
    good = check_band_plan(codes)
    good &= check_measurement(codes)
    coefficients = sum(b[3] for b in LOOP_BRANCHES)
    print_loop_header(f"closed loop, drive {LOOP_DRIVE_RMS} rms per band, {len(LOOP_BRANCHES)} "
                      f"branches, {coefficients} coefficients per band, own, partner and joint")
    rows, first = closed_loop(codes, LOOP_BRANCHES)
    met = loop_verdict(rows)
    print(f"  targets {'met' if met else 'MISSED'}")
    good &= met

    # Without the partner and joint sources the same loop must miss, which
    # shows that the cross-band terms come from the amplifier
    own = [(k, m, l, order, SOURCE_OWN) for k, m, l, order, _ in LOOP_BRANCHES]
    print_loop_header("closed loop, the same branches all indexed by the own magnitude")
    missed = not loop_verdict(closed_loop(codes, own)[0])
    print(f"  targets {'missed, as they must be' if missed else 'MET, so the check cannot tell'}")
    good &= missed

    good &= check_pair_record(codes, first, LOOP_BRANCHES, folder)
    return good


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["models", "lstsq", "selfcheck"])
    parser.add_argument("folder", type=Path, nargs="?", default=Path("build/dual_numpy"),
                        help="record folder, or where selfcheck writes its pair records")
    args = parser.parse_args()
    checks = {"models": lambda: twin_check(args.folder),
              "lstsq": lambda: lstsq_check(args.folder / "pair.txt"),
              "selfcheck": lambda: self_check(args.folder)}
    try:
        good = checks[args.mode]()
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"{args.mode} check could not run: {error}")
        good = False
    print("PASS" if good else "FAIL")
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
