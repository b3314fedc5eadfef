#!/usr/bin/env python3
"""Joint timing of the listed unit paths: top netlist and report check."""

import argparse
import os
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import boundary  # noqa: E402

JOINT_TOP = "dr_joint"


class JointError(Exception):
    pass


def netlist_path(build, unit):
    return (pathlib.Path(build) / "orfs" / unit / "results" / "asap7" / f"darter_{unit}" /
            "base" / "1_2_yosys.v")


def netlist_modules(path):
    return re.findall(r"^module\s+(\S+?)\s*\(", path.read_text(), re.MULTILINE)


def netlist_ports(path, module):
    """Direction and width of every port of one module of a Yosys netlist."""
    ports = {}
    inside = False
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;")
    with open(path) as netlist:
        for line in netlist:
            if not inside:
                match = re.match(r"^module\s+(\S+?)\s*\(", line)
                inside = bool(match) and match.group(1) == module
                continue
            if line.startswith("endmodule"):
                break
            match = declaration.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = 1 if high is None else abs(int(high) - int(low)) + 1
                ports[name] = (direction, width)
    if not ports:
        raise JointError(f"{path}: no ports of module {module}")
    return ports


def sources_of(files):
    """Every RTL file of a file list, with nested lists expanded."""
    found = []
    for line in pathlib.Path(files).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("-f"):
            found += sources_of(line[2:].strip())
        else:
            found.append(pathlib.Path(line))
    return found


def safe(text):
    return re.sub(r"[^A-Za-z0-9_]", "_", text)


