#!/usr/bin/env python3
"""Write the raised-cosine ramp table of dr_txout as a SystemVerilog ROM.

The full table has 512 entries over 0 to pi. Only the first half is stored,
because every entry above the middle is 32768 minus its mirror.
"""

import math
import pathlib
import sys

from sv_table import write_case_module

ENTRIES = 512
HALF = ENTRIES // 2
UNITY = 32768
STORED_BITS = 14
TIE_MARGIN = 1e-6


def weights():
    table = []
    for u in range(ENTRIES):
        exact = UNITY * (1.0 - math.cos(math.pi * u / ENTRIES)) / 2.0
        fraction = exact - math.floor(exact)
        if abs(fraction - 0.5) < TIE_MARGIN:
            sys.exit(f"entry {u} is too close to a rounding tie")
        table.append(math.floor(exact + 0.5))
    return table


def check(table):
    for u in range(1, ENTRIES):
        if table[u] + table[ENTRIES - u] != UNITY:
            sys.exit(f"entry {u} and its mirror do not add up to {UNITY}")
    if table[HALF] != UNITY // 2:
        sys.exit("the middle entry is not one half")
    if max(table[:HALF]) >= 2**STORED_BITS:
        sys.exit(f"the stored half does not fit {STORED_BITS} bits")


def main():
    table = weights()
    check(table)
    root = pathlib.Path(__file__).resolve().parent.parent
    write_case_module(
        root / "rtl" / "txout" / "dr_txout_ramp.sv",
        "gen_txout_tables.py",
        "dr_txout_ramp",
        ["input  logic [7:0] index", f"output logic [{STORED_BITS - 1}:0] weight"],
        "index",
        "weight",
        [(f"8'd{u}", f"{STORED_BITS}'d{table[u]}") for u in range(HALF)],
    )


if __name__ == "__main__":
    main()
