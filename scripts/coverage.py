#!/usr/bin/env python3
"""Merge the Verilator coverage of the test runs and judge it."""

import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

LIMIT = 90.0
COVER_FILE = "dv/coverage/dr_cover_points.sv"
GROUP_FILES = ("dv/tb/dr_coverage.svh", "dv/coverage/dr_cover_groups.sv")
# Verilator names a covergroup declared in a class with this prefix
CLASS_GROUP_PREFIX = "__vlAnonCG_"


def fail(message):
    print(f"coverage: FAILED, {message}")
    sys.exit(1)


def read_points(path):
    points = collections.Counter()
    for line in open(path):
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
        span = fields.get("S", "")
        point = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
                 fields.get("o", ""), span, fields.get("page", ""))
        points[point] += int(count)
    return points


# Covergroup bins by name (group.coverpoint.bin), summed over instances
def read_bins(path):
    bins = collections.Counter()
    for line in open(path):
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
        if fields.get("t") != "covergroup":
            continue
        name = fields.get("h", "")
        if name.startswith(CLASS_GROUP_PREFIX):
            name = name[len(CLASS_GROUP_PREFIX):]
        if name.count(".") != 2:
            fail(f"cannot read the covergroup bin '{name}'")
        bins[name] += int(count)
    return bins


def declared_groups():
    groups = set()
    for name in GROUP_FILES:
        if not pathlib.Path(name).is_file():
            fail(f"missing {name}")
        groups.update(re.findall(r"^\s*covergroup\s+(\w+)", pathlib.Path(name).read_text(), re.M))
    if not groups:
        fail("no covergroup declared in " + ", ".join(GROUP_FILES))
    return groups


# A row names a bin as group.coverpoint.bin, where * stands for any text
def read_bin_exclusions(path):
    rows = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        cells = line.rstrip("\n").split("\t")
        if len(cells) != 2 or not all(cell.strip() for cell in cells):
            fail(f"{path}:{number} needs a bin and a reason")
        pattern = re.compile(".*".join(re.escape(part) for part in cells[0].strip().split("*")))
        rows.append((number, cells[0].strip(), pattern))
    return rows


def span_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rows = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        cells = line.rstrip("\n").split("\t")
        if len(cells) != 3 or not all(cell.strip() for cell in cells):
            fail(f"{path}:{number} needs a file, a line text and a reason")
        rows.append((number, cells[0].strip(), cells[1].strip()))
    return rows


