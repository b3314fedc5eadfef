#!/usr/bin/env python3
"""One-line RTL faults: draw rows into dv/mutants/mutants.tsv, or run them."""
import argparse
import concurrent.futures
import fnmatch
import os
import pathlib
import random
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
CI_UNITS = ROOT / "dv/mutants/ci_units.txt"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
EQUIVALENT = ROOT / "dv/mutants/equivalent.tsv"
EQY_CONFIG = ROOT / "dv/mutants/equivalent.eqy"
SBY_CONFIG = ROOT / "dv/mutants/equivalent.sby"
OPEN = ROOT / "dv/mutants/open.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test"]

# Fault operators, tried in this order on a drawn line. Each is a pattern and
# its replacement, applied to the first match only.
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<\-=])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("true_to_false", r"1'b1", "1'b0"),
    ("false_to_true", r"1'b0", "1'b1"),
    ("drop_not", r"!(?![=])(?=[A-Za-z_(])", ""),
    ("add_to_sub", r"(?<=[\w)\]] )\+(?= [\w(])", "-"),
    ("sub_to_add", r"(?<=[\w)\]] )-(?= [\w(])", "+"),
    ("shift_right_to_left", r"(?<![>])>>(?![>=])", "<<"),
    ("shift_left_to_right", r"(?<![<])<<(?![<=])", ">>"),
    ("bit_and_to_or", r"(?<=[\w)\]] )&(?= [\w(])", "|"),
    ("bit_or_to_and", r"(?<=[\w)\]] )\|(?= [\w(])", "&"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|enable|en|busy|done|start|count|pending|"
                     r"commit|bank|full|empty)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|assert|assume|cover|a_\w+\s*:|import|module|endmodule|"
                  r"input|output|parameter|localparam|typedef|logic|function|task)|rst_n|\$display")


def rtl_files():
    """Unit RTL, without simulation models and generated tables."""
    files = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        relative = path.relative_to(ROOT)
        if relative.parts[1] == "sim":
            continue
        first = path.read_text().splitlines()[:1]
        if first and "Generated" in first[0]:
            continue
        files.append(relative)
    return files


def unit_of(relative):
    """The unit is the file list in the file's folder that names the file."""
    for flist in sorted((ROOT / relative.parent).glob("*.f")):
        if str(relative) in flist.read_text().split():
            return flist.stem.removeprefix("dr_")
    return relative.parent.name


def known_tests():
    result = subprocess.run(["make", "--no-print-directory", "-s", "list-tests"], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def test_for(relative, unit, tests):
    """Prefer a test named after the module, then one named after the unit or folder."""
    stem = relative.stem.removeprefix("dr_")
    keys = [stem, unit, relative.parent.name]
    if relative.parent.name == "common":
        keys = [stem, stem.split("_")[0], "common"]
    for key in keys:
        for test in tests:
            if key in test:
                return test
    return ""


def candidate_lines(units=None, files=None):
    """Lines an operator applies to, outside assertion blocks."""
    control = []
    datapath = []
    for relative in rtl_files():
        if units and unit_of(relative) not in units:
            continue
        if files and not any(fnmatch.fnmatch(str(relative), pattern) for pattern in files):
            continue
        checks = False
        for number, text in enumerate((ROOT / relative).read_text().splitlines(), start=1):
            if text.startswith("`ifndef SYNTHESIS"):
                checks = True
            elif text.startswith("`endif"):
                checks = False
            if checks or not text.strip() or SKIP.search(text):
                continue
            if not any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                continue
            entry = f"{relative}:{number}"
            (control if CONTROL.search(text) else datapath).append(entry)
    return control, datapath


def shuffle(entries, count, seed):
    """shuf with a seeded byte stream, so a draw can be repeated."""
    seed_file = ROOT / "build" / "mutants_seed.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(random.Random(seed).randbytes(1 << 20))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(entries), capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]


def mutate(text, offset):
    """Apply the first operator that matches, starting at a drawn offset."""
    for index in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(offset + index) % len(OPERATORS)]
        new = re.sub(pattern, replacement, text, count=1)
        if new != text:
            return name, new
    return None, text


def draw(arguments):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    tests = known_tests()
    control, datapath = candidate_lines(set(arguments.unit), arguments.file)
    control = [entry for entry in control if tuple(entry.split(":")) not in taken]
    datapath = [entry for entry in datapath if tuple(entry.split(":")) not in taken]
    half = arguments.count // 2
    picked = shuffle(control, half, arguments.seed)
    picked += shuffle(datapath, arguments.count - half, arguments.seed + 1)

    new_rows = []
    for position, entry in enumerate(picked):
        file_name, number = entry.split(":")
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        _, mutated = mutate(text, position + arguments.seed)
        if mutated == text:
            continue
        relative = pathlib.Path(file_name)
        unit = unit_of(relative)
        new_rows.append({
            "id": f"m{next_id:03d}",
            "file": file_name,
            "line": number,
            "old": text.strip(),
            "new": mutated.strip(),
            "unit": unit,
            "test": test_for(relative, unit, tests),
        })
        next_id += 1

    write_header = not TABLE.exists()
    with TABLE.open("a") as table:
        if write_header:
            table.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"appended {len(new_rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


