#!/usr/bin/env python3
"""Synthesis and timing summary for make synth."""

import argparse
import re
import sys
from collections import defaultdict

SECTION = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+(\S+)\s+cells$")
CELL_TYPE = re.compile(r"^\s+(\d+)\s+(\S+)\s{3}(\S+)$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s{3}(\S+)$")
TOP_AREA = re.compile(r"^\s*Chip area for top module '\\?(.+)': ([\d.]+)$")
MODULE_AREA = re.compile(r"^\s*Chip area for module '\\?(.+)': ([\d.]+)$")
WNS = re.compile(r"^wns max (\S+)$")
TNS = re.compile(r"^tns max (\S+)$")
WORST = re.compile(r"^worst slack max (\S+)$")
PIN_ROW = re.compile(r"^\s+(?:(\d+)\s+)?(-?\d+\.\d+)\s+(-?\d+\.\d+) [v^] (\S+)( \(\S+\))?$")


def fail(msg):
    print(f"synth: FAILED, {msg}")
    sys.exit(1)


def parse_stat(path, macro_prefixes):
    """Return per-module local cells, area, macros and submodule counts."""
    modules = {}
    current = None
    top = None
    top_area = None
    in_sub = False
    with open(path) as f:
        for line in f:
            line = line.rstrip("\n")
            m = SECTION.match(line)
            if m:
                name = m.group(1).lstrip("\\")
                if name == "design hierarchy":
                    current = None
                else:
                    current = {"cells": 0, "area": 0.0, "macros": 0, "subs": {}}
                    modules[name] = current
                in_sub = False
                continue
            m = TOP_AREA.match(line)
            if m:
                top, top_area = m.group(1), float(m.group(2))
                continue
            m = MODULE_AREA.match(line)
            if m and m.group(1) in modules:
                modules[m.group(1)]["area"] = float(m.group(2))
                continue
            if current is None:
                continue
            if re.match(r"^\s+\d+\s+-\s+submodules$", line):
                in_sub = True
                continue
            m = SUBMODULE.match(line)
            if m and in_sub:
                current["subs"][m.group(2).lstrip("\\")] = int(m.group(1))
                continue
            m = CELLS.match(line)
            if m:
                current["cells"] = int(m.group(1))
                current["area"] = 0.0 if m.group(2) == "-" else float(m.group(2))
                in_sub = False
                continue
            m = CELL_TYPE.match(line)
            if m and not in_sub:
                if any(m.group(3).startswith(p) for p in macro_prefixes):
                    current["macros"] += int(m.group(1))
    if not modules:
        fail(f"no module statistics in {path}")
    if top is None and len(modules) == 1:
        top = next(iter(modules))
        top_area = modules[top]["area"]
    if top is None:
        fail(f"no top-level area in {path}")
    return modules, top, top_area


def total(modules, name, seen=()):
    """Cells, area and macros of a module with everything below it."""
    if name not in modules:
        fail(f"module {name} is instantiated but has no statistics")
    if name in seen:
        fail(f"module {name} instantiates itself")
    mod = modules[name]
    cells, area, macros = mod["cells"], mod["area"], mod["macros"]
    for sub, count in mod["subs"].items():
        c, a, m = total(modules, sub, seen + (name,))
        cells += count * c
        area += count * a
        macros += count * m
    return cells, area, macros


def unit_of(module_name, top):
    """Top-level instance a uniquified module name belongs to."""
    if module_name == top:
        return "(top glue)"
    path = module_name.split("$", 1)[1] if "$" in module_name else module_name
    parts = path.split(".")
    return parts[1] if len(parts) > 1 else path


def parse_sta(path):
    wns = tns = worst = None
    rows = []
    in_paths = False
    with open(path) as f:
        for line in f:
            line = line.rstrip("\n")
            m = WNS.match(line)
            if m:
                wns = float(m.group(1))
            m = TNS.match(line)
            if m:
                tns = float(m.group(1))
            m = WORST.match(line)
            if m:
                worst = float(m.group(1))
            if line.startswith("sta: worst paths"):
                in_paths = True
                continue
            if line.startswith("sta: done"):
                in_paths = False
            if in_paths and not line.startswith(("Startpoint", "---")) and line.strip():
                tokens = line.split()
                cut = next((i for i, t in enumerate(tokens[:-1]) if t.startswith("(")), None)
                try:
                    slack = float(tokens[-1])
                except ValueError:
                    slack = None
                if cut is None or slack is None or cut + 2 > len(tokens) - 1:
                    fail(f"unparsed path line in {path}: {line}")
                start = " ".join(tokens[:cut + 1])
                end = " ".join(tokens[cut + 1:-1])
                rows.append((start, end, slack))
    if wns is None or tns is None or worst is None:
        fail(f"no WNS, TNS or worst slack in {path}")
    return wns, tns, worst, rows


def parse_depths(path):
    """Cells between the launch pin and the end pin of each full path."""
    depths = []
    depth = None
    with open(path) as f:
        for line in f:
            if line.startswith("Startpoint:"):
                depth = -1
            elif depth is not None and PIN_ROW.match(line):
                m = PIN_ROW.match(line)
                if m.group(1) is not None:
                    depth += 1
            elif depth is not None and "data arrival time" in line:
                depths.append(max(depth, 0))
                depth = None
    return depths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--sta", required=True)
    parser.add_argument("--paths", required=True)
    parser.add_argument("--macros", default="fakeregfile_ fakeram")
    args = parser.parse_args()
    prefixes = args.macros.split()

    modules, top, top_area = parse_stat(args.stat, prefixes)
    cells, area, macros = total(modules, top)
    if abs(area - top_area) > 0.01 * max(top_area, 1.0):
        fail(f"unit areas add to {area:.1f}, the top reports {top_area:.1f}")

    # sum uniquified modules into their top-level unit
    units = defaultdict(lambda: [0, 0.0, 0])
    for name, mod in modules.items():
        unit = unit_of(name, top)
        units[unit][0] += mod["cells"]
        units[unit][1] += mod["area"]
        units[unit][2] += mod["macros"]

    print("synth: cells and area per unit (area in um^2, macros included)")
    print(f"  {'unit':<16} {'cells':>10} {'area':>12} {'macros':>7}")
    for unit in sorted(units, key=lambda u: -units[u][1]):
        c, a, m = units[unit]
        print(f"  {unit:<16} {c:>10} {a:>12.1f} {m:>7}")
    print(f"  {'total':<16} {cells:>10} {area:>12.1f} {macros:>7}")

    wns, tns, worst, rows = parse_sta(args.sta)
    depths = parse_depths(args.paths)
    if not rows:
        fail("no paths in the timing report")
    if len(depths) != len(rows):
        fail(f"{len(rows)} summary paths but {len(depths)} full paths")
    print(f"synth: WNS {wns:.1f} ps, TNS {tns:.1f} ps, worst slack {worst:.1f} ps "
          "at 450 MHz, slow corner")
    print(f"synth: {len(rows)} worst paths (slack ps, logic depth, start, end)")
    for (start, end, slack), depth in zip(rows, depths):
        print(f"  {slack:>9.1f} {depth:>4}  {start}  ->  {end}")
    print("synth: done")


if __name__ == "__main__":
    main()
