#!/usr/bin/env python3
"""Count the RAM macros of each unit from the slang elaboration with JH_ASAP7_MACROS.

  ram_macros.py [--build BUILD_LARGE|BUILD_SMALL ...] [--top N]

The shape, rows and columns of every RAM wrapper instance are read from the
elaborated wrapper itself, so the count follows whatever the wrapper picks. An
instance without macros is counted as flops. Macro areas are the footprints in
the ASAP7 LEF files under $FLOW_HOME. It exits non-zero when a build exceeds the
macro budget or falls below the fill target.
"""

import argparse
import collections
import functools
import json
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BUILD = Path(os.environ.get("JH_BUILD", ROOT / "build"))
WRAPPERS = ("jh_ram_sp", "jh_ram_1r1w")
MACRO_BUDGET = 400
FILL_TARGET = 0.60


@functools.lru_cache(maxsize=None)
def lef_area(shape):
    """Footprint of one macro in square microns, from its LEF file."""
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise SystemExit("[macros] FLOW_HOME is not set, so the macro LEF files cannot be read")
    path = Path(flow) / "platforms" / "asap7" / "lef" / f"{shape}.lef"
    if not path.is_file():
        raise SystemExit(f"[macros] no LEF file for {shape} at {path}")
    match = re.search(rf"MACRO\s+{shape}\b.*?\bSIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;",
                      path.read_text(), re.S)
    if not match:
        raise SystemExit(f"[macros] no SIZE of {shape} in {path}")
    return float(match.group(1)) * float(match.group(2))


def value(text):
    """Integer of a slang constant such as 32'd143 or 1'b1."""
    match = re.fullmatch(r"(?:\d+)?'s?([bdh])([0-9a-fA-F_]+)", text)
    if not match:
        raise ValueError(f"cannot read the constant {text!r}")
    return int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(1)])


def elaborate(build):
    """Dump the AST of jh_rdc in one build and return it."""
    files = [line.strip() for line in (ROOT / "rtl" / "jh_rdc.f").read_text().splitlines()
             if line.strip() and not line.startswith("//")]
    out = BUILD / "macros" / f"ast_{build}.json"
    out.parent.mkdir(parents=True, exist_ok=True)
    # The macros themselves are not in the file list, so leave them unresolved
    command = ["slang", "-q", "-Irtl", "-D", "JH_ASAP7_MACROS", "--ignore-unknown-modules",
               *files, "--top", "jh_rdc", "-G", f"jh_rdc.BUILD=jh_pkg::{build}",
               "--ast-json", str(out)]
    subprocess.run(command, cwd=ROOT, check=True)
    return json.loads(out.read_text())


def members(node, kind):
    return {m["name"]: m.get("value") for m in node.get("members", []) if m.get("kind") == kind}


