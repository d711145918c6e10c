#!/usr/bin/env python3
"""Mutation testing of the RTL: draw one-line faults, then run each against its test.

  mutants.py draw UNIT [UNIT ...] --count N   add N rows drawn from the named units
  mutants.py run [--unit UNIT] [--id ID ...]  apply each enabled (or named) row to a copy and
                                              run its test
  mutants.py prove ID                         prove a surviving row equivalent with eqy on the
                                              module of its file
  mutants.py check [--follow]                 find each row's line, and with --follow move
                                              the line number of a row whose text moved

The table dv/mutants.tsv holds deliberate test bugs. It is committed before any run,
rows are only added by later draws, and a row leaves it only if it does not build or
its line is gone.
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
    return 1 if failures else 0


def prove(args):
    """Prove one row's mutated module equivalent to the original with eqy."""
    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        print(f"[mutants] no such row: {args.id}")
        return 2
    row = rows[0]
    folder = BUILD / "mutants" / f"{row['id']}-eqy"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    original = ROOT / row["file"]
    lines = original.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        print(f"[mutants] {row['id']}: line {row['line']} does not hold its old text")
        return 2
    lines[index] = lines[index].replace(row["old"], row["new"])
    mutated = folder / original.name
    mutated.write_text("".join(lines))

    # Read the whole file list on both sides, with the mutated copy on the gate side
    listed = [ROOT / line.strip() for line in (ROOT / "rtl" / "jh_rdc.f").read_text().splitlines()
              if line.strip() and not line.startswith("//")]
    top = original.stem
    def read(files):
        names = " ".join(str(f) for f in files)
        return (f"read_slang -D SYNTHESIS --unroll-limit=1000000 -I{ROOT / 'rtl'} {names} --top {top}\n"
                f"prep -top {top}\nmemory_map\nopt_clean\n")
    gate_files = [mutated if f == original else f for f in listed]
    (folder / "mutant.eqy").write_text(
        f"[gold]\n{read(listed)}\n[gate]\n{read(gate_files)}\n"
        "[strategy sat]\nuse sat\ndepth 2\n")
    print(f"[mutants] {row['id']}: eqy on {top} in {folder}", flush=True)
    try:
        result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=folder, capture_output=True,
                                text=True, timeout=TIMEOUT)
    except FileNotFoundError:
        print("[mutants] eqy is not installed")
        return 2
    except subprocess.TimeoutExpired:
        print(f"[mutants] {row['id']}: eqy timed out")
        return 2
    output = result.stdout + result.stderr
    (folder / "eqy.log").write_text(output)
    proved = result.returncode == 0 and re.search(r"Successfully proved designs equivalent", output)
    print(f"[mutants] {row['id']}: {'equivalent' if proved else 'not proved'} (eqy exit "
          f"{result.returncode})")
    return 0 if proved else 1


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
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "moved", time.monotonic() - start
    lines[index] = lines[index].replace(row["old"], row["new"])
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
    if args.id:
        rows = [row for row in read_table() if row["id"] in args.id]
        missing = set(args.id) - {row["id"] for row in rows}
        if missing:
            print(f"[mutants] no such rows: {' '.join(sorted(missing))}")
            return 1
    else:
        rows = [row for row in read_table() if row["enabled"] == "yes"
                and (not args.unit or row["unit"] == args.unit)]
    if not rows:
        print("[mutants] no enabled rows")
        return 1

    # Start the rows of the slowest test files first, so that no core runs a long row alone
    # at the end
    rank = {name: index for index, name in enumerate(conftest.FIRST)}
    rows.sort(key=lambda row: min(rank.get(Path(test).name, len(rank))
                                  for test in row["test"].split()))

    # One row a core, because a row spends most of its time in single-threaded steps
    cores = len(os.sched_getaffinity(0))
    workers = args.workers or cores
    print(f"[mutants] {len(rows)} rows on {workers} workers ({cores} cores)", flush=True)
    if not (BUILD / "sim" / "cache").is_dir():
        print(f"[mutants] no testbench cache in {BUILD}; every testbench is built afresh",
              flush=True)
    killed = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run_one, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            print(f"[mutants] {row['id']} {row['file']}:{row['line']} {row['operator']}: "
                  f"{verdict} ({seconds:.0f} s)", flush=True)
            killed += verdict == "killed"
    print(f"[mutants] {time.monotonic() - start:.0f} s in all", flush=True)
    print(f"mutants: {killed} passed, {len(rows) - killed} failed")
    return 0 if killed == len(rows) else 1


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
    prove_parser.add_argument("id")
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
