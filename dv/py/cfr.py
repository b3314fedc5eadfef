#!/usr/bin/env python3
"""Four-carrier OFDM stimulus and CFR measurement (PAPR, EVM, ACLR)."""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import signal

COMPOSITE_RATE = 737.28e6
CARRIER_RATE = 30.72e6
INTERPOLATION = 24
FFT_SIZE = 1024
SUBCARRIERS = 612
CYCLIC_PREFIX = 72
SYMBOLS = 12
SUBCARRIER_SPACING = CARRIER_RATE / FFT_SIZE
CARRIER_FREQUENCIES = (-30e6, -10e6, 10e6, 30e6)
CHANNEL_BANDWIDTH = 20e6
MEASURE_BANDWIDTH = SUBCARRIERS * SUBCARRIER_SPACING
CARRIER_RMS = 0.1
FULL_SCALE = 32768

# Thresholds relative to the composite rms, in dB
STAGE_THRESHOLD_DB = 7.8
CLIP_THRESHOLD_DB = 7.5

TARGET_PAPR_DB = 7.5
TARGET_EVM_PERCENT = 2.5
TARGET_ACLR_DB = 55.0
CCDF_PROBABILITY = 1e-4


def qam64(rng, count):
    levels = np.arange(-7, 8, 2)
    points = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    return points / np.sqrt(42.0)


def active_bins():
    half = SUBCARRIERS // 2
    return np.concatenate([np.arange(FFT_SIZE - half, FFT_SIZE), np.arange(1, half + 1)])


def carrier_symbols(seed):
    rng = np.random.default_rng(seed)
    return qam64(rng, SYMBOLS * SUBCARRIERS).reshape(SYMBOLS, SUBCARRIERS)


def carrier_seed(carrier, symbol_seed=1):
    """Generator seed of one carrier's symbols. Symbol seed 1 gives the
    seeds 1 to 4 that the CFR figures were measured with, and every further
    symbol seed takes the next four, so no two seeds share a carrier."""
    if symbol_seed < 1:
        raise ValueError(f"symbol seed {symbol_seed} is below 1")
    return (symbol_seed - 1) * len(CARRIER_FREQUENCIES) + carrier + 1


def modulate(symbols):
    """OFDM with a cyclic prefix, band-limited as one looping sequence.

    Without the band limit the symbol edges spread into the neighbouring
    carriers and set an EVM and ACLR floor of their own. The filter is applied
    over the whole loop in the frequency domain, so the sequence stays
    periodic and the source can replay it without a seam.
    """
    bins = active_bins()
    blocks = []
    for row in symbols:
        spectrum = np.zeros(FFT_SIZE, complex)
        spectrum[bins] = row
        body = np.fft.ifft(spectrum) * FFT_SIZE / np.sqrt(SUBCARRIERS)
        blocks.append(np.concatenate([body[-CYCLIC_PREFIX:], body]))
    sequence = np.concatenate(blocks)
    frequency = np.abs(np.fft.fftfreq(len(sequence), 1 / CARRIER_RATE))
    edge, stop = MEASURE_BANDWIDTH / 2 + 100e3, CHANNEL_BANDWIDTH / 2
    mask = np.clip((stop - frequency) / (stop - edge), 0, 1)
    mask = 0.5 - 0.5 * np.cos(np.pi * mask)
    return np.fft.ifft(np.fft.fft(sequence) * mask)


def demodulate(sequence):
    length = FFT_SIZE + CYCLIC_PREFIX
    blocks = sequence.reshape(SYMBOLS, length)[:, CYCLIC_PREFIX:]
    return np.fft.fft(blocks, axis=1)[:, active_bins()] * np.sqrt(SUBCARRIERS) / FFT_SIZE


def quantize(values, rms):
    scaled = values * (rms * FULL_SCALE)
    i = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return i, q


def nco_step(frequency):
    return int(round(frequency / COMPOSITE_RATE * 2**32)) % 2**32


def period_cycles():
    return SYMBOLS * (FFT_SIZE + CYCLIC_PREFIX) * INTERPOLATION // 2


def composite_rms_code():
    return CARRIER_RMS * FULL_SCALE * np.sqrt(len(CARRIER_FREQUENCIES))


