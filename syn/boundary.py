#!/usr/bin/env python3
"""Compare the input-to-output paths of the units with the boundary table."""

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


def port_edges(module):
    """Every unit input and module output port with the unit outputs and
    module input ports that reach it through the module's own logic without
    a flop. A node is ("cell", name, port) or ("port", name)."""
    units = unit_cells(module)
    driver = {}
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(port) != "output":
                continue
            for bit in bits:
                if isinstance(bit, int):
                    driver[bit] = ("cell", name, port)
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                if isinstance(bit, int):
                    driver[bit] = ("port", name)

    def sources(bits):
        found = set()
        seen = set()
        stack = [bit for bit in bits if isinstance(bit, int)]
        while stack:
            bit = stack.pop()
            if bit in seen or bit not in driver:
                continue
            seen.add(bit)
            source = driver[bit]
            if source[0] == "port" or source[1] in units:
                found.add(source)
                continue
            glue = module["cells"][source[1]]
            if is_sequential(glue["type"]):
                continue
            for glue_port, glue_bits in glue["connections"].items():
                if glue["port_directions"].get(glue_port) == "input":
                    stack.extend(b for b in glue_bits if isinstance(b, int))
        return found

    edges = set()
    for name, cell in units.items():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "input":
                edges |= {(source, ("cell", name, port)) for source in sources(bits)}
    for name, port in module["ports"].items():
        if port["direction"] == "output":
            edges |= {(source, ("port", name)) for source in sources(port["bits"])}
    return units, edges


class Hierarchy:
    """The top module and the units it opens, each read with its own units
    as empty boxes. A path may leave a unit, climb out through the ports of
    the opened units around it, and go down into another."""

    def __init__(self, paths):
        self.levels = {}
        for path in paths:
            name, module = load_top(path)
            units, edges = port_edges(module)
            successors = {}
            for source, sink in edges:
                successors.setdefault(source, []).append(sink)
            self.levels[name] = (units, edges, successors)
        self.top = load_top(paths[0])[0]
        self.opened = set(self.levels) - {self.top}
        self.parents = {}
        for level, (units, _, _) in self.levels.items():
            for cell_name, cell in units.items():
                self.parents.setdefault(unit_name(cell["type"]), []).append((level, cell_name))

    def unit_names(self):
        return sorted({unit_name(cell["type"]) for units, _, _ in self.levels.values()
                       for cell in units.values()})

    def missing_levels(self):
        return sorted(self.opened - {unit for unit in self.parents})

    def leaf_instances(self):
        for level, (units, _, _) in self.levels.items():
            for cell_name, cell in units.items():
                unit = unit_name(cell["type"])
                if unit not in self.opened:
                    yield unit, level, cell_name

    def reached_inputs(self, level, cell_name, port):
        """Leaf unit inputs that an output port of a unit reaches without a
        flop: (level, cell, port) of each."""
        found = set()
        seen = set()
        stack = [(level, ("cell", cell_name, port), ())]
        while stack:
            level, node, inside = stack.pop()
            if (level, node, inside) in seen:
                continue
            seen.add((level, node, inside))
            units, _, successors = self.levels[level]
            for sink in successors.get(node, []):
                if sink[0] == "port":
                    # Out of an opened unit, back to where we came down from
                    # or up into every module that holds it
                    if inside:
                        outer, outer_cell = inside[-1]
                        stack.append((outer, ("cell", outer_cell, sink[1]), inside[:-1]))
                    else:
                        for outer, outer_cell in self.parents.get(level, []):
                            stack.append((outer, ("cell", outer_cell, sink[1]), ()))
                    continue
                _, sink_cell, sink_port = sink
                sink_unit = unit_name(units[sink_cell]["type"])
                if sink_unit in self.opened:
                    stack.append((sink_unit, ("port", sink_port),
                                  inside + ((level, sink_cell),)))
                else:
                    found.add((level, sink_cell, sink_port))
        return found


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
    parser.add_argument("top_json", nargs="+",
                        help="the top module first, then every unit it opens")
    parser.add_argument("--table")
    parser.add_argument("--results")
    args = parser.parse_args()

    hierarchy = Hierarchy(args.top_json)
    names = hierarchy.unit_names()
    if args.mode == "units":
        print(" ".join(names))
        return 0

    errors = []
    for level in hierarchy.missing_levels():
        errors.append(f"{level}: opened but not instantiated")
    listed = read_table(args.table, errors)
    for unit in sorted({key[0] for key in listed} - set(names)):
        errors.append(f"{unit}: listed but instantiated in none of "
                      f"{', '.join(sorted(hierarchy.levels))}")

    found = set()
    for unit in names:
        found |= read_found(args.results, unit, errors)
    for unit, source, sink in sorted(found - set(listed)):
        errors.append(f"{unit}: unlisted path from {source} to {sink}")
    for unit, source, sink in sorted(set(listed) - found):
        if unit in names:
            errors.append(f"{unit}: listed path from {source} to {sink} is gone")

    # A listed path of a unit that ends in a port feeding a listed path of
    # another unit. An opened unit is followed through to its own units.
    inputs_of = {}
    outputs_of = {}
    for unit, source, sink in listed:
        inputs_of.setdefault((unit, sink), []).append(source)
        outputs_of.setdefault((unit, source), []).append(sink)
    chains = set()
    for unit, level, cell_name in hierarchy.leaf_instances():
        for port in sorted({sink for first, _, sink in listed if first == unit}):
            for far_level, far_cell, far_port in hierarchy.reached_inputs(level, cell_name, port):
                far_units = hierarchy.levels[far_level][0]
                second = unit_name(far_units[far_cell]["type"])
                for start in inputs_of.get((unit, port), []):
                    for end in outputs_of.get((second, far_port), []):
                        chains.add(f"chain {unit}.{start} -> {level}/{cell_name}.{port} -> "
                                   f"{far_level}/{far_cell}.{far_port} -> {second}.{end}")
    errors += sorted(chains)

    links = sum(len([edge for edge in edges if edge[0][0] == "cell" and edge[1][0] == "cell"])
                for _, edges, _ in hierarchy.levels.values())
    for error in errors:
        print(f"boundary: {error}")
    print(f"boundary: {len(names)} units in {len(hierarchy.levels)} modules, "
          f"{len(found)} paths found, {len(listed)} listed, "
          f"{links} connections between units, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
