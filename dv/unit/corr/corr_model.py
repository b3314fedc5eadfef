#!/usr/bin/env python3
"""Bit-exact reference of dr_corr: case generation and checking."""

import sys

import numpy as np

from engine_files import BRANCHES, read_corr_cases, report, result_lines, run, write_corr_cases

HISTORY = 16
MANTISSA_TOP = 29
PRODUCT_EXP = -30
CYCLE_BUDGET = 290_000
BUDGET_SAMPLES = 8192
BUDGET_SIZE = 32


def bins(reference):
    power = reference[:, 0].astype(np.int64) ** 2 + reference[:, 1].astype(np.int64) ** 2
    edges = (np.arange(128, dtype=np.int64) ** 2) << 16
    return np.searchsorted(edges, power, side="right") - 1


def powers(bin_values, count):
    table = np.zeros((len(bin_values), count), dtype=np.int64)
    table[:, 0] = 1 << 15
    centre = 2 * bin_values + 1
    for power in range(1, count):
        table[:, power] = (table[:, power - 1] * centre + 128) >> 8
    return table


def slots(case):
    mapping = []
    for branch in range(BRANCHES):
        if case["enable"] >> branch & 1:
            mapping += [(branch, power) for power in range(case["order"][branch])]
    return mapping[:32]


def basis(case):
    reference = case["reference"]
    count = len(reference)
    table = powers(bins(reference), 15)
    mapping = slots(case)
    values = np.zeros((len(mapping), count, 2), dtype=np.int64)
    for slot, (branch, power) in enumerate(mapping):
        sample_delay = case["sample_delay"][branch]
        bin_delay = case["bin_delay"][branch]
        for n in range(HISTORY - 1, count):
            scale = table[n - bin_delay, power]
            values[slot, n] = (reference[n - sample_delay].astype(np.int64) * scale + (1 << 14)) >> 15
    return values[:, HISTORY - 1 :, :]


def conj_product_sum(left, right):
    real = np.sum(left[:, 0] * right[:, 0] + left[:, 1] * right[:, 1])
    imag = np.sum(left[:, 0] * right[:, 1] - left[:, 1] * right[:, 0])
    return int(real), int(imag)


def block(values):
    magnitude = 0
    for real, imag in values:
        magnitude |= abs(real) | abs(imag)
    shift = max(0, magnitude.bit_length() - 1 - MANTISSA_TOP) if magnitude else 0

    def scale(value):
        return (value + (1 << (shift - 1))) >> shift if shift else value

    return shift + PRODUCT_EXP, [(scale(real), scale(imag)) for real, imag in values]


def expected(case):
    phi = basis(case)
    size = phi.shape[0]
    reference = case["reference"][HISTORY - 1 :].astype(np.int64)
    error = reference - case["observation"][HISTORY - 1 :].astype(np.int64)
    order = [(row, row) for row in range(size)]
    order += [(row, col) for row in range(1, size) for col in range(row)]
    matrix = [conj_product_sum(phi[row], phi[col]) for row, col in order]
    vector = [conj_product_sum(phi[row], error) for row in range(size)]
    matrix_exp, matrix_values = block(matrix)
    vector_exp, vector_values = block(vector)
    beats = [("m", row, col, value) for (row, col), value in zip(order, matrix_values)]
    beats += [("v", row, 0, value) for row, value in enumerate(vector_values)]
    # Without a slot there is no pass, so nothing is summed
    return {
        "size": size,
        "matrix_exp": matrix_exp,
        "vector_exp": vector_exp,
        "error_energy": int(np.sum(error**2)) if size else 0,
        "reference_energy": int(np.sum(reference**2)) if size else 0,
        "beats": beats,
    }


def make_signal(count, rng, rms):
    tones = rng.standard_normal((count, 2)) * rms * 32768
    reference = np.clip(np.round(tones), -32768, 32767).astype(np.int64)
    gain = 0.9 * np.exp(1j * 0.3)
    complex_ref = reference[:, 0] + 1j * reference[:, 1]
    magnitude = np.abs(complex_ref) / 32768
    distorted = gain * complex_ref * (1 - 0.3 * magnitude**2) + 200 * (
        rng.standard_normal(count) + 1j * rng.standard_normal(count)
    )
    observation = np.stack([distorted.real, distorted.imag], axis=1)
    return reference, np.clip(np.round(observation), -32768, 32767).astype(np.int64)


