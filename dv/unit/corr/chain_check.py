#!/usr/bin/env python3
"""dr_corr into dr_solve on a PA-like capture, against numpy.linalg.lstsq."""

import sys

import numpy as np

import corr_model
from engine_files import float_value, read_corr_cases, report, result_lines, run, write_corr_cases

NMSE_MARGIN_DB = 0.5
RHO = float(np.array(0x358637BD, dtype=np.uint32).view(np.float32))


def power_amplifier(signal):
    """Mild compression with a short memory, then a fixed gain and phase."""
    magnitude = np.abs(signal)
    shaped = signal * (1 - 0.25 * magnitude**2) * np.exp(1j * 0.4 * magnitude**2)
    memory = shaped + 0.08 * np.roll(shaped, 1) - 0.03 * np.roll(np.abs(shaped) ** 2 * shaped, 2)
    return 0.95 * np.exp(-1j * 0.2) * memory


def generate(path, seed):
    rng = np.random.default_rng(seed)
    plan = [
        (0b00001111, [8, 8, 8, 8, 0, 0, 0, 0], 8192, 0.22),
        (0b00000011, [5, 3, 0, 0, 0, 0, 0, 0], 2048, 0.3),
    ]
    cases = []
    for case_id, (enable, order, count, rms) in enumerate(plan):
        sample_delay = [0, 1, 2, 3, 0, 0, 0, 0]
        bin_delay = [0, 0, 1, 2, 0, 0, 0, 0]
        signal = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * rms / np.sqrt(2)
        signal = np.clip(signal.real, -0.99, 0.99) + 1j * np.clip(signal.imag, -0.99, 0.99)
        output = power_amplifier(signal) + 1e-4 * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        reference = np.stack([signal.real, signal.imag], axis=1)
        observation = np.stack([output.real, output.imag], axis=1)
        cases.append({
            "id": case_id,
            "enable": enable,
            "gaps": 0,
            "order": order,
            "sample_delay": sample_delay,
            "bin_delay": bin_delay,
            "reset_after": 0,
            "reference": np.clip(np.round(reference * 32768), -32768, 32767).astype(np.int64),
            "observation": np.clip(np.round(observation * 32768), -32768, 32767).astype(np.int64),
        })
    write_corr_cases(path, cases)


def float_basis(case):
    """Basis in float64 with the exact bin centres, no rounding."""
    reference = case["reference"][:, 0] + 1j * case["reference"][:, 1]
    centre = (corr_model.bins(case["reference"]) + 0.5) / 128
    columns = []
    for branch, power in corr_model.slots(case):
        sample_delay = case["sample_delay"][branch]
        bin_delay = case["bin_delay"][branch]
        count = len(reference)
        n = np.arange(corr_model.HISTORY - 1, count)
        columns.append(reference[n - sample_delay] / 32768 * centre[n - bin_delay] ** power)
    return np.array(columns).T


def nmse_db(error, basis, coefficients, reference):
    residual = error - basis @ coefficients
    return 10 * np.log10(np.sum(np.abs(residual) ** 2) / np.sum(np.abs(reference) ** 2))


def check(case_path, result_path):
    cases = read_corr_cases(case_path)
    results = {}
    beats = []
    for parts in result_lines(result_path):
        if parts[0] == "x":
            index, failed, overflow = (int(value) for value in parts[1:4])
            value = float_value(int(parts[4], 16)) + 1j * float_value(int(parts[5], 16))
            beats.append((index, failed, overflow, value))
        elif parts[0] == "result":
            case_id, size, corr_cycles, solve_cycles = (int(value) for value in parts[1:])
            results[case_id] = {"size": size, "beats": beats, "cycles": corr_cycles + solve_cycles}
            beats = []
        else:
            raise ValueError(f"unexpected result line {' '.join(parts)}")

    failures = []
    print(f"{'case':>4} {'K':>3} {'cycles':>7} {'lstsq dB':>9} {'design dB':>9} {'loss dB':>8}")
    for case_id, case in sorted(cases.items()):
        if case_id not in results:
            failures.append(f"case {case_id}: no result")
            continue
        result = results[case_id]
        basis = float_basis(case)
        size = basis.shape[1]
        start = corr_model.HISTORY - 1
        reference = (case["reference"][start:, 0] + 1j * case["reference"][start:, 1]) / 32768
        observed = (case["observation"][start:, 0] + 1j * case["observation"][start:, 1]) / 32768
        error = reference - observed
        beats = result["beats"]
        if len(beats) != size or any(beat[1] or beat[2] for beat in beats):
            failures.append(f"case {case_id}: {len(beats)} beats for K = {size}, or a failure flag")
            continue
        design = np.array([beat[3] for beat in sorted(beats)])
        best = np.linalg.lstsq(basis, error, rcond=None)[0]
        best_db = nmse_db(error, basis, best, reference)
        design_db = nmse_db(error, basis, design, reference)
        loss = design_db - best_db
        if loss > NMSE_MARGIN_DB:
            failures.append(f"case {case_id}: NMSE {design_db:.2f} dB, lstsq {best_db:.2f} dB")
        print(f"{case_id:>4} {size:>3} {result['cycles']:>7} {best_db:>9.2f} {design_db:>9.2f} {loss:>8.3f}")
    return report(failures)


if __name__ == "__main__":
    sys.exit(run(generate, check))
