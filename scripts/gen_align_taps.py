#!/usr/bin/env python3
"""Write rtl/adapt/dr_align_taps.sv, the polyphase interpolator of dr_align."""
import pathlib
import sys

import numpy as np

# The dr_align model loads this file by path, so its own folder goes on the path
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from sv_table import write_case_module  # noqa: E402

OUT = pathlib.Path(__file__).resolve().parent.parent / "rtl/adapt/dr_align_taps.sv"
PHASES = 64
TAPS = 12
CENTER = TAPS // 2 - 1
ONE = 1 << 18
WORD_W = 20
BAND = 0.6
GRID = 400
DC_WEIGHT = 100.0
ERROR_LIMIT_DB = -60.0


# Least-squares fit of each phase to the ideal delay of f/64 sample over
# |w| <= BAND * pi, heavily weighted at DC. The rounded taps are trimmed so
# that every phase sums to exactly one.
def phase_taps(phase):
    omega = np.linspace(0.0, BAND * np.pi, GRID)
    offsets = np.arange(TAPS) - CENTER
    weight = np.ones(GRID)
    weight[0] = DC_WEIGHT
    response = np.exp(-1j * np.outer(omega, offsets)) * weight[:, None]
    target = np.exp(-1j * omega * phase / PHASES) * weight
    matrix = np.vstack([response.real, response.imag])
    vector = np.concatenate([target.real, target.imag])
    raw = np.linalg.lstsq(matrix, vector, rcond=None)[0]
    taps = [int(round(value * ONE)) for value in raw]
    taps[int(np.argmax(np.abs(raw)))] += ONE - sum(taps)
    assert sum(abs(tap) for tap in taps) < 2 * ONE
    return taps


# Worst in-band deviation of the rounded 16-bit stream taps from the ideal delay
def band_error_db(phase):
    taps = np.array([(tap + 8) >> 4 for tap in phase_taps(phase)]) / (ONE >> 4)
    omega = np.linspace(0.0, BAND * np.pi, GRID)
    response = np.exp(-1j * np.outer(omega, np.arange(TAPS) - CENTER)) @ taps
    error = np.max(np.abs(response - np.exp(-1j * omega * phase / PHASES)))
    return 20 * np.log10(max(error, 1e-12))


def main():
    worst = max(band_error_db(phase) for phase in range(PHASES))
    assert worst < ERROR_LIMIT_DB, f"in-band error {worst:.1f} dB"
    cases = []
    for phase in range(PHASES):
        words = ", ".join(f"{WORD_W}'h{tap & ((1 << WORD_W) - 1):05X}"
                          for tap in reversed(phase_taps(phase)))
        cases.append((f"6'd{phase}", f"{{{words}}}"))
    write_case_module(
        OUT,
        "gen_align_taps.py",
        "dr_align_taps",
        ["input  logic [5:0] phase", f"output logic [{TAPS - 1}:0][{WORD_W - 1}:0] taps"],
        "phase",
        "taps",
        cases,
        "'0",
    )


if __name__ == "__main__":
    main()