def generate(path, seed):
    rng = np.random.default_rng(seed)
    plan = [
        # enable, orders, samples, rms, gaps, cycles to a reset (0 for none)
        (0b00001111, [8, 8, 8, 8, 0, 0, 0, 0], 8192, 0.25, 0, 0),
        (0b00000001, [1, 0, 0, 0, 0, 0, 0, 0], 64, 0.3, 1, 190),
        (0b10100101, [3, 0, 2, 0, 0, 4, 0, 1], 300, 0.2, 1, 700),
        (0b11111111, [4, 4, 4, 4, 4, 4, 4, 4], 40, 0.35, 1, 0),
        (0b01000010, [0, 15, 0, 0, 0, 0, 2, 0], 16, 0.45, 0, 0),
        (0b00000011, [9, 8, 0, 0, 0, 0, 0, 0], 1000, 0.1, 1, 0),
        (0b00010000, [5, 5, 5, 5, 0, 5, 5, 5], 32, 0.2, 0, 0),
    ]
    cases = []
    for case_id, (enable, order, count, rms, gaps, reset_after) in enumerate(plan):
        sample_delay = [int(value) for value in rng.integers(0, 16, BRANCHES)]
        bin_delay = [int(value) for value in rng.integers(0, 16, BRANCHES)]
        sample_delay[0] = bin_delay[0] = 0
        reference, observation = make_signal(count, rng, rms)
        cases.append({
            "id": case_id,
            "enable": enable,
            "gaps": gaps,
            "order": order,
            "sample_delay": sample_delay,
            "bin_delay": bin_delay,
            "reset_after": reset_after,
            "reference": reference,
            "observation": observation,
        })
    write_corr_cases(path, cases)


def check(case_path, result_path):
    cases = read_corr_cases(case_path)
    results = {}
    beats = []
    for parts in result_lines(result_path):
        if parts[0] == "abort":
            beats = []
        elif parts[0] in ("m", "v"):
            beats.append((parts[0], int(parts[1]), int(parts[2]), (int(parts[3]), int(parts[4]))))
        elif parts[0] == "result":
            values = [int(value) for value in parts[1:]]
            results[values[0]] = {
                "size": values[1],
                "matrix_exp": values[2],
                "vector_exp": values[3],
                "error_energy": values[4],
                "reference_energy": values[5],
                "cycles": values[6],
                "gaps": values[7],
                "beats": beats,
            }
            beats = []
        else:
            raise ValueError(f"unexpected result line {' '.join(parts)}")

    failures = []
    budget_checked = False
    print(f"{'case':>4} {'K':>3} {'N':>5} {'cycles':>7} outcome")
    for case_id, case in sorted(cases.items()):
        if case_id not in results:
            failures.append(f"case {case_id}: no result")
            continue
        want = expected(case)
        got = results[case_id]
        problems = [
            f"{key} {got[key]} != {want[key]}"
            for key in ("size", "matrix_exp", "vector_exp", "error_energy", "reference_energy")
            if got[key] != want[key]
        ]
        if len(got["beats"]) != len(want["beats"]):
            problems.append(f"{len(got['beats'])} beats, expected {len(want['beats'])}")
        else:
            wrong = [index for index, (a, b) in enumerate(zip(got["beats"], want["beats"])) if a != b]
            if wrong:
                problems.append(f"{len(wrong)} beats differ, first {got['beats'][wrong[0]]} != {want['beats'][wrong[0]]}")
        if case["count"] == BUDGET_SAMPLES and want["size"] == BUDGET_SIZE and not got["gaps"]:
            budget_checked = True
            if got["cycles"] > CYCLE_BUDGET:
                problems.append(f"{got['cycles']} cycles, budget {CYCLE_BUDGET}")
        failures += [f"case {case_id}: {problem}" for problem in problems]
        outcome = "ok" if not problems else "mismatch"
        print(f"{case_id:>4} {want['size']:>3} {case['count']:>5} {got['cycles']:>7} {outcome}")
    if not budget_checked:
        failures.append("no full-size case without gaps, cycle budget unchecked")
    return report(failures)


if __name__ == "__main__":
    sys.exit(run(generate, check))
