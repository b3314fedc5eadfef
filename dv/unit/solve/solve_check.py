#!/usr/bin/env python3
"""Check dr_solve results against NumPy solves of the same regularized systems."""

import argparse
import pathlib
import sys
from fractions import Fraction

import numpy as np

from engine_files import float_value, report, result_lines
from fp_model import EXP_MAX, SATURATED, encode

UNIT_ROUNDOFF = 2.0**-24
CYCLE_BUDGET = 60_000
BUDGET_SIZE = 32


def decode_f32(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def read_cases(path):
    cases = {}
    tokens = path.read_text().split("\n")
    index = 0
    while index < len(tokens):
        fields = tokens[index].split()
        index += 1
        if not fields or fields[0] == "end":
            continue
        if fields[0] != "case":
            raise ValueError(f"unexpected line {fields}")
        (case_id, size, g_exp, b_exp) = (int(value) for value in fields[1:5])
        rho = decode_f32(int(fields[5], 16))
        floor = decode_f32(int(fields[6], 16))
        expect_fail, fail_index = int(fields[7]), int(fields[8])
        entries = int(fields[11])
        matrix = np.zeros((size, size), dtype=complex)
        vector = np.zeros(size, dtype=complex)
        for line in tokens[index : index + entries]:
            parts = line.split()
            if parts[0] == "m":
                row, col, real, imag = (int(value) for value in parts[1:])
                if row >= col:
                    matrix[row, col] = real + 1j * imag if row != col else real
            else:
                row, real, imag = (int(value) for value in parts[1:])
                vector[row] = real + 1j * imag
        index += entries
        matrix = np.tril(matrix, -1) + np.tril(matrix, -1).conj().T + np.diag(np.diag(matrix))
        cases[case_id] = {
            "size": size,
            "matrix": matrix * 2.0**g_exp,
            "vector": vector * 2.0**b_exp,
            "rho": rho,
            "floor": floor,
            "expect_fail": expect_fail,
            "fail_index": fail_index,
        }
    return cases


def read_results(path):
    results = {}
    beats = []
    for parts in result_lines(path):
        if parts[0] == "x":
            index, last, failed, overflow = (int(value) for value in parts[1:5])
            bits = (int(parts[5], 16), int(parts[6], 16))
            value = float_value(bits[0]) + 1j * float_value(bits[1])
            beats.append((index, last, failed, overflow, value, bits))
        elif parts[0] == "result":
            case_id, cycles, count, backpressure = (int(value) for value in parts[1:5])
            results[case_id] = {"cycles": cycles, "beats": beats, "backpressure": backpressure}
            beats = []
        else:
            raise ValueError(f"unexpected result line {' '.join(parts)}")
    return results


def top_of_range(exact, slack):
    """Encoding of a part that the error bound leaves certain at the top of the range.

    Returns the expected bits if every value within slack of the exact part
    either saturates or has E = 255, otherwise None.
    """
    low = abs(exact) - slack
    if low <= 0:
        return None
    sign = 1 if exact < 0 else 0
    low_bits, low_saturated = encode(Fraction(low))
    high_bits, high_saturated = encode(Fraction(abs(exact) + slack))
    if low_saturated:
        return (sign << 31) | SATURATED
    if not high_saturated and (low_bits >> 23) == EXP_MAX and (high_bits >> 23) == EXP_MAX:
        return (sign << 31) | (EXP_MAX << 23)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases")
    parser.add_argument("results")
    args = parser.parse_args()

    failures = []
    try:
        cases = read_cases(pathlib.Path(args.cases))
        results = read_results(pathlib.Path(args.results))
    except (OSError, ValueError, IndexError) as error:
        print(f"cannot read the case or result file: {error}")
        print("FAIL")
        return 1

    print(f"{'case':>4} {'K':>3} {'cycles':>7} {'kappa':>9} {'error':>9} {'bound':>9} outcome")
    budget_checked = False
    top_checked = 0
    saturation_checked = 0
    for case_id, case in sorted(cases.items()):
        size = case["size"]
        if case_id not in results:
            failures.append(f"case {case_id}: no result")
            continue
        result = results[case_id]
        beats = result["beats"]
        mean = np.trace(case["matrix"]).real / size
        regularized = case["matrix"] + case["rho"] * mean * np.eye(size)

        if case["expect_fail"]:
            if len(beats) != 1 or not beats[0][2] or not beats[0][1]:
                failures.append(f"case {case_id}: expected one failed beat, got {len(beats)} beats")
            elif beats[0][0] != case["fail_index"]:
                failures.append(f"case {case_id}: failed at {beats[0][0]}, expected {case['fail_index']}")
            print(f"{case_id:>4} {size:>3} {result['cycles']:>7} {'':>9} {'':>9} {'':>9} pivot fail")
            continue

        if len(beats) != size or any(beat[2] for beat in beats):
            failures.append(f"case {case_id}: expected {size} solution beats, got {len(beats)}")
            continue
        if [beat[0] for beat in beats] != list(range(size)) or [beat[1] for beat in beats] != [0] * (size - 1) + [1]:
            failures.append(f"case {case_id}: beats out of order or last misplaced")
        solution = np.array([beat[4] for beat in beats])

        reference = np.linalg.solve(regularized, case["vector"])
        least_squares = np.linalg.lstsq(regularized, case["vector"], rcond=None)[0]
        kappa = np.linalg.cond(regularized)
        bound = 8 * (size + 2) * UNIT_ROUNDOFF * kappa
        error = np.linalg.norm(solution - reference) / np.linalg.norm(reference)
        error_lstsq = np.linalg.norm(solution - least_squares) / np.linalg.norm(least_squares)

        # Parts at the top of the exponent range
        slack = bound * np.linalg.norm(reference)
        saturating = []
        for index, exact in enumerate(reference):
            for part, value in enumerate((exact.real, exact.imag)):
                expected = top_of_range(value, slack)
                if expected is None:
                    continue
                got = beats[index][5][part]
                if expected & SATURATED == SATURATED:
                    saturating.append(index)
                    saturation_checked += 1
                    if got != expected:
                        failures.append(f"case {case_id}: beat {index} part {part} is {got:08x}, "
                                        f"expected saturation to {expected:08x}")
                else:
                    top_checked += 1
                    if (got >> 23) != (expected >> 23) or abs(float_value(got) - value) > slack:
                        failures.append(f"case {case_id}: beat {index} part {part} is {got:08x}, "
                                        f"expected E = {EXP_MAX} within {slack:.3e} of {value:.6e}")

        # A saturated solve is outside the error bound, so only the flag is checked
        if saturating:
            outcome = "saturated"
            flagged = [beats[index][3] for index in saturating] + [beats[-1][3]]
            if not all(flagged):
                outcome = "overflow not flagged"
                failures.append(f"case {case_id}: overflow not flagged on saturated beats {saturating} or the last beat")
            print(f"{case_id:>4} {size:>3} {result['cycles']:>7} {kappa:>9.2e} {'':>9} {'':>9} {outcome}")
            continue

        outcome = "ok"
        if any(beat[3] for beat in beats):
            outcome = "overflow flagged"
            failures.append(f"case {case_id}: overflow flagged")
        if not (error <= bound and error_lstsq <= bound):
            outcome = "error above bound"
            failures.append(f"case {case_id}: relative error {error:.3e} (lstsq {error_lstsq:.3e}) above {bound:.3e}")
        if size == BUDGET_SIZE and not result["backpressure"]:
            budget_checked = True
            if result["cycles"] > CYCLE_BUDGET:
                outcome = "over budget"
                failures.append(f"case {case_id}: {result['cycles']} cycles, budget {CYCLE_BUDGET}")
        print(f"{case_id:>4} {size:>3} {result['cycles']:>7} {kappa:>9.2e} {error:>9.2e} {bound:>9.2e} {outcome}")

    if not budget_checked:
        failures.append(f"no K = {BUDGET_SIZE} case without backpressure, cycle budget unchecked")
    print(f"top of the exponent range: {top_checked} parts at E = {EXP_MAX}, {saturation_checked} saturated")
    if not top_checked or not saturation_checked:
        failures.append(f"top of the exponent range unchecked ({top_checked} parts at E = {EXP_MAX}, "
                        f"{saturation_checked} saturated)")

    return report(failures)


if __name__ == "__main__":
    sys.exit(main())
