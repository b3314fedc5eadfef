#!/usr/bin/env python3
"""Bit-exact model of the solver float and its complex MAC, with vector
generation and checking for the dr_fp_cmac testbench."""

import argparse
import pathlib
import random
import sys
from fractions import Fraction

EXP_MAX = 255
SATURATED = 0x7FFFFFFF


def decode(bits):
    exponent = (bits >> 23) & 0xFF
    if exponent == 0:
        return Fraction(0)
    value = Fraction((1 << 23) | (bits & 0x7FFFFF)) * Fraction(2) ** (exponent - 150)
    return -value if bits >> 31 else value


def encode(value):
    """Round to nearest even, flush below the range, saturate above it."""
    if value == 0:
        return 0, False
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    while magnitude >= Fraction(2) ** (exponent + 1):
        exponent += 1
    while magnitude < Fraction(2) ** exponent:
        exponent -= 1
    scaled = magnitude / Fraction(2) ** (exponent - 23)
    significand = scaled.numerator // scaled.denominator
    remainder = scaled - significand
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and significand & 1):
        significand += 1
    if significand == 1 << 24:
        significand >>= 1
        exponent += 1
    biased = exponent + 127
    if biased < 1:
        return 0, False
    if biased > EXP_MAX:
        return (sign << 31) | SATURATED, True
    return (sign << 31) | (biased << 23) | (significand & 0x7FFFFF), False


def negate(bits):
    return bits ^ 0x80000000


def multiply(a, b):
    return encode(decode(a) * decode(b))


def add(a, b):
    return encode(decode(a) + decode(b))


def cmac(a_re, a_im, b_re, b_im, c_re, c_im, conj_a, conj_b, subtract):
    if conj_a:
        a_im = negate(a_im)
    if conj_b:
        b_im = negate(b_im)
    flags = []
    rr, flag = multiply(a_re, b_re)
    flags.append(flag)
    ii, flag = multiply(a_im, b_im)
    flags.append(flag)
    ri, flag = multiply(a_re, b_im)
    flags.append(flag)
    ir, flag = multiply(a_im, b_re)
    flags.append(flag)
    product_re, flag = add(rr, negate(ii))
    flags.append(flag)
    product_im, flag = add(ri, ir)
    flags.append(flag)
    if subtract:
        product_re, product_im = negate(product_re), negate(product_im)
    out_re, flag = add(c_re, product_re)
    flags.append(flag)
    out_im, flag = add(c_im, product_im)
    flags.append(flag)
    return out_re, out_im, any(flags)


def random_float(rng, exponent_low, exponent_high):
    return (rng.getrandbits(1) << 31) | (rng.randint(exponent_low, exponent_high) << 23) | rng.getrandbits(23)


def generate(path, count, seed):
    rng = random.Random(seed)
    lines = []
    for index in range(count):
        style = index % 5
        if style == 0:
            operands = [random_float(rng, 100, 154) for _ in range(6)]
        elif style == 1:
            # Full exponent range, so products overflow and underflow
            operands = [random_float(rng, 0, 255) for _ in range(6)]
        elif style == 2:
            # Near cancellation: c is close to -a*b
            operands = [random_float(rng, 120, 134) for _ in range(4)]
            product_re, product_im, _ = cmac(*operands, 0, 0, 0, 0, 0)
            operands += [negate(product_re) ^ rng.getrandbits(2), negate(product_im) ^ rng.getrandbits(3)]
        elif style == 3:
            # Zeros, some with stray fraction bits
            operands = [random_float(rng, 110, 144) for _ in range(6)]
            for slot in rng.sample(range(6), 2):
                operands[slot] = (rng.getrandbits(1) << 31) | rng.getrandbits(23)
        else:
            # Wide exponent gaps between addends
            operands = [random_float(rng, 60, 200) for _ in range(6)]
        flags = [rng.getrandbits(1) for _ in range(3)]
        lines.append(" ".join(f"{value:08x}" for value in operands) + " " + " ".join(str(flag) for flag in flags))
    path.write_text("\n".join(lines) + "\n")


def check(vector_path, result_path):
    vectors = [line.split() for line in vector_path.read_text().splitlines() if line.strip()]
    results = {}
    for line in result_path.read_text().splitlines():
        parts = line.split()
        if len(parts) != 4:
            print(f"unparsed result line: {line}")
            return 1
        results[int(parts[0])] = (int(parts[1], 16), int(parts[2], 16), int(parts[3]))
    mismatches = 0
    for index, fields in enumerate(vectors):
        operands = [int(value, 16) for value in fields[:6]]
        flags = [int(value) for value in fields[6:9]]
        expected = cmac(*operands, *flags)
        got = results.get(index)
        if got is None or got[0] != expected[0] or got[1] != expected[1] or got[2] != int(expected[2]):
            mismatches += 1
            if mismatches <= 10:
                print(f"vector {index}: expected {expected[0]:08x} {expected[1]:08x} {int(expected[2])}, got {got}")
    if len(results) != len(vectors):
        print(f"{len(results)} results for {len(vectors)} vectors")
        mismatches += 1
    print(f"{len(vectors)} vectors, {mismatches} mismatches")
    print("FAIL" if mismatches else "PASS")
    return 1 if mismatches else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "check"])
    parser.add_argument("vectors")
    parser.add_argument("results", nargs="?")
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.mode == "generate":
        generate(pathlib.Path(args.vectors), args.count, args.seed)
        return 0
    try:
        return check(pathlib.Path(args.vectors), pathlib.Path(args.results))
    except (OSError, ValueError) as error:
        print(f"cannot read vectors or results: {error}")
        print("FAIL")
        return 1


if __name__ == "__main__":
    sys.exit(main())
