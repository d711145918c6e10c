#!/usr/bin/env python3
"""Mutation testing of the RTL: draw one-line faults, then settle each by a test or a proof.

  mutants.py draw UNIT [UNIT ...] --count N   add N rows drawn from the named units
  mutants.py run [--unit UNIT] [--id ID ...]  run each enabled (or named) row: a test row
                                              against its test, a proof row through the
                                              equivalence flow, then the prover controls
  mutants.py prove [ID ...]                   prove the enabled (or named) proof rows and run
                                              the prover controls
  mutants.py check [--follow]                 find each row's line, and with --follow move
                                              the line number of a row whose text moved

The table dv/mutants.tsv holds deliberate test bugs. It is committed before any run,
rows are only added by later draws, and a row leaves it only if it does not build or
the logic of its line is gone from the design. A row whose line moves or changes form
follows it with the same fault. A row whose test column reads "proof" is settled by
proving the module of its file equivalent to the original in every shipped build.
"""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import conftest  # noqa: E402
TABLE = ROOT / "dv" / "mutants.tsv"
BUILD = Path(os.environ.get("JH_BUILD", ROOT / "build"))
TIMEOUT = 3600
PROOF_TIMEOUT = 1200
BUILDS = ["BUILD_LARGE", "BUILD_SMALL"]
WAIVERS_ALLOWED = 2

# Signs that a test could not run at all, which never counts as a kill
BROKEN = re.compile(r"ModuleNotFoundError|INTERNALERROR|ERROR: (file or directory )?not found|"
                    r"no tests ran|No such file or directory: '(verilator|sby|yosys|slang|cc)'")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "enabled",
          "note"]
SEED = 20261220

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("ge_to_gt", r"(?<=\s)>=(?=\s)", ">"),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("xor_to_or", r"(?<=\s)\^(?=\s)", "|"),
    ("and_to_xor", r"(?<=\s)&(?=\s)", "^"),
    ("drop_not", r"!(?=[a-z(])", ""),
    ("drop_invert", r"~(?=[a-z(])", ""),
    ("negate_if", r"if \((.*)\) begin", r"if (!(\1)) begin"),
]
CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|busy|owner|start|done|stop|count|last|first)\w*")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|jh_\w+_t\s)")


def settled_by(row):
    """Name how a row is settled: by its test, or by a proof of equivalence."""
    return "proof" if row["test"] == "proof" else "test"


def unit_files(unit):
    """Return the RTL files of one unit."""
    return sorted(p for p in (ROOT / "rtl").glob(f"jh_{unit}*.sv")
                  if "_pkg" not in p.name)


def mutate(line):
    """Return the first operator that changes the line, with the new text."""
    for name, pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, line, count=1)
        if count and new != line:
            return name, new
    return None, None


def candidates(unit):
    """List every line of a unit that an operator can change."""
    rows = []
    for path in unit_files(unit):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.match(text) or not text.strip():
                continue
            operator, new = mutate(text)
            if operator:
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                rows.append((str(path.relative_to(ROOT)), number, kind, operator, text, new))
    return rows


