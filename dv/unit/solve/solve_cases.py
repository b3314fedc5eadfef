#!/usr/bin/env python3
"""Write random regularized least-squares problems for the dr_solve testbench."""

import argparse
import pathlib

import numpy as np

MANTISSA_LIMIT = 2**31 - 1
UNIT_ROUNDOFF = 2.0**-24
BFP_EXP_MIN = -128
BFP_EXP_MAX = 127

# Binade of the largest solution part: 2^128 is E = 255, 2^129 overflows
TOP_BINADE = {"top_exponent": 128, "overflow": 129}


def to_block_float(values, rng):
    """Quantize complex values to 32-bit mantissas with one shared exponent."""
    peak = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)), 1e-300)
    exponent = int(np.ceil(np.log2(peak))) - int(rng.integers(29, 31))
    exponent = max(-128, min(127, exponent))
    scale = 2.0**-exponent
    real = np.clip(np.round(values.real * scale), -MANTISSA_LIMIT, MANTISSA_LIMIT)
    imag = np.clip(np.round(values.imag * scale), -MANTISSA_LIMIT, MANTISSA_LIMIT)
    return real.astype(np.int64), imag.astype(np.int64), exponent


def float_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def pivots(matrix, threshold):
    """Cholesky pivots in float64 up to the first one at or below the threshold."""
    size = matrix.shape[0]
    lower = np.zeros_like(matrix)
    result = np.zeros(size)
    for column in range(size):
        pivot = matrix[column, column].real - np.sum(np.abs(lower[column, :column]) ** 2)
        result[column] = pivot
        if pivot <= threshold:
            return result[: column + 1]
        lower[column, column] = np.sqrt(pivot)
        for row in range(column + 1, size):
            lower[row, column] = (
                matrix[row, column] - np.sum(lower[row, :column] * np.conj(lower[column, :column]))
            ) / lower[column, column]
    return result


def pivot_error(matrix, column, mean):
    """Largest error of a computed pivot that the specification allows."""
    size = matrix.shape[0]
    if column == 0:
        growth = 1.0
    else:
        leading = matrix[:column, :column]
        row = matrix[column, :column]
        growth = 1.0 + np.linalg.norm(np.linalg.solve(leading, row.conj())) ** 2
    return 4 * size**2 * UNIT_ROUNDOFF * mean * growth


