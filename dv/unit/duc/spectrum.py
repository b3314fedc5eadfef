#!/usr/bin/env python3
"""Image and spur levels of the DUC composite from a testbench dump."""

import sys

import numpy as np

FS = 737.28
# Tone frequencies in MHz: baseband tone plus NCO offset, as set in tb_duc.sv
TONES = [7.3 - 200.0, -11.1 - 60.0, 3.7 + 90.0, -2.9 + 250.0]
AMPLITUDE = 7000.0
GUARD_BINS = 12
SPUR_LIMIT_DBC = -65.0
LEVEL_TOLERANCE_DB = 0.2


def main():
    if len(sys.argv) != 2:
        print("usage: spectrum.py samples.txt")
        print("FAIL")
        return 1
    try:
        raw = np.loadtxt(sys.argv[1])
    except (OSError, ValueError) as error:
        print(f"cannot read {sys.argv[1]}: {error}")
        print("FAIL")
        return 1
    if raw.ndim != 2 or raw.shape[0] < 8192:
        print("too few samples in the dump")
        print("FAIL")
        return 1

    samples = raw[:, 0] + 1j * raw[:, 1]
    count = len(samples)
    window = np.blackman(count)
    spectrum = np.fft.fftshift(np.fft.fft(samples * window))
    freqs = np.fft.fftshift(np.fft.fftfreq(count, 1.0 / FS))
    # Scale so a full tone of amplitude A reads A
    magnitude = np.abs(spectrum) / np.sum(window)

    failed = False
    excluded = np.zeros(count, dtype=bool)
    levels = []
    for tone in TONES:
        centre = int(np.argmin(np.abs(freqs - tone)))
        low = max(centre - GUARD_BINS, 0)
        high = min(centre + GUARD_BINS + 1, count)
        excluded[low:high] = True
        # Power sum over the main lobe gives the tone level independent of bin offset
        power = np.sum(np.abs(spectrum[low:high]) ** 2) / np.sum(window ** 2) / count
        level_db = 10 * np.log10(power) - 20 * np.log10(AMPLITUDE)
        levels.append(level_db)
        print(f"tone {tone:8.2f} MHz: level {level_db:+.3f} dB against the source amplitude")
        if abs(level_db) > LEVEL_TOLERANCE_DB:
            failed = True

    reference = 20 * np.log10(AMPLITUDE)
    spur_db = 20 * np.log10(np.max(magnitude[~excluded]) + 1e-12) - reference
    spur_freq = freqs[~excluded][np.argmax(magnitude[~excluded])]
    print(f"worst image or spur: {spur_db:.1f} dBc at {spur_freq:.2f} MHz "
          f"(limit {SPUR_LIMIT_DBC:.0f} dBc)")
    if spur_db > SPUR_LIMIT_DBC:
        failed = True

    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