# A row names a file pattern and the exact text of a line. The text * takes
# the whole file, a `ifdef or `ifndef line takes its region to the matching
# `endif, and a function header takes the function.
def excluded_lines(rows, files, exclusions):
    excluded = collections.defaultdict(set)
    for number, pattern, text in rows:
        # A whole-file row may name files that coverage.vlt leaves uninstrumented
        matched = text == "*" and any(pathlib.Path().glob(pattern))
        for name in files:
            if not fnmatch.fnmatch(name, pattern):
                continue
            source = pathlib.Path(name).read_text().splitlines()
            if text == "*":
                excluded[name].update(range(1, len(source) + 1))
                matched = True
                continue
            for index, line in enumerate(source):
                if line.strip() != text:
                    continue
                matched = True
                first = index + 1
                last = first
                if text.startswith(("`ifdef", "`ifndef")):
                    depth = 0
                    for end in range(index, len(source)):
                        word = source[end].strip()
                        depth += word.startswith(("`ifdef", "`ifndef"))
                        depth -= word.startswith("`endif")
                        if depth == 0:
                            last = end + 1
                            break
                    else:
                        fail(f"{exclusions}:{number} has no `endif in {name}")
                elif text.startswith("function"):
                    ends = [end for end in range(index, len(source))
                            if source[end].strip().startswith("endfunction")]
                    if not ends:
                        fail(f"{exclusions}:{number} has no endfunction in {name}")
                    last = ends[0] + 1
                excluded[name].update(range(first, last + 1))
        if not matched:
            fail(f"{exclusions}:{number} matches no line ({pattern}: {text})")
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("exclusions")
    parser.add_argument("bin_exclusions")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    # A passing run must have left its data. A failed run counts with
    # whatever it wrote, and make test reports the failure itself.
    data = pathlib.Path(args.build) / "coverage"
    results = pathlib.Path(args.build) / "results"
    if not args.tests:
        fail("no tests named")
    inputs = []
    for name in args.tests:
        result = results / f"{name}.result"
        dat = data / f"{name}.dat"
        if not result.is_file():
            fail(f"{name} did not run")
        if dat.is_file():
            inputs.append(str(dat))
        elif result.read_text().split()[:1] == ["PASS"]:
            fail(f"{name} passed but left no coverage data")
        else:
            print(f"coverage: {name} failed and left no data")
    for name in (args.exclusions, args.bin_exclusions):
        if not pathlib.Path(name).is_file():
            fail(f"missing {name}")

    merged = data / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(data / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # Sum the instances of each point
    points = collections.Counter()
    for (name, line, column, kind, comment, span, page), count in read_points(merged).items():
        points[(name, line, column, kind, comment, span)] += count

    covers = {key: count for key, count in points.items() if key[0] == COVER_FILE}
    files = sorted({key[0] for key in points if key[0].startswith("rtl/")})
    if not files or not covers:
        fail("the merged data holds no RTL points or no cover points")
    excluded = excluded_lines(read_exclusions(args.exclusions), files, args.exclusions)

    # Lines are the source lines of the line and branch points, branches the branch points
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for (name, line, column, kind, comment, span), count in points.items():
        if name not in files or line in excluded[name] or kind not in ("line", "branch"):
            continue
        for number in span_lines(span) - excluded[name]:
            lines[name][number] = lines[name].get(number, False) or count > 0
        if kind == "branch":
            branches[name][(line, column, comment)] = count > 0

    uncovered = open(data / "uncovered.txt", "w")
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    print(f"{'file':44} {'lines':>16} {'branches':>16}")
    for name in files:
        line_hit = sum(lines[name].values())
        branch_hit = sum(branches[name].values())
        counts = (line_hit, len(lines[name]), branch_hit, len(branches[name]))
        unit = units[name.split("/")[1]]
        for index in range(4):
            unit[index] += counts[index]
        print(f"{name:44} {line_hit:6}/{counts[1]:<6}{percent(line_hit, counts[1]):5.1f}% "
              f"{branch_hit:6}/{counts[3]:<6}{percent(branch_hit, counts[3]):5.1f}%")
        for number in sorted(key for key, hit in lines[name].items() if not hit):
            print(f"{name}:{number} line", file=uncovered)
        for line, column, comment in sorted(key for key, hit in branches[name].items() if not hit):
            print(f"{name}:{line}:{column} branch {comment}", file=uncovered)

    print()
    total = [0, 0, 0, 0]
    for unit, counts in sorted(units.items()):
        for index in range(4):
            total[index] += counts[index]
        print(f"rtl/{unit:40} {counts[0]:6}/{counts[1]:<6}{percent(counts[0], counts[1]):5.1f}% "
              f"{counts[2]:6}/{counts[3]:<6}{percent(counts[2], counts[3]):5.1f}%")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':44} {total[0]:6}/{total[1]:<6}{line_total:5.1f}% "
          f"{total[2]:6}/{total[3]:<6}{branch_total:5.1f}%")

    # Cover points, summed over their bound instances
    cover_counts = collections.Counter()
    for (name, line, column, kind, comment, span), count in covers.items():
        cover_counts[comment or f"line {line}"] += count
    missed = sorted(name for name, count in cover_counts.items() if count == 0)
    print(f"\ncover points reached: {len(cover_counts) - len(missed)} of {len(cover_counts)}")
    for name in missed:
        print(f"  not reached: {name}")

    # Covergroup bins, summed over instances and runs
    bins = read_bins(merged)
    groups = declared_groups()
    present = {name.split(".")[0] for name in bins}
    absent = sorted(groups - present)
    excluded_bins = {}
    for number, text, pattern in read_bin_exclusions(args.bin_exclusions):
        group = text.split(".")[0]
        matched = [name for name in bins if pattern.fullmatch(name)]
        if not matched and group in present:
            fail(f"{args.bin_exclusions}:{number} matches no bin ({text})")
        for name in matched:
            excluded_bins[name] = number
    group_counts = collections.defaultdict(lambda: [0, 0, 0])
    missed_bins = []
    hit_excluded = []
    for name, count in sorted(bins.items()):
        counts = group_counts[name.split(".")[0]]
        if name in excluded_bins:
            counts[2] += 1
            if count:
                hit_excluded.append(name)
            continue
        counts[1] += 1
        if count:
            counts[0] += 1
        else:
            missed_bins.append(name)
            print(f"{name} covergroup bin", file=uncovered)
    bin_total = [sum(counts[index] for counts in group_counts.values()) for index in range(3)]
    print(f"\n{'covergroup':44} {'bins hit':>16} {'excluded':>9}")
    for group, counts in sorted(group_counts.items()):
        print(f"{group:44} {counts[0]:6}/{counts[1]:<6}{percent(counts[0], counts[1]):5.1f}% "
              f"{counts[2]:6}")
    print(f"{'total':44} {bin_total[0]:6}/{bin_total[1]:<6}"
          f"{percent(bin_total[0], bin_total[1]):5.1f}% {bin_total[2]:6}")
    for name in missed_bins:
        print(f"  not hit: {name}")
    for name in hit_excluded:
        print(f"  excluded but hit: {name} ({args.bin_exclusions}:{excluded_bins[name]})")
    for group in absent:
        print(f"  no data: covergroup {group}")
    uncovered.close()

    problems = []
    if line_total < LIMIT:
        problems.append(f"line coverage {line_total:.1f}% is below {LIMIT:.0f}%")
    if branch_total < LIMIT:
        problems.append(f"branch coverage {branch_total:.1f}% is below {LIMIT:.0f}%")
    if missed:
        problems.append(f"{len(missed)} cover points not reached")
    if absent:
        problems.append(f"{len(absent)} covergroups left no data")
    if missed_bins:
        problems.append(f"{len(missed_bins)} covergroup bins not hit")
    if hit_excluded:
        problems.append(f"{len(hit_excluded)} excluded covergroup bins were hit")
    if problems:
        fail(", ".join(problems))
    print("coverage: passed")


if __name__ == "__main__":
    main()