def copy_tree(target):
    """The working tree without .git and the build folders (build, and any
    build_* at the top that BUILD named)."""
    if target.exists():
        shutil.rmtree(target)

    def ignore(folder, names):
        top = pathlib.Path(folder) == ROOT
        return [name for name in names
                if name in (".git", "build") or (top and name.startswith("build_"))]

    shutil.copytree(ROOT, target, ignore=ignore)


def classify(log, return_code, timed_out):
    """Killed only by the test itself: a FAIL line, an assertion or its watchdog."""
    if timed_out:
        return "timeout"
    verdicts = re.findall(r"^\s*(PASS|FAIL)\s*$", log, re.MULTILINE)
    if "Assertion failed" in log or (verdicts and verdicts[-1] == "FAIL"):
        return "killed"
    if return_code == 0 and verdicts and verdicts[-1] == "PASS":
        return "survived"
    return "error"


def run_test(tree, test, limit):
    try:
        result = subprocess.run(["make", "--no-print-directory", f"test-{test}", "BUILD=build"],
                                cwd=tree, capture_output=True, text=True, timeout=limit)
        return result.stdout + result.stderr, result.returncode, False
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"") + (expired.stderr or b"")
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        return output, -1, True


def source_list(tree, relative):
    """Shared files, then the unit list that names the changed file."""
    names = (tree / "rtl/common/common.f").read_text().split()
    for flist in sorted((tree / relative.parent).glob("*.f")):
        listed = flist.read_text().split()
        if str(relative) in listed:
            names += [name for name in listed if name not in names]
    return names


def start_proof(tree, command, limit):
    """Run a prover in a session of its own, so a timeout ends everything it started."""
    process = subprocess.Popen(command, cwd=tree, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True,
                               env=dict(os.environ, TMPDIR="/tmp"), start_new_session=True)
    try:
        log, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        subprocess.run(["pkill", "-KILL", "-s", str(process.pid)], check=False)
        log, _ = process.communicate()
        return log + "\ntimeout\n", None
    return log, process.returncode


def prove_equivalent(tree, row, proof, limit):
    """eqy, or a k-induction miter in sby, on the module before and after the change."""
    names = source_list(tree, pathlib.Path(row["file"]))
    gate = [str(tree / name) for name in names]
    gold = [str(tree / "gold" / name) if name == row["file"] else str(tree / name)
            for name in names]
    # sby runs yosys in a folder of its own, so extra files get absolute paths
    parameters = " ".join(str(tree / word) if (tree / word).is_file() else word
                          for word in proof["parameters"].split())
    fields = dict(top=proof["top"], parameters=parameters, gold=" ".join(gold),
                  gate=" ".join(gate))

    if proof["method"] == "eqy":
        (tree / "equivalent.eqy").write_text(EQY_CONFIG.read_text().format(**fields))
        log, code = start_proof(tree, ["eqy", "-f", "-d", "eqy", "equivalent.eqy"], limit)
        proved = code == 0 and "Successfully proved designs equivalent" in log
        return log, "equivalent" if proved else "error"

    # Registers left out of the correspondence stay free in the induction step
    fields["expose"] = " ".join(["gold/* gate/* %u"] + [
        f"{side}/{name} %d" for name in proof["unmatched"] for side in ("gold", "gate")])
    fields["depth"] = proof["depth"]
    fields["keep"] = ""
    fields["evert"] = ""
    if proof["cut"]:
        modules = " ".join(f"{module}*" for module in proof["cut"])
        fields["keep"] = f"setattr -mod -set keep_hierarchy 1 {modules}"
        fields["evert"] = f"expose -evert {proof['top']}/c:*"
    (tree / "equivalent.sby").write_text(SBY_CONFIG.read_text().format(**fields))
    log, code = start_proof(tree, ["sby", "-f", "-d", "sby", "equivalent.sby"], limit)
    status_file = tree / "sby" / "status"
    status = status_file.read_text().split() if status_file.exists() else []
    proved = code == 0 and status[:1] == ["PASS"] and "successful proof by k-induction" in log
    return log, "equivalent" if proved else "error"


