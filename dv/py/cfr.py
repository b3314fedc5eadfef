#!/usr/bin/env python3
"""Four-carrier OFDM stimulus and CFR measurement (PAPR, EVM, ACLR)."""

import argparse
import sys
from pathlib import Path
from typing import NamedTuple

import numpy as np
from scipy import signal

COMPOSITE_RATE = 737.28e6
CARRIER_RATE = 30.72e6
INTERPOLATION = 24
CARRIER_FREQUENCIES = (-30e6, -10e6, 10e6, 30e6)
CHANNEL_BANDWIDTH = 20e6


class Numerology(NamedTuple):
    """One 20 MHz NR carrier at 30.72 MS/s. Both give 13,152 samples per loop."""
    spacing_khz: int
    fft_size: int
    subcarriers: int
    cyclic_prefix: int
    symbols: int

    @property
    def occupied_bandwidth(self):
        return self.subcarriers * CARRIER_RATE / self.fft_size


NUMEROLOGIES = {
    15: Numerology(15, 2048, 1272, 144, 6),
    30: Numerology(30, 1024, 612, 72, 12),
}
DEFAULT_NUMEROLOGY = NUMEROLOGIES[30]
MEASURE_BANDWIDTH = DEFAULT_NUMEROLOGY.occupied_bandwidth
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


def active_bins(numerology):
    half = numerology.subcarriers // 2
    return np.concatenate([np.arange(numerology.fft_size - half, numerology.fft_size),
                           np.arange(1, half + 1)])


def carrier_seed(carrier, symbol_seed=1):
    """Generator seed of one carrier's symbols. Symbol seed 1 gives the
    seeds 1 to 4, and every further symbol seed takes the next four, so no
    two seeds share a carrier."""
    if symbol_seed < 1:
        raise ValueError(f"symbol seed {symbol_seed} is below 1")
    return (symbol_seed - 1) * len(CARRIER_FREQUENCIES) + carrier + 1


def carrier_symbols(carrier, symbol_seed, numerology):
    # The 30 kHz draws keep their plain integer seeds, which the engine tests use too
    seed = carrier_seed(carrier, symbol_seed)
    if numerology.spacing_khz != 30:
        seed = [numerology.spacing_khz, seed]
    rng = np.random.default_rng(seed)
    count = numerology.symbols * numerology.subcarriers
    return qam64(rng, count).reshape(numerology.symbols, numerology.subcarriers)


def modulate(symbols, numerology):
    """OFDM with a cyclic prefix, band-limited as one looping sequence.

    Without the band limit the symbol edges spread into the neighbouring
    carriers and set an EVM and ACLR floor of their own. The filter is applied
    over the whole loop in the frequency domain, so the sequence stays
    periodic and the source can replay it without a seam.
    """
    fft_size, prefix = numerology.fft_size, numerology.cyclic_prefix
    bins = active_bins(numerology)
    blocks = []
    for row in symbols:
        spectrum = np.zeros(fft_size, complex)
        spectrum[bins] = row
        body = np.fft.ifft(spectrum) * fft_size / np.sqrt(numerology.subcarriers)
        blocks.append(np.concatenate([body[-prefix:], body]))
    sequence = np.concatenate(blocks)
    frequency = np.abs(np.fft.fftfreq(len(sequence), 1 / CARRIER_RATE))
    edge, stop = numerology.occupied_bandwidth / 2 + 100e3, CHANNEL_BANDWIDTH / 2
    mask = np.clip((stop - frequency) / (stop - edge), 0, 1)
    mask = 0.5 - 0.5 * np.cos(np.pi * mask)
    return np.fft.ifft(np.fft.fft(sequence) * mask)


def demodulate(sequence, numerology):
    fft_size, prefix = numerology.fft_size, numerology.cyclic_prefix
    blocks = sequence.reshape(numerology.symbols, fft_size + prefix)[:, prefix:]
    spectrum = np.fft.fft(blocks, axis=1)[:, active_bins(numerology)]
    return spectrum * np.sqrt(numerology.subcarriers) / fft_size