def generate(folder, stage_db, clip_db, symbol_seed=1):
    folder.mkdir(parents=True, exist_ok=True)
    for carrier, frequency in enumerate(CARRIER_FREQUENCIES):
        samples = modulate(carrier_symbols(carrier_seed(carrier, symbol_seed)))
        i, q = quantize(samples, CARRIER_RMS)
        words = ((q & 0xFFFF) << 16) | (i & 0xFFFF)
        np.savetxt(folder / f"carrier{carrier}.hex", words, fmt="%08x")

    # Settings read by the testbench, one "name value" per line
    rms = composite_rms_code()
    threshold = int(round(rms * 10 ** (stage_db / 20)))
    clip = int(round(rms * 10 ** (clip_db / 20)))
    lines = [f"carriers {len(CARRIER_FREQUENCIES)}", "rate 2", "gain 16384"]
    lines += [f"nco{c} {nco_step(f)}" for c, f in enumerate(CARRIER_FREQUENCIES)]
    lines += [f"threshold {threshold}", "half_window 16", f"clip {clip}"]
    lines += [f"cycles {period_cycles() + 6000}"]
    (folder / "setup.txt").write_text("\n".join(lines) + "\n")
    print(f"wrote {len(CARRIER_FREQUENCIES)} carriers of {SYMBOLS} symbols "
          f"(symbol seed {symbol_seed}) to {folder}")


