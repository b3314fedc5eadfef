#!/usr/bin/env python3
"""Recomputes the testbench amplifier and receiver models in NumPy and compares."""

import sys
from pathlib import Path

import numpy as np
from scipy import signal


def read_setup(path):
    setup = {}
    for line in path.read_text().splitlines():
        name, *values = line.split()
        setup[name] = [float(v) for v in values]
    return setup


def taps(setup, prefix):
    names = sorted((n for n in setup if n.startswith(prefix)), key=lambda n: int(n[len(prefix):]))
    return np.array([setup[n][0] + 1j * setup[n][1] for n in names])


def amplifier(x, setup):
    u = signal.lfilter(taps(setup, "input_tap"), 1, x)
    r = np.abs(u)
    am_alpha, am_beta = setup["am_am"]
    pm_alpha, pm_beta = setup["am_pm"]
    v = am_alpha * r / (1 + am_beta * r**2) * np.exp(1j * (np.angle(u) + pm_alpha * r**2 / (1 + pm_beta * r**2)))
    return signal.lfilter(taps(setup, "output_tap"), 1, v)


def receiver(y, setup):
    delay, fraction, gain, phase, level = setup["receiver"]
    delay = int(delay)
    target = 1 + fraction
    lagrange = [np.prod([(target - m) / (k - m) for m in range(4) if m != k]) for k in range(4)]
    response = np.zeros(delay + 4)
    response[delay:] = lagrange
    z = signal.lfilter(response, 1, y) * gain * np.exp(1j * phase)
    over = (z.real >= level) | (z.real < -level) | (z.imag >= level) | (z.imag < -level)

    def code(values):
        rounded = np.sign(values) * np.floor(np.abs(values) * 32768 + 0.5)
        return np.clip(rounded, -32768, 32767).astype(np.int64)

    return code(z.real), code(z.imag), over


def main():
    folder = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    try:
        setup = read_setup(folder / "models_setup.txt")
        data = np.loadtxt(folder / "models.txt", ndmin=2)
    except (OSError, ValueError, KeyError) as error:
        print(f"model check could not run: {error}")
        print("FAIL")
        return 1
    x = data[:, 0] + 1j * data[:, 1]
    y_seen = data[:, 2] + 1j * data[:, 3]
    y = amplifier(x, setup)
    i, q, over = receiver(y_seen, setup)

    amplifier_error = np.max(np.abs(y - y_seen))
    code_errors = int(np.sum(i != data[:, 4]) + np.sum(q != data[:, 5]))
    over_errors = int(np.sum(over != data[:, 6].astype(bool)))
    gain = np.abs(y[16:]) / np.abs(x[16:])
    print(f"{len(x)} samples, AM/AM gain from {gain[0]:.4f} to {gain[-1]:.4f}")
    print(f"amplifier largest difference {amplifier_error:.3g}")
    print(f"receiver code mismatches {code_errors}, overrange mismatches {over_errors}")
    good = amplifier_error < 1e-9 and code_errors == 0 and over_errors == 0 and len(x) > 1000
    print("PASS" if good else "FAIL")
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