def quantize(values, rms):
    scaled = values * (rms * FULL_SCALE)
    i = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return i, q


def carrier_samples(carrier, symbol_seed, numerology):
    """Complex carrier codes as written to the carrier file, in full-scale units."""
    symbols = carrier_symbols(carrier, symbol_seed, numerology)
    i, q = quantize(modulate(symbols, numerology), CARRIER_RMS)
    return (i + 1j * q) / FULL_SCALE


def nco_step(frequency):
    return int(round(frequency / COMPOSITE_RATE * 2**32)) % 2**32


def period_cycles(numerology):
    length = numerology.symbols * (numerology.fft_size + numerology.cyclic_prefix)
    return length * INTERPOLATION // 2


def composite_rms_code():
    return CARRIER_RMS * FULL_SCALE * np.sqrt(len(CARRIER_FREQUENCIES))


def generate(folder, stage_db, clip_db, symbol_seed=1, numerology=DEFAULT_NUMEROLOGY):
    folder.mkdir(parents=True, exist_ok=True)
    for carrier in range(len(CARRIER_FREQUENCIES)):
        samples = carrier_samples(carrier, symbol_seed, numerology) * FULL_SCALE
        i = np.round(samples.real).astype(np.int64)
        q = np.round(samples.imag).astype(np.int64)
        words = ((q & 0xFFFF) << 16) | (i & 0xFFFF)
        np.savetxt(folder / f"carrier{carrier}.hex", words, fmt="%08x")

    # Settings read by the testbench and by measure, one "name value" per line
    rms = composite_rms_code()
    threshold = int(round(rms * 10 ** (stage_db / 20)))
    clip = int(round(rms * 10 ** (clip_db / 20)))
    lines = [f"carriers {len(CARRIER_FREQUENCIES)}", "rate 2", "gain 16384"]
    lines += [f"nco{c} {nco_step(f)}" for c, f in enumerate(CARRIER_FREQUENCIES)]
    lines += [f"threshold {threshold}", "half_window 16", f"clip {clip}"]
    lines += [f"cycles {period_cycles(numerology) + 6000}"]
    lines += [f"numerology {numerology.spacing_khz}", f"seed {symbol_seed}"]
    (folder / "setup.txt").write_text("\n".join(lines) + "\n")
    print(f"wrote {len(CARRIER_FREQUENCIES)} carriers of {numerology.symbols} symbols "
          f"({numerology.spacing_khz} kHz, symbol seed {symbol_seed}) to {folder}")


def read_setup(folder):
    setup = {}
    for line in (folder / "setup.txt").read_text().split("\n"):
        if line.strip():
            name, value = line.split()
            setup[name] = int(value)
    for name in ("numerology", "seed", "threshold", "clip"):
        if name not in setup:
            raise ValueError(f"{folder}/setup.txt has no {name}")
    if setup["numerology"] not in NUMEROLOGIES:
        raise ValueError(f"{folder}/setup.txt names an unknown numerology")
    return setup