def place_solution(regularized, b_re, b_im, binade):
    """Block exponents that put the largest solution part in the given binade.

    The part must stay in that binade (or above 2^129 for overflow) over the
    whole error bound of the solve, otherwise the draw is rejected.
    """
    size = regularized.shape[0]
    solution = np.linalg.solve(regularized, (b_re + 1j * b_im).astype(complex))
    parts = np.abs(np.concatenate([solution.real, solution.imag]))
    peak = np.max(parts)
    shift = binade - int(np.floor(np.log2(peak)))
    slack = 8 * (size + 2) * UNIT_ROUNDOFF * np.linalg.cond(regularized) * np.linalg.norm(solution)
    low = (peak - slack) * 2.0**shift
    high = (peak + slack) * 2.0**shift
    placed = low >= 2.0**binade and (binade > 128 or high < 2.0 ** (binade + 1))
    g_exp = -(shift // 2)
    b_exp = g_exp + shift
    in_range = BFP_EXP_MIN <= g_exp <= BFP_EXP_MAX and BFP_EXP_MIN <= b_exp <= BFP_EXP_MAX
    return g_exp, b_exp, placed and in_range


def gram(size, rank, rng, spread):
    basis = rng.standard_normal((size, rank)) + 1j * rng.standard_normal((size, rank))
    basis *= np.exp(np.linspace(0.0, -spread, rank))
    return basis @ basis.conj().T


def make_case(kind, size, rng):
    rho = 1e-3
    floor = 1e-6
    if kind in ("well", *TOP_BINADE):
        matrix = gram(size, 2 * size, rng, 1.0)
    elif kind == "near_singular":
        matrix = gram(size, size, rng, 6.0)
        rho = 2e-3
    elif kind == "rank_deficient":
        # The last three rows are combinations of the others
        rows = rng.standard_normal((size, 2 * size)) + 1j * rng.standard_normal((size, 2 * size))
        mix = rng.standard_normal((3, size - 3)) + 1j * rng.standard_normal((3, size - 3))
        mix /= np.linalg.norm(mix, axis=1, keepdims=True)
        rows[size - 3 :] = mix @ rows[: size - 3]
        matrix = rows @ rows.conj().T
        rho, floor = 0.0, 1e-2
    elif kind == "indefinite":
        matrix = gram(size, 2 * size, rng, 0.5)
        matrix -= 1.5 * np.mean(np.diag(matrix).real) * np.eye(size)
        rho, floor = 0.0, 1e-6
    elif kind == "high_floor":
        matrix = gram(size, 2 * size, rng, 0.5)
        floor = 4.0
    else:
        raise ValueError(kind)
    matrix *= 10.0 ** rng.uniform(-6, 6)
    vector = (rng.standard_normal(size) + 1j * rng.standard_normal(size)) * 10.0 ** rng.uniform(-4, 4)
    return matrix, vector, rho, floor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    plan = [
        ("well", 4, 0, 0),
        ("well", 8, 1, 0),
        ("well", 32, 0, 0),
        ("near_singular", 8, 0, 0),
        ("near_singular", 32, 1, 0),
        ("rank_deficient", 8, 0, 0),
        ("rank_deficient", 32, 1, 0),
        ("indefinite", 4, 0, 0),
        ("high_floor", 8, 0, 0),
        ("well", 32, 1, 3000),
        ("well", 32, 0, 0),
        ("well", 5, 1, 0),
        ("near_singular", 4, 1, 0),
        ("well", 1, 0, 0),
        ("well", 32, 1, 0),
        ("near_singular", 16, 0, 0),
        ("well", 31, 1, 0),
        ("top_exponent", 4, 0, 0),
        ("overflow", 8, 1, 0),
    ]

    lines = []
    for case_id, (kind, size, backpressure, reset_after) in enumerate(plan):
        # Fail cases must sit clearly on one side of the floor
        for _ in range(100):
            matrix, vector, rho, floor = make_case(kind, size, rng)
            g_re, g_im, g_exp = to_block_float(np.tril(matrix), rng)
            exact = (g_re + 1j * g_im).astype(complex)
            exact = np.tril(exact, -1) + np.tril(exact, -1).conj().T + np.diag(np.diag(g_re).astype(float))
            mean = np.trace(exact).real / size
            regularized = exact + rho * mean * np.eye(size)
            threshold = max(floor * mean, 0.0)
            found = pivots(regularized, threshold)
            expect_fail = 1 if found[-1] <= threshold else 0
            fail_index = len(found) - 1 if expect_fail else 0
            decisive = True
            for column, pivot in enumerate(found):
                band = max(threshold / 2, pivot_error(regularized, column, abs(mean)))
                decisive = decisive and abs(pivot - threshold) >= band
            if kind in TOP_BINADE:
                b_re, b_im, b_exp = to_block_float(vector, rng)
                g_exp, b_exp, placed = place_solution(regularized, b_re, b_im, TOP_BINADE[kind])
                decisive = decisive and placed
            if decisive:
                break
        else:
            raise RuntimeError(f"case {case_id} found no draw clear of the floor and the binade edges")
        print(f"case {case_id}: {kind}, K = {size}, expect fail {expect_fail} at {fail_index}")
        if kind not in TOP_BINADE:
            b_re, b_im, b_exp = to_block_float(vector, rng)

        entries = []
        for row in range(size):
            for col in range(row + 1):
                entries.append(f"m {row} {col} {g_re[row, col]} {g_im[row, col]}")
        # Stale values that later writes replace, and ignored upper entries
        stale = [
            f"m {row} {col} {int(rng.integers(-2**31, 2**31))} {int(rng.integers(-2**31, 2**31))}"
            for row, col in [(int(rng.integers(size)), 0) for _ in range(3)]
        ]
        upper = [f"m 0 {col} 12345 -6789" for col in range(1, size)][:3]
        vectors = [f"v {row} {b_re[row]} {b_im[row]}" for row in range(size)]
        order = list(rng.permutation(len(entries) + len(vectors)))
        body = stale + upper + [(entries + vectors)[index] for index in order]

        lines.append(
            f"case {case_id} {size} {g_exp} {b_exp} {float_bits(rho):08x} {float_bits(floor):08x} "
            f"{expect_fail} {fail_index} {backpressure} {reset_after} {len(body)}"
        )
        lines.extend(body)

    out = pathlib.Path(args.output)
    out.mkdir(parents=True, exist_ok=True)
    (out / "solve_cases.txt").write_text("\n".join(lines) + "\nend\n")


if __name__ == "__main__":
    main()
