#!/usr/bin/env python3
"""Write rtl/common/dr_rsqrt_seed.sv, the seed table of dr_rsqrt."""
import math
import pathlib

from sv_table import write_case_module

OUT = pathlib.Path(__file__).resolve().parent.parent / "rtl/common/dr_rsqrt_seed.sv"
SEED_W = 12


# 1/sqrt(P') at the middle of the index's interval, at 2^-11 of the result scale
def seed(index):
    return min((1 << SEED_W) - 1, round(2**15 / math.sqrt(index + 0.5)))


write_case_module(
    OUT,
    "gen_rsqrt_seed.py",
    "dr_rsqrt_seed",
    ["input  logic [7:0] index", f"output logic [{SEED_W - 1}:0] seed"],
    "index",
    "seed",
    [(f"8'd{index}", f"{SEED_W}'d{seed(index)}") for index in range(64, 256)],
    f"{SEED_W}'d0",
)
