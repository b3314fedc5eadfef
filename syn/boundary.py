#!/usr/bin/env python3
"""Compare the input-to-output paths of the units of dr_dfe with the table."""

import argparse
import json
import pathlib
import sys


def unit_name(cell_type):
    return cell_type.split("$", 1)[0].lstrip("\\")


def load_top(path):
    design = json.loads(pathlib.Path(path).read_text())
    tops = [name for name, module in design["modules"].items()
            if module.get("attributes", {}).get("top")]
    if len(tops) != 1:
        raise ValueError(f"{path}: expected one top module, found {tops}")
    return tops[0], design["modules"][tops[0]]


def unit_cells(module):
    return {name: cell for name, cell in module["cells"].items()
            if not cell["type"].startswith("$")}


def is_sequential(cell_type):
    lowered = cell_type.lower()
    return "dff" in lowered or "latch" in lowered or lowered in ("$ff", "$_ff_")


def connections(module):
    """Every unit input bit with the unit output bits that reach it through
    the combinational logic of the top module."""
    units = unit_cells(module)
    driver = {}
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(port) != "output":
                continue
            for bit in bits:
                if isinstance(bit, int):
                    driver[bit] = (name, port)

    links = set()
    for name, cell in units.items():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) != "input":
                continue
            seen = set()
            stack = [bit for bit in bits if isinstance(bit, int)]
            while stack:
                bit = stack.pop()
                if bit in seen or bit not in driver:
                    continue
                seen.add(bit)
                source, source_port = driver[bit]
                if source in units:
                    links.add((source, source_port, name, port))
                    continue
                glue = module["cells"][source]
                if is_sequential(glue["type"]):
                    continue
                for glue_port, glue_bits in glue["connections"].items():
                    if glue["port_directions"].get(glue_port) == "input":
                        stack.extend(b for b in glue_bits if isinstance(b, int))
    return units, links


def read_table(path, errors):
    listed = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[:3] == ["unit", "input", "output"]:
            continue
        if len(fields) != 4 or not all(field.strip() for field in fields):
            errors.append(f"{path}:{number}: expected unit, input, output and reason")
            continue
        listed[tuple(fields[:3])] = fields[3]
    return listed


def read_found(folder, unit, errors):
    found = set()
    path = pathlib.Path(folder) / unit / "paths.txt"
    if not path.is_file():
        errors.append(f"{unit}: no cone result in {path}")
        return found
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) != 3 or fields[0] != unit:
            errors.append(f"{unit}: cannot parse '{line}'")
            continue
        found.add(tuple(fields))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["units", "check"])
    parser.add_argument("top_json")
    parser.add_argument("--table")
    parser.add_argument("--results")
    args = parser.parse_args()

    _, module = load_top(args.top_json)
    units, links = connections(module)
    names = sorted({unit_name(cell["type"]) for cell in units.values()})
    if args.mode == "units":
        print(" ".join(names))
        return 0

    errors = []
    listed = read_table(args.table, errors)
    for unit in sorted({key[0] for key in listed} - set(names)):
        errors.append(f"{unit}: listed but not instantiated in the top module")

    found = set()
    for unit in names:
        found |= read_found(args.results, unit, errors)
    for unit, source, sink in sorted(found - set(listed)):
        errors.append(f"{unit}: unlisted path from {source} to {sink}")
    for unit, source, sink in sorted(set(listed) - found):
        if unit in names:
            errors.append(f"{unit}: listed path from {source} to {sink} is gone")

    # A listed path that ends in a port feeding another unit's listed path
    inputs_of = {}
    outputs_of = {}
    for unit, source, sink in listed:
        inputs_of.setdefault((unit, sink), []).append(source)
        outputs_of.setdefault((unit, source), []).append(sink)
    for source, source_port, sink, sink_port in sorted(links):
        first = unit_name(units[source]["type"])
        second = unit_name(units[sink]["type"])
        for start in inputs_of.get((first, source_port), []):
            for end in outputs_of.get((second, sink_port), []):
                errors.append(
                    f"chain {first}.{start} -> {source}.{source_port} -> "
                    f"{sink}.{sink_port} -> {second}.{end}")

    for error in errors:
        print(f"boundary: {error}")
    print(f"boundary: {len(names)} units, {len(found)} paths found, {len(listed)} listed, "
          f"{len(links)} connections between units, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