def prepare(args):
    _, module = boundary.load_top(args.top_json)
    units = boundary.unit_cells(module)
    errors = []
    listed = boundary.read_table(args.table, errors)
    if errors:
        raise JointError("; ".join(errors))
    if not listed:
        raise JointError(f"{args.table}: no listed path")

    # Drivers and loads of every bit of the top module
    drivers = {}
    loads = {}
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            direction = cell["port_directions"].get(port)
            for index, bit in enumerate(bits):
                if not isinstance(bit, int):
                    continue
                if direction == "output":
                    drivers.setdefault(bit, []).append((name, port, index))
                else:
                    loads.setdefault(bit, []).append((name, port, index))
    top_ports = {}
    for port, info in module["ports"].items():
        for bit in info["bits"]:
            if isinstance(bit, int):
                top_ports.setdefault(bit, []).append((info["direction"], port))

    def bits_of(name, port):
        bits = units[name]["connections"].get(port)
        if bits is None:
            raise JointError(f"{name} has no port {port}")
        return bits

    # The instances of each listed path, the drivers of its input and the
    # loads of its output. A listed path that starts or ends outside a unit
    # cannot be timed from the unit netlists. Paths of the units that the top
    # does not instantiate itself are left out and named.
    instances = {}
    for name, cell in units.items():
        instances.setdefault(boundary.unit_name(cell["type"]), []).append(name)
    inner = sorted(key for key in listed if key[0] not in instances)
    listed = {key: reason for key, reason in listed.items() if key[0] in instances}
    if not listed:
        raise JointError(f"{args.table}: no listed path of a unit of the top module")
    chains = []
    joint = set()
    for unit, source, sink in sorted(listed):
        for name in sorted(instances[unit]):
            joint.add(name)
            for port, role in ((source, "input"), (sink, "output")):
                for bit in bits_of(name, port):
                    if not isinstance(bit, int):
                        raise JointError(f"{name}.{port}: constant bit {bit} on a listed port")
                    if bit in top_ports:
                        raise JointError(f"{name}.{port}: bit {bit} is a port of the top module")
                    ends = drivers.get(bit, []) if role == "input" else loads.get(bit, [])
                    ends = [end for end in ends if end[0] != name]
                    if not ends:
                        raise JointError(f"{name}.{port}: bit {bit} has no {role} partner")
                    for other, other_port, _ in ends:
                        if other not in units:
                            raise JointError(
                                f"{name}.{port}: bit {bit} meets {other}.{other_port} "
                                "of the top module's own logic")
                        joint.add(other)
            chains.append((unit, source, sink, name))

    # Netlists, one per unit of the joint set, newer than every RTL file
    newest = max((path.stat().st_mtime, str(path)) for path in sources_of(args.file_list))
    netlists = {}
    defined = {}
    for name in sorted(joint):
        unit = boundary.unit_name(units[name]["type"])
        if unit in netlists:
            continue
        path = netlist_path(args.build, unit)
        if not path.is_file():
            raise JointError(f"no netlist {path}, run make synth SYNTH_TOP={unit}")
        if path.stat().st_mtime < newest[0]:
            raise JointError(f"{path} is older than {newest[1]}, "
                             f"run make synth SYNTH_TOP={unit} again")
        for defined_module in netlist_modules(path):
            if defined_module in defined:
                raise JointError(f"module {defined_module} is defined in {path} and in "
                                 f"{defined[defined_module]}")
            defined[defined_module] = path
        netlists[unit] = path

    # Every port of a joint instance must match its netlist
    for name in sorted(joint):
        cell = units[name]
        unit = boundary.unit_name(cell["type"])
        ports = netlist_ports(netlists[unit], unit)
        expected = {port: (cell["port_directions"][port], len(bits))
                    for port, bits in cell["connections"].items()}
        if ports != expected:
            differ = sorted(set(ports.items()) ^ set(expected.items()))
            raise JointError(f"{name}: ports of {netlists[unit]} differ from the top module: "
                             f"{differ[:6]}")

    # Nets of the joint top. An output bit is a top output unless joint
    # instances are its only loads, an input bit driven outside the joint set
    # is a top input, named after the unit port when every load shares it.
    nets = {}
    inputs = {}
    outputs = set()
    for name in sorted(joint):
        cell = units[name]
        for port, bits in sorted(cell["connections"].items()):
            if cell["port_directions"][port] != "output":
                continue
            for index, bit in enumerate(bits):
                if not isinstance(bit, int):
                    continue
                net = f"{safe(name)}__{port}__{index}"
                nets[bit] = net
                others = [load for load in loads.get(bit, []) if load[0] not in joint]
                if others or bit in top_ports or not loads.get(bit):
                    outputs.add(net)
    for name in sorted(joint):
        cell = units[name]
        for port, bits in sorted(cell["connections"].items()):
            if cell["port_directions"][port] != "input":
                continue
            for index, bit in enumerate(bits):
                if not isinstance(bit, int) or bit in nets:
                    continue
                joint_loads = [load for load in loads[bit] if load[0] in joint]
                load_ports = {(load[1], len(units[load[0]]["connections"][load[1]]))
                              for load in joint_loads}
                if len(load_ports) == 1 and next(iter(load_ports))[1] == 1:
                    net = port
                else:
                    net = f"{safe(name)}__{port}__{index}"
                inputs[bit] = net
                nets[bit] = net

    if len(set(nets.values())) != len(nets):
        raise JointError("two bits of the joint top share a net name")

    lines = [f"// Generated by syn/joint.py from {args.top_json}, do not edit",
             f"module {JOINT_TOP} ("]
    port_names = sorted(set(inputs.values())) + sorted(outputs)
    lines.append(",\n".join(f"    {port}" for port in port_names))
    lines.append(");")
    for port in sorted(set(inputs.values())):
        lines.append(f"  input {port};")
    for port in sorted(outputs):
        lines.append(f"  output {port};")
    for net in sorted(set(nets.values()) - set(inputs.values()) - outputs):
        lines.append(f"  wire {net};")
    for name in sorted(joint):
        cell = units[name]
        unit = boundary.unit_name(cell["type"])
        lines.append(f"  {unit} {safe(name)} (")
        connections = []
        for port, bits in sorted(cell["connections"].items()):
            parts = []
            for bit in reversed(bits):
                if bit in ("0", "1"):
                    parts.append(f"1'b{bit}")
                elif isinstance(bit, int):
                    parts.append(nets[bit])
                else:
                    raise JointError(f"{name}.{port}: undefined bit {bit}")
            connections.append(f"      .{port}({{{', '.join(parts)}}})")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines.append("endmodule")

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / f"{JOINT_TOP}.v").write_text("\n".join(lines) + "\n")
    (out / "netlists.txt").write_text(
        "".join(f"{path.resolve()}\n" for path in netlists.values()) +
        f"{(out / f'{JOINT_TOP}.v').resolve()}\n")

    # One row per listed path and instance, with the nets at its two ports
    rows = []
    for number, (unit, source, sink, name) in enumerate(chains, 1):
        ins = " ".join(sorted({nets[bit] for bit in bits_of(name, source)}))
        outs = " ".join(sorted({nets[bit] for bit in bits_of(name, sink)}))
        rows.append(f"{number}\t{unit}\t{source}\t{sink}\t{safe(name)}\t{ins}\t{outs}\n")
    (out / "chains.tsv").write_text("".join(rows))
    print(f"joint: {len(joint)} instances ({', '.join(sorted(joint))}), "
          f"{len(chains)} listed paths, {len(inputs)} inputs, {len(outputs)} outputs")
    for unit, path in netlists.items():
        print(f"joint: {unit} from {path}")
    if inner:
        print(f"joint: not timed here, {len(inner)} listed paths of units that the top "
              f"does not instantiate ({', '.join(sorted({key[0] for key in inner}))})")