def run_row(row, build, limit, proof):
    tree = build / row["id"]
    copy_tree(tree)
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not row["test"]:
        return "no test"
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    if proof:
        (tree / "gold" / row["file"]).parent.mkdir(parents=True, exist_ok=True)
        shutil.copyfile(target, tree / "gold" / row["file"])
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    if proof:
        log, outcome = prove_equivalent(tree, row, proof, limit)
        (tree / "mutant.log").write_text(log)
        return outcome
    log, return_code, timed_out = run_test(tree, row["test"], limit)
    (tree / "mutant.log").write_text(log)

    # Each tree's build holds a full test build, several hundred MB
    shutil.rmtree(tree / "build", ignore_errors=True)
    return classify(log, return_code, timed_out)


def read_waivers():
    """Survivors waived with a reason, at most two."""
    if not WAIVERS.exists():
        return {}
    waivers = {}
    for line in WAIVERS.read_text().splitlines()[1:]:
        if line.strip():
            identifier, reason = line.split("\t", 1)
            waivers[identifier] = reason
    return waivers


def read_equivalent():
    """Rows proved equivalent instead of tested, with the method, its induction depth,
    registers left unmatched, submodules cut out, the top module and its read_slang
    options."""
    if not EQUIVALENT.exists():
        return {}
    proofs = {}
    for line in EQUIVALENT.read_text().splitlines()[1:]:
        if not line.strip():
            continue
        fields = line.split("\t")
        identifier, method, depth, unmatched, cut, top = fields[:6]
        if method not in ("eqy", "sby"):
            raise SystemExit(f"mutants: row {identifier} has unknown proof method {method}")
        proofs[identifier] = {
            "method": method,
            "depth": depth,
            "unmatched": [] if unmatched == "-" else unmatched.split(","),
            "cut": [] if cut == "-" else cut.split(","),
            "top": top,
            "parameters": " ".join(fields[6:]),
        }
    return proofs


def read_open():
    """Rows still unresolved, each a known issue with its reason."""
    if not OPEN.exists():
        return {}
    rows = [line.split("\t", 1) for line in OPEN.read_text().splitlines()[1:] if line.strip()]
    return {fields[0]: fields[1] for fields in rows}


def share_compiler_cache(build):
    """Point every tree at one ccache folder, the build folder's own when make set none.
    Each tree's make would otherwise keep a cache of its own that no other tree reads."""
    if not shutil.which("ccache"):
        return
    os.environ.setdefault("CCACHE_DIR", str(build.parent / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", os.path.commonpath([ROOT, build]))


def run(arguments):
    if not TABLE.exists():
        print(f"mutants: no table {TABLE.relative_to(ROOT)}")
        return 1
    rows = read_table()
    if arguments.ci_only:
        units = set(CI_UNITS.read_text().split()) if CI_UNITS.exists() else set()
        rows = [row for row in rows if row["unit"] in units]
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    if not rows:
        print("mutants: no rows selected, nothing was run")
        return 1
    waivers = read_waivers()
    equivalent = read_equivalent()
    open_rows = read_open()
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most two are allowed")
        return 1

    build = pathlib.Path(arguments.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    share_compiler_cache(build)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_row, row, build, arguments.timeout,
                               equivalent.get(row["id"])): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcomes[row["id"]] = future.result()
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcomes[row['id']]}",
                  flush=True)

    killed = 0
    proved = 0
    waived = 0
    known = 0
    print()
    for row in rows:
        outcome = outcomes[row["id"]]
        if outcome == "killed":
            killed += 1
        elif outcome == "equivalent":
            proved += 1
        elif outcome == "survived" and row["id"] in waivers:
            waived += 1
            outcome = "waived"
        elif row["id"] in open_rows:
            known += 1
            outcome = "open"
        print(f"  {outcome:10s} {row['id']} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}")
        if outcome == "waived":
            print(f"             reason: {waivers[row['id']]}")
        if outcome == "open":
            print(f"             known issue: {open_rows[row['id']]}")
    missed = len(rows) - killed - proved - waived - known
    print(f"{killed} killed, {proved} equivalent, {waived} waived, {known} open (known issues), "
          f"{missed} not killed")
    return 0 if missed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--unit", action="append", default=[],
                             help="draw only from these units, for units that join later")
    draw_parser.add_argument("--file", action="append", default=[],
                             help="draw only from files matching these patterns, for a unit "
                                  "that shares its folder list with older files")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--ci-only", action="store_true")
    # A row rebuilds a top-level binary before its test, which takes over ten
    # minutes for an eight-path build on a loaded two-core machine. The jobs
    # follow the cores this process may use, not the cores of the machine.
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    run_parser.add_argument("ids", nargs="*")
    arguments = parser.parse_args()
    return draw(arguments) if arguments.command == "draw" else run(arguments)


if __name__ == "__main__":
    sys.exit(main())
