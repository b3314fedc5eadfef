#!/usr/bin/env python3
"""Write rtl/cfr/dr_clip_seed.sv, the seed table of dr_clip_rsqrt, and check
that the clipper's reciprocal never exceeds 2^30 / sqrt(P')."""
import math
import pathlib
import sys

from sv_table import write_case_module

OUT = pathlib.Path(__file__).resolve().parent.parent / "rtl/cfr/dr_clip_seed.sv"
INDEX_W = 7
SEED_W = 10
SEED_SCALE = 9
FIRST = 1 << (INDEX_W - 2)
LAST = (1 << INDEX_W) - 1


# Largest Y0 with Y0^2 * (2k + 1) <= 2^(2 * SEED_SCALE + INDEX_W + 1), that is
# 1/sqrt(u) at the middle of the interval rounded down
def seed(index):
    limit = 1 << (2 * SEED_SCALE + INDEX_W + 1)
    return math.isqrt(limit // (2 * index + 1))


# The Newton step exactly as the specification writes it
def reciprocal(top):
    first = seed(top >> (15 - INDEX_W))
    square = -(-(first * first) >> 4)
    product = (top + 1) * square
    factor = 3 * (1 << 16) - (-(-product >> 13))
    return (first * factor) >> 12


# Every top 15 bits of P', against the largest P' that shares them
worst = 0.0
for top in range(1 << 13, 1 << 15):
    h = reciprocal(top)
    largest = ((top + 1) << 17) - 1
    if h * h * largest > 1 << 60 or h >= 1 << 15:
        sys.exit(f"gen_clip_seed: bound broken at P'[31:17] = {top}")
    worst = max(worst, 1.0 - h * math.sqrt(top << 17) / 2**30)
print(f"gen_clip_seed: bound holds, largest shortfall {worst:.2e}")

write_case_module(
    OUT,
    "gen_clip_seed.py",
    "dr_clip_seed",
    [f"input  logic [{INDEX_W - 1}:0] index", f"output logic [{SEED_W - 1}:0] seed"],
    "index",
    "seed",
    [(f"{INDEX_W}'d{index}", f"{SEED_W}'d{seed(index)}") for index in range(FIRST, LAST + 1)],
    f"{SEED_W}'d{seed(FIRST)}",
)