RESULT = re.compile(
    r"^chain (\d+) (\S+) (\S+) (\S+) (\S+) slack (-?[0-9.]+) arrival (-?[0-9.]+) "
    r"required (-?[0-9.]+) port (-?[0-9.]+) start (\S+) (flop|port|other) "
    r"end (\S+) (flop|port|other) latest (-?[0-9.]+) from (\S+)$")

RECEIVER = re.compile(
    r"^into (\d+) (\S+) slack (-?[0-9.]+) start (\S+) (flop|port|other) "
    r"end (\S+) (flop|port|other)$")


def check(args):
    chains = [line.split("\t") for line in
              pathlib.Path(args.chains).read_text().splitlines() if line.strip()]
    if not chains:
        raise JointError(f"{args.chains}: no chain")
    report = pathlib.Path(args.report)
    if not report.is_file():
        raise JointError(f"no report {report}")
    text = report.read_text()
    summary = text.split("\n\n", 1)[0].splitlines()
    if not summary or summary[0] != f"chains {len(chains)}":
        raise JointError(f"{report}: expected 'chains {len(chains)}' first")
    results = {}
    receivers = {}
    for line in summary[1:]:
        match = RESULT.match(line)
        into = RECEIVER.match(line)
        if match:
            results[int(match.group(1))] = match.groups()
        elif into:
            receivers.setdefault(int(into.group(1)), []).append(into.groups())
        else:
            raise JointError(f"{report}: cannot parse '{line}'")
    sections = re.split(r"^(?=Chain \d+ )", text, flags=re.MULTILINE)
    failed = []
    for fields in chains:
        number, unit, source, sink, name = int(fields[0]), *fields[1:5]
        if number not in results:
            raise JointError(f"{report}: no result for chain {number}")
        result = results[number]
        if result[1:5] != (unit, source, sink, name):
            raise JointError(f"{report}: chain {number} is {result[1:5]}, expected "
                             f"{(unit, source, sink, name)}")
        slack = float(result[5])
        section = [part for part in sections if part.startswith(f"Chain {number} ")]
        section = section and re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)",
                                        section[0], re.MULTILINE)
        if not section:
            raise JointError(f"{report}: no path report of chain {number}")
        if abs(float(section.group(1)) - slack) > 0.05:
            raise JointError(f"{report}: chain {number} reports slack {section.group(1)}, "
                             f"the summary {slack}")
        port_arrival = result[8]
        start, start_kind, end, end_kind = result[9:13]
        verdict = "met" if slack >= 0 else "FAILED"
        if start_kind != "flop" or end_kind != "flop":
            verdict = "FAILED, not flop to flop"
        if number not in receivers:
            raise JointError(f"{report}: no receiving unit of chain {number}")
        for _, receiver, into_slack, into_start, into_start_kind, into_end, into_end_kind in \
                receivers[number]:
            if float(into_slack) < 0 or into_start_kind != "flop" or into_end_kind != "flop":
                verdict = f"FAILED into {receiver}"
        if verdict != "met":
            failed.append(number)
        print(f"joint-timing: {unit} {source} -> {sink}: slack {slack:+.1f} ps, "
              f"{sink} at {port_arrival} ps (latest {result[13]} ps, from {result[14]}), "
              f"end at {result[6]} ps, {start} -> {end}, {verdict}")
        for _, receiver, into_slack, into_start, _, into_end, _ in receivers[number]:
            print(f"joint-timing:   into {receiver}: slack {float(into_slack):+.1f} ps, "
                  f"{into_start} -> {into_end}")
    if failed:
        print(f"joint-timing: FAILED, {len(failed)} of {len(chains)} chains")
        return 1
    print(f"joint-timing: {len(chains)} chains met, flop to flop")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    make = commands.add_parser("prepare")
    make.add_argument("top_json")
    make.add_argument("--table", required=True)
    make.add_argument("--build", required=True)
    make.add_argument("--file-list", required=True)
    make.add_argument("--out", required=True)
    judge = commands.add_parser("check")
    judge.add_argument("chains")
    judge.add_argument("report")
    args = parser.parse_args()
    try:
        if args.command == "prepare":
            prepare(args)
            return 0
        return check(args)
    except (JointError, OSError, KeyError, ValueError) as error:
        print(f"joint-timing: FAILED, {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