def collect(ast):
    """One record per RAM wrapper instance, with the shape that its g_macro block chose."""
    bodies = {}

    def index(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                bodies[str(node["addr"])] = node
            for child in node.values():
                if isinstance(child, (dict, list)):
                    index(child)
        elif isinstance(node, list):
            for child in node:
                index(child)

    def macro_block(body):
        for member in body.get("members", []):
            if member.get("kind") == "GenerateBlock" and member.get("name") == "g_macro":
                return None if member.get("isUninstantiated") else member
        return None

    def shape_name(body, block):
        for member in block.get("members", []):
            if member.get("kind") == "GenerateBlockArray":
                text = json.dumps(member)
                found = set(re.findall(r'"(fake(?:ram7|regfile)_\d+x\d+)"', text))
                if len(found) == 1:
                    return found.pop()
        raise ValueError(f"no macro instance under the g_macro block of {body.get('name')}")

    records = []

    def walk(node, path):
        if isinstance(node, dict):
            kind = node.get("kind")
            if kind == "Instance":
                path = f"{path}.{node['name']}" if path else node["name"]
                body = node.get("body", {})
                if isinstance(body, str):
                    body = bodies[body.split()[0]]
                if body.get("name") in WRAPPERS:
                    parameters = members(body, "Parameter")
                    record = {"path": path, "wrapper": body["name"],
                              "words": value(parameters["WORDS"]),
                              "width": value(parameters["WIDTH"]), "shape": None,
                              "macros": 0, "macro_bits": 0}
                    block = macro_block(body)
                    if block is not None:
                        local = members(block, "Parameter")
                        rows = value(local["ROWS"])
                        columns = value(local["COLUMNS"])
                        record["shape"] = shape_name(body, block)
                        record["macros"] = rows * columns
                        record["macro_bits"] = (record["macros"] * value(local["MACRO_WORDS"])
                                                * value(local["MACRO_BITS"]))
                    records.append(record)
                    return
                walk(body, path)
                return
            if kind == "GenerateBlock" and node.get("isUninstantiated"):
                return
            if kind in ("GenerateBlock", "GenerateBlockArray") and node.get("name"):
                path = f"{path}.{node['name']}"
            for key, child in node.items():
                if key != "body" and isinstance(child, (dict, list)):
                    walk(child, path)
        elif isinstance(node, list):
            for child in node:
                walk(child, path)

    index(ast)
    walk(ast, "")
    return records


def report(build, records, top):
    """Print the per-unit table and the most wasteful arrays, and return the totals."""
    units = collections.defaultdict(list)
    for record in records:
        units[record["path"].split(".")[1]].append(record)

    print(f"[macros] {build}")
    print(f"  {'unit':10s} {'macros':>6s} {'bits stored':>12s} {'macro bits':>11s} {'fill':>6s}"
          f" {'area um2':>10s} {'flop bits':>10s}  shapes")
    total_macros = total_bits = total_macro_bits = total_flop_bits = 0
    total_area = 0.0
    for unit, rows in sorted(units.items()):
        placed = [r for r in rows if r["shape"]]
        macros = sum(r["macros"] for r in placed)
        bits = sum(r["words"] * r["width"] for r in placed)
        macro_bits = sum(r["macro_bits"] for r in placed)
        area = sum(r["macros"] * lef_area(r["shape"]) for r in placed)
        flop_bits = sum(r["words"] * r["width"] for r in rows if not r["shape"])
        shapes = collections.Counter()
        for record in placed:
            shapes[record["shape"]] += record["macros"]
        shape_text = ", ".join(f"{count} {name}" for name, count in shapes.most_common())
        fill = f"{100 * bits / macro_bits:5.1f}%" if macro_bits else "    -"
        print(f"  {unit:10s} {macros:6d} {bits:12,d} {macro_bits:11,d} {fill:>6s}"
              f" {area:10,.0f} {flop_bits:10,d}  {shape_text}")
        total_macros += macros
        total_bits += bits
        total_macro_bits += macro_bits
        total_area += area
        total_flop_bits += flop_bits
    fill = total_bits / total_macro_bits if total_macro_bits else 0.0
    print(f"  {'total':10s} {total_macros:6d} {total_bits:12,d} {total_macro_bits:11,d}"
          f" {100 * fill:5.1f}% {total_area:10,.0f} {total_flop_bits:10,d}")

    # Group the instances of one array, then rank the arrays by unused macro bits
    arrays = collections.defaultdict(list)
    for record in records:
        if record["shape"]:
            key = (re.sub(r"\[\d+\]", "[]", record["path"]), record["words"], record["width"])
            arrays[key].append(record)
    ranked = sorted(arrays.items(),
                    key=lambda item: -sum(r["macro_bits"] - r["words"] * r["width"]
                                          for r in item[1]))
    print(f"  arrays with the most unused macro bits")
    for (path, words, width), rows in ranked[:top]:
        macros = sum(r["macros"] for r in rows)
        unused = sum(r["macro_bits"] - words * width for r in rows)
        print(f"    {len(rows):3d} x {words:5d} x {width:5d}  {rows[0]['shape']:19s}"
              f" {macros:4d} macros {unused:10,d} bits unused  {path}")

    # List the wrapper arrays that are built from flops
    flops = collections.defaultdict(list)
    for record in records:
        if not record["shape"]:
            key = (re.sub(r"\[\d+\]", "[]", record["path"]), record["words"], record["width"])
            flops[key].append(record)
    print(f"  arrays in flops")
    if not flops:
        print(f"    none")
    ranked = sorted(flops.items(), key=lambda item: -len(item[1]) * item[0][1] * item[0][2])
    for (path, words, width), rows in ranked:
        print(f"    {len(rows):3d} x {words:5d} x {width:5d}  {len(rows) * words * width:10,d} bits"
              f"  {path}")
    return total_macros, fill


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", action="append", choices=["BUILD_LARGE", "BUILD_SMALL"])
    parser.add_argument("--top", type=int, default=8)
    args = parser.parse_args()

    failed = False
    for build in args.build or ["BUILD_LARGE", "BUILD_SMALL"]:
        print(f"[macros] elaborating {build}", flush=True)
        records = collect(elaborate(build))
        if not records:
            print(f"[macros] {build}: no RAM wrapper found")
            return 1
        macros, fill = report(build, records, args.top)
        if macros > MACRO_BUDGET or fill < FILL_TARGET:
            print(f"[macros] {build} misses the target of at most {MACRO_BUDGET} macros"
                  f" with {100 * FILL_TARGET:.0f} % of macro bits used")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