def load_dac(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if table.shape[0] < 1000 or table.shape[1] != 5:
        raise ValueError(f"{path}: expected lines of cycle and four sample codes")
    lanes = table[:, 1::2] + 1j * table[:, 2::2]
    return lanes.reshape(-1) / FULL_SCALE


def papr_db(x):
    power = np.abs(x) ** 2
    return 10 * np.log10(np.quantile(power, 1 - CCDF_PROBABILITY) / power.mean())


def band_power(frequencies, density, center, width):
    inside = np.abs(frequencies - center) <= width / 2
    return density[inside].sum()


def aclr_db(x):
    frequencies, density = signal.welch(x, COMPOSITE_RATE, window="blackmanharris", nperseg=16384,
                                        return_onesided=False, scaling="density")
    lower = band_power(frequencies, density, CARRIER_FREQUENCIES[0], MEASURE_BANDWIDTH)
    upper = band_power(frequencies, density, CARRIER_FREQUENCIES[-1], MEASURE_BANDWIDTH)
    lower_adjacent = band_power(frequencies, density, CARRIER_FREQUENCIES[0] - CHANNEL_BANDWIDTH,
                                MEASURE_BANDWIDTH)
    upper_adjacent = band_power(frequencies, density, CARRIER_FREQUENCIES[-1] + CHANNEL_BANDWIDTH,
                                MEASURE_BANDWIDTH)
    return min(10 * np.log10(lower / lower_adjacent), 10 * np.log10(upper / upper_adjacent))


def evm_percent(x, carrier):
    """Demodulates one carrier and returns its rms EVM against the stimulus.

    The reference is the demodulated stimulus itself, as written to the
    carrier file, so the figure is the error that the path adds. The channel
    estimate per subcarrier is smoothed by a polynomial fit, so it removes the
    upconverter's passband shape and delay but not the CFR noise.
    """
    i, q = quantize(modulate(carrier_symbols(carrier_seed(carrier))), CARRIER_RMS)
    reference = (i + 1j * q) / (CARRIER_RMS * FULL_SCALE)
    reference_symbols = demodulate(reference)
    n = np.arange(len(x))
    mixed = x * np.exp(-2j * np.pi * CARRIER_FREQUENCIES[carrier] / COMPOSITE_RATE * n)
    taps = channel_filter()
    delay = (len(taps) - 1) // 2
    filtered = signal.fftconvolve(mixed, taps, mode="full")[delay:delay + len(mixed)]

    # The stimulus loops, so one period of it is a cyclic shift of the
    # reference. Skip the filter's start-up, then find the sample phase and
    # the shift with the strongest circular correlation.
    skip = len(taps) // INTERPOLATION + 2
    reference_spectrum = np.conj(np.fft.fft(reference))
    best = (0.0, None, 0)
    for phase in range(INTERPOLATION):
        segment = filtered[phase::INTERPOLATION][skip:skip + len(reference)]
        if len(segment) < len(reference):
            raise ValueError(f"carrier {carrier}: capture shorter than one stimulus period")
        correlation = np.abs(np.fft.ifft(np.fft.fft(segment) * reference_spectrum))
        if correlation.max() > best[0]:
            best = (correlation.max(), segment, int(correlation.argmax()))
    _, segment, shift = best
    received = np.roll(segment, -shift)

    demodulated = demodulate(received)
    raw = (demodulated * np.conj(reference_symbols)).sum(0) / (np.abs(reference_symbols) ** 2).sum(0)
    index = np.linspace(-1, 1, SUBCARRIERS)
    magnitude = np.polyval(np.polyfit(index, np.abs(raw), 8), index)
    angle = np.polyval(np.polyfit(index, np.unwrap(np.angle(raw)), 8), index)
    equalized = demodulated / (magnitude * np.exp(1j * angle))
    error = equalized - reference_symbols
    return 100 * np.sqrt((np.abs(error) ** 2).sum() / (np.abs(reference_symbols) ** 2).sum())


def channel_filter():
    # The guard between carriers is only 1.64 MHz wide, hence the long filter
    return signal.firwin(4001, CHANNEL_BANDWIDTH / 2, fs=COMPOSITE_RATE, window=("kaiser", 8.0))


def ideal_composite():
    total = 0
    taps = channel_filter() * INTERPOLATION
    for carrier, frequency in enumerate(CARRIER_FREQUENCIES):
        i, q = quantize(modulate(carrier_symbols(carrier_seed(carrier))), CARRIER_RMS)
        baseband = (i + 1j * q) / FULL_SCALE
        upsampled = signal.resample_poly(np.tile(baseband, 2), INTERPOLATION, 1, window=taps)
        n = np.arange(len(upsampled))
        total = total + upsampled * np.exp(2j * np.pi * frequency / COMPOSITE_RATE * n)
    return total


def report(x, label):
    figures = [("PAPR at 0.01% CCDF", papr_db(x), TARGET_PAPR_DB, "dB", "max")]
    for carrier in range(len(CARRIER_FREQUENCIES)):
        figures.append((f"EVM carrier {carrier}", evm_percent(x, carrier), TARGET_EVM_PERCENT, "%", "max"))
    figures.append(("ACLR", aclr_db(x), TARGET_ACLR_DB, "dBc", "min"))
    print(f"{label}: {len(x)} samples")
    print(f"  {'figure':<22}{'measured':>10}{'target':>10}")
    met = True
    for name, value, target, unit, kind in figures:
        ok = value <= target if kind == "max" else value >= target
        met &= bool(ok)
        bound = "<=" if kind == "max" else ">="
        print(f"  {name:<22}{value:>9.2f} {unit:<3} {bound} {target:<6} {'met' if ok else 'missed'}")
    return figures, met


def self_check():
    """The measurement must see a clean composite as clean and a clipped one as clipped."""
    x = ideal_composite()
    figures, _ = report(x, "ideal composite (NumPy, no CFR)")
    values = {name: value for name, value, *_ in figures}
    good = values["PAPR at 0.01% CCDF"] > 9.0 and values["ACLR"] > 60.0
    good &= all(values[f"EVM carrier {c}"] < 0.5 for c in range(len(CARRIER_FREQUENCIES)))
    limit = np.sqrt(np.mean(np.abs(x) ** 2)) * 10 ** (6.0 / 20)
    clipped = np.where(np.abs(x) > limit, x * limit / np.maximum(np.abs(x), 1e-12), x)
    figures, _ = report(clipped, "hard clip at 6 dB (NumPy)")
    values = {name: value for name, value, *_ in figures}
    good &= values["EVM carrier 0"] > 2.0 and values["ACLR"] < 50.0
    print("measurement self-check", "passed" if good else "FAILED")
    return good


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["generate", "measure", "selfcheck"])
    parser.add_argument("folder", type=Path, nargs="?", default=Path("build/tb/cfr"))
    parser.add_argument("--strict", action="store_true", help="fail when a target is missed")
    parser.add_argument("--stage-db", type=float, default=STAGE_THRESHOLD_DB)
    parser.add_argument("--clip-db", type=float, default=CLIP_THRESHOLD_DB)
    parser.add_argument("--seed", type=int, default=1,
                        help="symbol seed of the generated carriers, 1 for the CFR figures")
    args = parser.parse_args()
    try:
        if args.mode == "generate":
            generate(args.folder, args.stage_db, args.clip_db, args.seed)
            return 0
        if args.mode == "selfcheck":
            return 0 if self_check() else 1
        _, met = report(load_dac(args.folder / "dac_path0.txt"), "DAC of path 0 with CFR")
        print("all targets met" if met else "targets missed")
        if args.strict:
            print("PASS" if met else "FAIL")
        return 0 if met or not args.strict else 1
    except (OSError, ValueError) as error:
        print(f"cfr metrics could not be computed: {error}")
        if args.strict:
            print("FAIL")
        return 2


if __name__ == "__main__":
    sys.exit(main())
