#!/usr/bin/env python3
"""RTL coverage from the runs of `make test COVERAGE=1`.

Merges every coverage file under $JH_BUILD/coverage with verilator_coverage, keeps the
files under rtl/, applies the exclusions of dv/coverage_exclusions.tsv and prints the line
and branch figures per unit and in all against the 90 % target. Then prints the hit count
of every cover point of the RTL and of the test plan, doc/verification.rst.

Exit status: 0 when every unit and both totals meet the target and every cover point was
hit, 1 when a unit or a total is short or a cover point was never hit, 2 when the check cannot run (no data, a
tool missing, an entry it cannot parse, an exclusion that names no line, or a cover point
of the test plan that the data does not hold).
"""

import csv
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BUILD = Path(os.environ.get("JH_BUILD", ROOT / "build"))
DATA = BUILD / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
PLAN = ROOT / "doc" / "verification.rst"
TARGET = 90.0


def fail(message):
    print(f"[coverage] cannot run: {message}", flush=True)
    sys.exit(2)


def merge():
    """Merge every run's counts into one lcov file and return its path."""
    files = sorted(DATA.glob("*.dat"))
    if not files:
        fail(f"no coverage data in {DATA}; run `make test COVERAGE=1` first")
    info = BUILD / "coverage.info"
    print(f"[coverage] merging {len(files)} runs", flush=True)
    try:
        result = subprocess.run(["verilator_coverage", "--write-info", str(info)] +
                                [str(f) for f in files], capture_output=True, text=True)
    except FileNotFoundError:
        fail("verilator_coverage is not installed")
    if result.returncode != 0 or not info.is_file():
        fail(f"verilator_coverage failed:\n{result.stderr[-2000:]}")
    return info


def parse(info):
    """Return {file: (lines {line: hits}, branches {(line, index): hits})} for rtl/ files."""
    records = {}
    current = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            path = Path(text[3:])
            if not path.is_absolute():
                path = (ROOT / path).resolve()
            try:
                name = str(path.resolve().relative_to(ROOT))
            except ValueError:
                name = None
            current = None
            if name and name.startswith("rtl/"):
                current = records.setdefault(name, ({}, {}))
        elif text.startswith("DA:"):
            if current is not None:
                line, hits = text[3:].split(",")[:2]
                current[0][int(line)] = max(current[0].get(int(line), 0), int(hits))
        elif text.startswith("BRDA:"):
            if current is not None:
                line, block, branch, hits = text[5:].split(",")
                key = (int(line), f"{block},{branch}")
                hits = 0 if hits == "-" else int(hits)
                current[1][key] = max(current[1].get(key, 0), hits)
        elif text in ("TN:verilator_coverage", "end_of_record") or \
                re.match(r"^(BRF|BRH|LF|LH):\d+$", text):
            pass
        else:
            fail(f"unparsed line in {info}: {text}")
    if not records:
        fail("the merged data names no file under rtl/")
    return records


def cover_points():
    """Sum each cover property's hits over every run: ({"module.name": hits}, {(file, line)})."""
    points = defaultdict(int)
    places = set()
    for data in sorted(DATA.glob("*.dat")):
        for text in data.read_text(errors="replace").splitlines():
            if not text.startswith("C '"):
                continue
            key, _, count = text[3:].rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") != "user":
                continue
            path = Path(fields["f"])
            if not path.is_absolute():
                path = ROOT / path
            try:
                name = str(path.resolve().relative_to(ROOT))
            except ValueError:
                continue
            if not name.startswith("rtl/"):
                continue
            # Verilator names a parameterized module jh_x__<parameters>
            module = fields["page"].split("/", 1)[1].split("__", 1)[0]
            point = f"{module}.{fields['o']}"
            points[point] += int(count)
            places.add((name, int(fields["l"])))
    return points, places


def declared_points():
    """Every `JH_COVER of the RTL as "module.name", one module a file."""
    points = set()
    for source in sorted((ROOT / "rtl").glob("*.sv")):
        text = source.read_text()
        module = re.search(r"^module\s+(\w+)", text, re.MULTILINE)
        for name in re.findall(r"`JH_COVER\(\s*(\w+)", text):
            points.add(f"{module.group(1)}.{name}")
    return points


