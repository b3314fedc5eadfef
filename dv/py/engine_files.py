"""Case and result files of the correlator and solver unit benches."""

import argparse
import pathlib

import numpy as np

BRANCHES = 8


def float_value(bits):
    """Solver float (dr_float_t) to a Python float. Exponent 0 is zero, 255 is a number."""
    sign = -1.0 if bits >> 31 else 1.0
    exponent = (bits >> 23) & 0xFF
    if exponent == 0:
        return 0.0
    return sign * (1.0 + (bits & 0x7FFFFF) / 2.0**23) * 2.0 ** (exponent - 127)


def write_corr_cases(path, cases):
    """Each case is a dict with id, enable, gaps, order, sample_delay,
    bin_delay, reset_after and integer reference and observation arrays."""
    lines = []
    for case in cases:
        count = len(case["reference"])
        fields = [case["id"], case["enable"], count, case["gaps"]]
        fields += list(case["order"]) + list(case["sample_delay"]) + list(case["bin_delay"])
        fields.append(case["reset_after"])
        lines.append("case " + " ".join(str(int(value)) for value in fields))
        lines += [f"{r[0]} {r[1]} {o[0]} {o[1]}" for r, o in zip(case["reference"], case["observation"])]
    path.write_text("\n".join(lines) + "\nend\n")


def read_corr_cases(path):
    cases = {}
    lines = path.read_text().splitlines()
    index = 0
    while index < len(lines) and lines[index] != "end":
        words = lines[index].split()
        if words[0] != "case":
            raise ValueError(f"unexpected line {lines[index]}")
        fields = [int(value) for value in words[1:]]
        case_id, enable, count, gaps = fields[:4]
        data = np.array([[int(value) for value in line.split()] for line in lines[index + 1 : index + 1 + count]])
        if data.shape != (count, 4):
            raise ValueError(f"case {case_id}: expected {count} sample lines")
        cases[case_id] = {
            "enable": enable,
            "gaps": gaps,
            "order": fields[4:12],
            "sample_delay": fields[12:20],
            "bin_delay": fields[20:28],
            "reset_after": fields[28],
            "reference": data[:, 0:2],
            "observation": data[:, 2:4],
            "count": count,
        }
        index += 1 + count
    return cases


def result_lines(path):
    """Split non-empty lines of a result file."""
    for line in path.read_text().splitlines():
        parts = line.split()
        if parts:
            yield parts


def report(failures):
    for failure in failures:
        print(failure)
    print("FAIL" if failures else "PASS")
    return 1 if failures else 0


def run(generate, check):
    """Command line of a generate-then-check script. A file that cannot be read fails."""
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "check"])
    parser.add_argument("cases")
    parser.add_argument("results", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.mode == "generate":
        generate(pathlib.Path(args.cases), args.seed)
        return 0
    if args.results is None:
        return report(["check needs a result file"])
    try:
        return check(pathlib.Path(args.cases), pathlib.Path(args.results))
    except (OSError, ValueError, IndexError, KeyError) as error:
        print(f"cannot read cases or results: {error}")
        print("FAIL")
        return 1