def shuf(lines, count, seed):
    """Draw lines with shuf, fed a fixed random source."""
    source = random.Random(seed).randbytes(1 << 16)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=/dev/stdin",
                             "-e"] + lines, input=source, capture_output=True, check=True)
    return result.stdout.decode().splitlines()


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = {"control": [], "data": []}
    for unit in args.units:
        for entry in candidates(unit):
            if (entry[0], str(entry[1])) not in taken:
                pool[entry[2]].append(f"{unit}|{entry[0]}|{entry[1]}")
    wanted = {"control": args.count - args.count // 2, "data": args.count // 2}
    for kind in ("control", "data"):
        for key in shuf(pool[kind], wanted[kind], SEED + len(rows)):
            unit, path, number = key.split("|")
            text = (ROOT / path).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            number_next = max(int(row["id"][1:]) for row in rows) + 1 if rows else 1
            rows.append({"id": f"M{number_next:03d}", "unit": unit, "file": path,
                         "line": number, "kind": kind, "operator": operator,
                         "old": text.strip(), "new": new.strip(),
                         "test": f"dv/tests/test_{unit}.py", "enabled": "no", "note": ""})
            print(f"[draw] {rows[-1]['id']} {path}:{number} {operator}", flush=True)
    write_table(rows)


def check(args):
    """Report every row whose line no longer holds its old text, and follow it if asked."""
    rows = read_table()
    failures = 0
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines()
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            continue
        found = [number for number, text in enumerate(lines, start=1) if text.strip() == row["old"]]
        if args.follow and found:
            nearest = min(found, key=lambda number: abs(number - int(row["line"])))
            print(f"[mutants] {row['id']} {row['file']}: line {row['line']} moved to {nearest}")
            row["line"] = str(nearest)
        else:
            print(f"[mutants] {row['id']} {row['file']}:{row['line']} does not hold its old text"
                  f" ({len(found)} other lines do)")
            failures += 1
    if args.follow:
        write_table(rows)
    print(f"[mutants] {len(rows) - failures} of {len(rows)} rows found")

    # A row of the operator list must hold that operator's fault and no other
    operators = {name: (pattern, replacement) for name, pattern, replacement in OPERATORS}
    for row in rows:
        if row["operator"] in operators:
            pattern, replacement = operators[row["operator"]]
            if re.sub(pattern, replacement, row["old"], count=1) != row["new"]:
                print(f"[mutants] {row['id']}: new text is not {row['operator']} of the old text")
                failures += 1
        elif row["new"] == row["old"]:
            print(f"[mutants] {row['id']}: new text equals the old text")
            failures += 1
        if row["enabled"] not in ("yes", "no", "waived"):
            print(f"[mutants] {row['id']}: enabled is {row['enabled']!r}, not yes, no or waived")
            failures += 1
    waived = [row["id"] for row in rows if row["enabled"] == "waived"]
    if len(waived) > WAIVERS_ALLOWED:
        print(f"[mutants] {len(waived)} rows waived ({' '.join(waived)}), at most "
              f"{WAIVERS_ALLOWED} allowed")
        failures += 1
    return 1 if failures else 0


def mutated_lines(row, source):
    """Return the lines of a file with the row's fault applied, or None if its line moved."""
    lines = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"])
    return lines


def instances():
    """Map every RTL module to the modules it instantiates."""
    children = {}
    for path in (ROOT / "rtl").glob("jh_*.sv"):
        text = path.read_text()
        names = re.findall(r"^module\s+(\w+)", text, re.M)
        if names:
            children[names[0]] = set(re.findall(r"^\s*(jh_\w+)\s*(?:#\s*\(|\bu_\w+)", text, re.M))
    return children


def ancestors(target, children):
    """Return the modules on every instance path from jh_rdc down to the target."""
    keep = set()

    def walk(module):
        found = module == target
        for child in children.get(module, ()):
            found |= walk(child)
        if found:
            keep.add(module)
        return found

    walk("jh_rdc")
    return keep


def ports(source):
    """Return the port names declared in a module's header."""
    header = source.read_text().split(");", 1)[0]
    return set(re.findall(r"\b(\w+_n?[io])\b", header))


def elaborate(folder, name, files, build, blackboxes):
    """Elaborate jh_rdc for one build with every module off the target's path black-boxed."""
    command = (f"read_slang --unroll-limit=1000000 -I{ROOT / 'rtl'} "
               + " ".join(str(f) for f in files)
               + f" --top jh_rdc -G jh_rdc.BUILD=jh_pkg::{build} --keep-hierarchy "
               + " ".join(f"--blackboxed-module {module}" for module in sorted(blackboxes))
               + f"; hierarchy -top jh_rdc; write_rtlil {name}.il")
    result = subprocess.run(["yosys", "-q", "-l", f"{name}.log", "-p", command], cwd=folder,
                            capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    if result.returncode != 0:
        return None
    text = (folder / f"{name}.il").read_text()
    return re.findall(r"^module \\(\S+)", text, re.M)


# Equivalence of one elaborated instance of the target module. The instances below it become
# ports (expose -evert), so their inputs must match and their outputs are shared. Registers
# and named nets are matched by name, and the mutated net itself is left out of the match.
EQUIV_SCRIPT = """read_rtlil gold.il
hierarchy -top {variant}
expose -evert
delete A:blackbox
rename {variant} gold
design -stash gold
read_rtlil gate.il
hierarchy -top {variant}
expose -evert
delete A:blackbox
rename {variant} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
async2sync
dffunmap
opt_clean
equiv_make -blacklist unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
"""


def prove_build(row, build):
    """Prove one row's module equivalent to the original in one build; return the verdict."""
    folder = BUILD / "mutants" / f"{row['id']}-proof" / build
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    original = ROOT / row["file"]
    lines = mutated_lines(row, original)
    if lines is None:
        return "moved"
    mutated = folder / original.name
    mutated.write_text("".join(lines))

    # Read the same file list on both sides, with the mutated copy on the gate side
    listed = [ROOT / line.strip() for line in (ROOT / "rtl" / "jh_rdc.f").read_text().splitlines()
              if line.strip() and not line.startswith("//")]
    target = re.search(r"^module\s+(\w+)", original.read_text(), re.M).group(1)
    children = instances()
    path = ancestors(target, children)
    if target not in path:
        return f"{target} is not instantiated under jh_rdc"
    blackboxes = set(children) - path
    try:
        gold = elaborate(folder, "gold", listed, build, blackboxes)
        gate = elaborate(folder, "gate", [mutated if f == original else f for f in listed],
                         build, blackboxes)
    except subprocess.TimeoutExpired:
        return "elaboration timed out"
    if gold is None or gate is None:
        return "elaboration failed"
    variants = [name for name in gold if name == target or name.startswith(target + "$")]
    if not variants or sorted(variants) != sorted(name for name in gate if name in variants):
        return f"no elaborated instance of {target}"

    # Leave the net that the faulty line drives out of the match, unless it is a port
    driven = re.match(r"(?:assign\s+)?([A-Za-z_]\w*)(?:\[[^=]*\])?\s*<?=", row["old"])
    unmatched = {driven.group(1)} - ports(original) if driven else set()
    (folder / "unmatched.txt").write_text("".join(f"{name}\n" for name in unmatched))

    for number, variant in enumerate(variants):
        script = folder / f"equiv_{number}.ys"
        script.write_text(EQUIV_SCRIPT.format(variant="\\" + variant))
        try:
            result = subprocess.run(["yosys", "-q", "-l", f"equiv_{number}.log", "-s",
                                     script.name], cwd=folder, capture_output=True, text=True,
                                    timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            return f"{variant} timed out"
        log = (folder / f"equiv_{number}.log").read_text()
        if result.returncode == 0 and "Equivalence successfully proven!" in log:
            continue
        unproven = re.search(r"ERROR: Found (\d+) unproven \$equiv cells in 'equiv_status", log)
        if unproven:
            return f"not proven equivalent ({unproven.group(1)} unproven nets in {variant})"
        return f"prover error in {variant} (yosys exit {result.returncode})"
    return "proven equivalent"


def prove_row(row):
    """Prove one row in every shipped build; return the row, its verdict and the time taken."""
    start = time.monotonic()
    for build in BUILDS:
        verdict = prove_build(row, build)
        print(f"[mutants] {row['id']} {build}: {verdict} "
              f"({time.monotonic() - start:.0f} s)", flush=True)
        if verdict != "proven equivalent":
            return row, verdict, time.monotonic() - start
    return row, "proven equivalent", time.monotonic() - start


def controls(proof_rows, table):
    """Pick a killed test row for each file of the proof rows, from the file or else its unit.

    The prover must reject every control, so that a flow which passes everything is caught.
    """
    killed = [row for row in table if settled_by(row) == "test" and row["enabled"] == "yes"]
    chosen = {}
    for row in proof_rows:
        same = ([other for other in killed if other["file"] == row["file"]]
                or [other for other in killed if other["unit"] == row["unit"]])
        if not same:
            return None
        pick = min(same, key=lambda other: other["id"])
        chosen[pick["id"]] = pick
    return list(chosen.values())


def control_row(row):
    """Run the prover on a killed row in the first build, which it must not prove."""
    start = time.monotonic()
    verdict = prove_build(row, BUILDS[0])
    rejected = verdict.startswith("not proven")
    return row, ("rejected: " if rejected else "NOT rejected: ") + verdict, \
        time.monotonic() - start


def prove(args):
    table = read_table()
    if args.id:
        rows = [row for row in table if row["id"] in args.id]
        missing = set(args.id) - {row["id"] for row in rows}
        if missing:
            print(f"[mutants] no such rows: {' '.join(sorted(missing))}")
            return 1
    else:
        rows = [row for row in table if settled_by(row) == "proof" and row["enabled"] == "yes"]
    if not rows:
        print("[mutants] no proof rows")
        return 1
    checks = controls(rows, table)
    if checks is None:
        print("[mutants] a proof row has no killed row in its file or unit to check the prover")
        return 1
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.workers or 2) as pool:
        futures = ([pool.submit(prove_row, row) for row in rows]
                   + [pool.submit(control_row, row) for row in checks])
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            print(f"[mutants] {row['id']} {row['file']}:{row['line']} {row['operator']}: "
                  f"{verdict} ({seconds:.0f} s)", flush=True)
            failures += verdict != "proven equivalent" and not verdict.startswith("rejected")
    print(f"[mutants] prove: {len(rows)} rows, {len(checks)} controls, {failures} failed")
    return 1 if failures else 0


def run_one(row):
    """Apply one row to a copy of the tree and run its test; return the verdict."""
    start = time.monotonic()
    folder = BUILD / "mutants" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for part in ("rtl", "dv", "formal", "scripts"):
        if (ROOT / part).exists():
            shutil.copytree(ROOT / part, folder / part,
                            ignore=shutil.ignore_patterns("__pycache__"))
    target = folder / row["file"]
    lines = mutated_lines(row, target)
    if lines is None:
        return row, "moved", time.monotonic() - start
    target.write_text("".join(lines))

    # Testbenches without the mutated line come from the main build's cache. The others are
    # built unoptimised, because a killed mutant usually stops in its first runs.
    environment = {**os.environ, "JH_BUILD": str(folder / "build"),
                   "JH_SHARED_BUILD": str(BUILD), "JH_SIM_CXX": "quick"}

    # Share the main build's numba cache, which the galois models fill on first use
    environment.setdefault("NUMBA_CACHE_DIR", str(BUILD / "numba"))
    tests = row["test"].split()
    command = [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider"] + tests
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                env=environment, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "timed out", time.monotonic() - start
    output = result.stdout + result.stderr
    (folder / "pytest.log").write_text(output)
    if re.search(r"build of \S+ failed", output):
        verdict = "no build"
    elif BROKEN.search(output):
        verdict = "test broken"
    elif result.returncode == 0:
        verdict = "survived"
    elif result.returncode == 1 and re.search(r"\b\d+ (failed|error)", output):
        verdict = "killed"
    else:
        verdict = f"pytest exit {result.returncode}"
    if verdict == "killed":
        shutil.rmtree(folder / "build", ignore_errors=True)
    return row, verdict, time.monotonic() - start


def run(args):
    table = read_table()
    if args.id:
        rows = [row for row in table if row["id"] in args.id]
        missing = set(args.id) - {row["id"] for row in rows}
        if missing:
            print(f"[mutants] no such rows: {' '.join(sorted(missing))}")
            return 1
    else:
        rows = [row for row in table if not args.unit or row["unit"] == args.unit]
    active = [row for row in rows if row["enabled"] == "yes" or args.id]
    if not active:
        print("[mutants] no enabled rows")
        return 1
    tests = [row for row in active if settled_by(row) == "test"]
    proofs = [row for row in active if settled_by(row) == "proof"]
    checks = controls(proofs, table) if proofs else []
    if checks is None:
        print("[mutants] a proof row has no killed row in its file or unit to check the prover")
        return 1

    # Start the rows of the slowest test files first, so that no core runs a long row alone
    # at the end, and the proofs last
    rank = {name: index for index, name in enumerate(conftest.FIRST)}
    tests.sort(key=lambda row: min(rank.get(Path(test.split("::")[0]).name, len(rank))
                                   for test in row["test"].split()))

    # One row a core, because a row spends most of its time in single-threaded steps
    cores = len(os.sched_getaffinity(0))
    workers = args.workers or cores
    print(f"[mutants] {len(tests)} test rows, {len(proofs)} proof rows and {len(checks)} "
          f"prover controls on {workers} workers ({cores} cores)", flush=True)
    if tests and not (BUILD / "sim" / "cache").is_dir():
        print(f"[mutants] no testbench cache in {BUILD}; every testbench is built afresh",
              flush=True)
    verdicts = {}
    control_failures = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = ([pool.submit(run_one, row) for row in tests]
                   + [pool.submit(prove_row, row) for row in proofs]
                   + [pool.submit(control_row, row) for row in checks])
        controlled = {id(future) for future in futures[len(tests) + len(proofs):]}
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            label = "prover control " if id(future) in controlled else ""
            print(f"[mutants] {label}{row['id']} {row['file']}:{row['line']} "
                  f"{row['operator']}: {verdict} ({seconds:.0f} s)", flush=True)
            if id(future) in controlled:
                control_failures += not verdict.startswith("rejected")
            else:
                verdicts[row["id"]] = verdict
    print(f"[mutants] {time.monotonic() - start:.0f} s in all", flush=True)

    # Count every row of the selection, run or not
    killed = sum(verdict == "killed" for verdict in verdicts.values())
    # A prover that fails to reject a killed row proves nothing
    proven = sum(verdict == "proven equivalent" for verdict in verdicts.values()
                 if control_failures == 0)
    waived = sum(row["enabled"] == "waived" and row["id"] not in verdicts for row in rows)
    unsettled = len(rows) - killed - proven - waived
    print(f"mutants: {len(rows)} rows, {killed} killed, {proven} proven equivalent, "
          f"{waived} waived, {unsettled} not settled")
    if control_failures:
        print(f"[mutants] the prover did not reject {control_failures} killed rows, so no "
              "proof row counts as settled")
    return 0 if unsettled == 0 and control_failures == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("units", nargs="+")
    draw_parser.add_argument("--count", type=int, required=True)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--unit")
    run_parser.add_argument("--id", nargs="+", help="rows to run, enabled or not")
    run_parser.add_argument("--workers", type=int, help="rows run at once (default: cores)")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("id", nargs="*", help="proof rows to prove, enabled or not")
    prove_parser.add_argument("--workers", type=int, help="proofs run at once (default: 2)")
    check_parser = sub.add_parser("check")
    check_parser.add_argument("--follow", action="store_true", help="move the rows of moved lines")
    args = parser.parse_args()
    if args.command == "check":
        return check(args)
    if args.command == "prove":
        return prove(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