def exclusions():
    """Read the exclusion table: file, first line, last line, reason."""
    rows = []
    with EXCLUSIONS.open() as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if not row["reason"].strip():
                fail(f"exclusion without a reason: {row}")
            rows.append((row["file"], int(row["first"]), int(row["last"]), row["reason"]))
    return rows


def unit_of(name):
    stem = Path(name).stem
    match = re.match(r"jh_([a-z]+)", stem)
    return match.group(1) if match else stem


def main():
    records = parse(merge())
    points, places = cover_points()
    if not PLAN.is_file():
        fail(f"no test plan at {PLAN}")
    planned = set(re.findall(r"``(jh_\w+\.\w+)``", PLAN.read_text()))
    missing = sorted(planned - set(points))
    if missing:
        fail(f"cover points of the test plan not in the data: {', '.join(missing)}")

    # A cover property is not an RTL line
    for name, line in places:
        if name in records:
            records[name][0].pop(line, None)

    for name, first, last, reason in exclusions():
        if name not in records:
            fail(f"exclusion names {name}, which has no coverage data")
        lines, branches = records[name]
        dropped = [line for line in lines if first <= line <= last]
        if not dropped:
            fail(f"exclusion {name}:{first}-{last} covers no counted line")
        for line in dropped:
            del lines[line]
        for key in [key for key in branches if first <= key[0] <= last]:
            del branches[key]
        print(f"[coverage] excluded {name}:{first}-{last}: {reason}")

    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, (lines, branches) in records.items():
        tally = units[unit_of(name)]
        tally[0] += sum(1 for hits in lines.values() if hits)
        tally[1] += len(lines)
        tally[2] += sum(1 for hits in branches.values() if hits)
        tally[3] += len(branches)

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    short_units = []
    for unit in sorted(units):
        tally = units[unit]
        totals = [a + b for a, b in zip(totals, tally)]
        unit_lines = percent(tally[0], tally[1])
        unit_branches = percent(tally[2], tally[3])
        short = unit_lines < TARGET or unit_branches < TARGET
        if short:
            short_units.append(unit)
        print(f"{unit:10} {tally[0]:6}/{tally[1]:<6} {unit_lines:5.1f}% "
              f"{tally[2]:6}/{tally[3]:<6} {unit_branches:5.1f}%{'  under target' if short else ''}")
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    print(f"{'all':10} {totals[0]:6}/{totals[1]:<6} {line_figure:5.1f}% "
          f"{totals[2]:6}/{totals[3]:<6} {branch_figure:5.1f}%")

    # Write the uncovered lines for the reader
    uncovered = BUILD / "coverage_uncovered.txt"
    with uncovered.open("w") as handle:
        for name in sorted(records):
            lines, branches = records[name]
            missed = sorted(line for line, hits in lines.items() if not hits)
            if missed:
                handle.write(f"{name}: {' '.join(map(str, missed))}\n")
    print(f"[coverage] uncovered lines listed in {uncovered}")

    # Cover points, those of the RTL that no run built counted as never hit
    print(f"{'cover point':60} {'hits':>10}")
    counts = dict(points)
    counts.update({point: 0 for point in declared_points() if point not in points})
    for point in sorted(counts):
        mark = " (test plan)" if point in planned else ""
        print(f"{point:60} {counts[point]:10}{mark}")
    never = sorted(point for point, hits in counts.items() if not hits)
    print(f"[coverage] {len(counts) - len(never)} of {len(counts)} cover points hit, "
          f"{len(planned)} named in the test plan")
    for point in never:
        print(f"[coverage] never hit: {point}{' (not built by any run)' if point not in points else ''}")

    for unit in short_units:
        print(f"[coverage] unit under the {TARGET:.0f} % target: jh_{unit}")
    met = line_figure >= TARGET and branch_figure >= TARGET and not short_units
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}%, target {TARGET:.0f}%"
          f" {'met' if met else 'not met'}, {len(short_units)} units under it,"
          f" {len(never)} cover points never hit")
    return 0 if met and not never else 1


if __name__ == "__main__":
    sys.exit(main())