def load_dac(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if table.shape[0] < 1000 or table.shape[1] != 5:
        raise ValueError(f"{path}: expected lines of cycle and four sample codes")
    if np.any(np.diff(table[:, 0]) != 1):
        raise ValueError(f"{path}: cycles are not consecutive")
    lanes = table[:, 1::2] + 1j * table[:, 2::2]
    return lanes.reshape(-1) / FULL_SCALE


def papr_db(x):
    power = np.abs(x) ** 2
    return 10 * np.log10(np.quantile(power, 1 - CCDF_PROBABILITY) / power.mean())


def band_power(frequencies, density, center, width):
    inside = np.abs(frequencies - center) <= width / 2
    return density[inside].sum()


def aclr_db(x, numerology=DEFAULT_NUMEROLOGY):
    width = numerology.occupied_bandwidth
    frequencies, density = signal.welch(x, COMPOSITE_RATE, window="blackmanharris", nperseg=16384,
                                        return_onesided=False, scaling="density")
    first, last = CARRIER_FREQUENCIES[0], CARRIER_FREQUENCIES[-1]
    lower = band_power(frequencies, density, first, width)
    upper = band_power(frequencies, density, last, width)
    lower_adjacent = band_power(frequencies, density, first - CHANNEL_BANDWIDTH, width)
    upper_adjacent = band_power(frequencies, density, last + CHANNEL_BANDWIDTH, width)
    return min(10 * np.log10(lower / lower_adjacent), 10 * np.log10(upper / upper_adjacent))


def channel_filter():
    # The guard between carriers is only 0.92 MHz wide, hence the long filter
    return signal.firwin(4001, CHANNEL_BANDWIDTH / 2, fs=COMPOSITE_RATE, window=("kaiser", 8.0))


def evm_percent(x, carrier, symbol_seed, numerology):
    """Demodulates one carrier and returns its rms EVM against the transmitted symbols.

    The carrier is mixed down, filtered and decimated. Its sample phase and
    start come from the circular correlation with the carrier file, because
    the stimulus loops and one period of it is a cyclic shift of that file.
    After the prefix is removed and each symbol transformed, one complex gain
    per carrier, the least-squares one, scales the data subcarriers onto the
    transmitted symbols.
    """
    reference = carrier_samples(carrier, symbol_seed, numerology)
    symbols = carrier_symbols(carrier, symbol_seed, numerology)
    n = np.arange(len(x))
    mixed = x * np.exp(-2j * np.pi * CARRIER_FREQUENCIES[carrier] / COMPOSITE_RATE * n)
    taps = channel_filter()
    delay = (len(taps) - 1) // 2
    filtered = signal.fftconvolve(mixed, taps, mode="full")[delay:delay + len(mixed)]

    # Skip the filter's start-up, then take the sample phase and shift with
    # the strongest correlation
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
    received = demodulate(np.roll(segment, -shift), numerology)

    gain = np.vdot(received, symbols) / np.vdot(received, received)
    error = gain * received - symbols
    return 100 * np.sqrt((np.abs(error) ** 2).sum() / (np.abs(symbols) ** 2).sum())


def ideal_composite(symbol_seed=1, numerology=DEFAULT_NUMEROLOGY):
    total = 0
    taps = channel_filter() * INTERPOLATION
    for carrier, frequency in enumerate(CARRIER_FREQUENCIES):
        baseband = carrier_samples(carrier, symbol_seed, numerology)
        upsampled = signal.resample_poly(np.tile(baseband, 2), INTERPOLATION, 1, window=taps)
        n = np.arange(len(upsampled))
        total = total + upsampled * np.exp(2j * np.pi * frequency / COMPOSITE_RATE * n)
    return total


def figures(x, symbol_seed, numerology):
    values = {"papr": papr_db(x), "aclr": aclr_db(x, numerology)}
    values["evm"] = [evm_percent(x, c, symbol_seed, numerology)
                     for c in range(len(CARRIER_FREQUENCIES))]
    return values


def targets_met(values):
    return (values["papr"] <= TARGET_PAPR_DB and max(values["evm"]) <= TARGET_EVM_PERCENT
            and values["aclr"] >= TARGET_ACLR_DB)


def print_row(label, values, verdict=True):
    evm = " ".join(f"{e:5.2f}" for e in values["evm"])
    line = f"  {label:<24}{values['papr']:6.2f} dB  {evm} %  {values['aclr']:6.2f} dBc"
    if verdict:
        line += "  met" if targets_met(values) else "  missed"
    print(line)


def print_header():
    print(f"  {'draw':<24}{'PAPR':>9}  {'EVM per carrier':>25}  {'ACLR':>10}")


def self_check():
    """The measurement must see a clean composite as clean and a clipped one as clipped.

    The clean EVM is the band limit of the stimulus itself, about 0.4 % at
    15 kHz and 0.8 % at 30 kHz, where the symbols are half as long.
    """
    good = True
    print("measurement self-check on NumPy composites, symbol seed 1")
    print_header()
    for numerology in NUMEROLOGIES.values():
        x = ideal_composite(1, numerology)
        clean = figures(x, 1, numerology)
        print_row(f"{numerology.spacing_khz} kHz, no CFR", clean, False)
        good &= clean["papr"] > 9.0 and clean["aclr"] > 60.0 and max(clean["evm"]) < 1.0
        limit = np.sqrt(np.mean(np.abs(x) ** 2)) * 10 ** (6.0 / 20)
        clipped_x = np.where(np.abs(x) > limit, x * limit / np.maximum(np.abs(x), 1e-12), x)
        clipped = figures(clipped_x, 1, numerology)
        print_row(f"{numerology.spacing_khz} kHz, clip at 6 dB", clipped, False)
        good &= min(clipped["evm"]) > 2.0 and clipped["aclr"] < 50.0
    print("measurement self-check", "passed" if good else "FAILED")
    return good


def measure(folders, strict):
    print(f"targets: PAPR <= {TARGET_PAPR_DB} dB, EVM <= {TARGET_EVM_PERCENT} %, "
          f"ACLR >= {TARGET_ACLR_DB} dBc")
    print_header()
    results = []
    for folder in folders:
        setup = read_setup(folder)
        numerology = NUMEROLOGIES[setup["numerology"]]
        values = figures(load_dac(folder / "dac.txt"), setup["seed"], numerology)
        print_row(f"{numerology.spacing_khz} kHz, seed {setup['seed']}", values)
        results.append(values)
    papr = [v["papr"] for v in results]
    evm = [max(v["evm"]) for v in results]
    aclr = [v["aclr"] for v in results]
    print(f"over {len(results)} draws: PAPR {min(papr):.2f} to {max(papr):.2f} dB, "
          f"worst EVM {min(evm):.2f} to {max(evm):.2f} %, "
          f"ACLR {min(aclr):.2f} to {max(aclr):.2f} dBc")
    missed = sum(not targets_met(v) for v in results)
    print("all targets met on every draw" if missed == 0 else
          f"targets missed on {missed} of {len(results)} draws")
    if strict:
        print("PASS" if missed == 0 else "FAIL")
    return missed == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["generate", "measure", "selfcheck"])
    parser.add_argument("folders", type=Path, nargs="*", default=[Path("build/tb/cfr")])
    parser.add_argument("--strict", action="store_true", help="fail when a target is missed")
    parser.add_argument("--stage-db", type=float, default=STAGE_THRESHOLD_DB)
    parser.add_argument("--clip-db", type=float, default=CLIP_THRESHOLD_DB)
    parser.add_argument("--seed", type=int, default=1, help="symbol seed of the generated carriers")
    parser.add_argument("--numerology", type=int, choices=sorted(NUMEROLOGIES), default=30,
                        help="subcarrier spacing in kHz")
    args = parser.parse_args()
    try:
        if args.mode == "generate":
            if len(args.folders) != 1:
                raise ValueError("generate writes one folder")
            generate(args.folders[0], args.stage_db, args.clip_db, args.seed,
                     NUMEROLOGIES[args.numerology])
            return 0
        if args.mode == "selfcheck":
            return 0 if self_check() else 1
        met = measure(args.folders, args.strict)
        return 0 if met or not args.strict else 1
    except (OSError, ValueError) as error:
        print(f"cfr metrics could not be computed: {error}")
        if args.strict:
            print("FAIL")
        return 2


if __name__ == "__main__":
    sys.exit(main())
