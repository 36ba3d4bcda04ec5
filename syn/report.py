#!/usr/bin/env python3
"""Synthesis and timing summary for make synth."""

import argparse
import re
import sys

SECTION = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+(\S+)\s+cells$")
CELL_TYPE = re.compile(r"^\s+(\d+)\s+(\S+)\s{3}(\S+)$")
MODULE_AREA = re.compile(r"^\s*Chip area for (?:top )?module '\\?(.+)': ([\d.]+)$")
WNS = re.compile(r"^wns max (\S+)$")
TNS = re.compile(r"^tns max (\S+)$")
WORST = re.compile(r"^worst slack max (\S+)$")
BUFFERED_AREA = re.compile(r"^Design area ([\d.]+) um\^2")
PIN_ROW = re.compile(r"^\s+(?:(\d+)\s+)?(-?\d+\.\d+)\s+(-?\d+\.\d+) [v^] (\S+)( \(\S+\))?$")


def fail(msg):
    print(f"synth: FAILED, {msg}")
    sys.exit(1)


def parse_stat(path, module, macro_prefixes, units):
    """Cells, area and macros of one flat module, and the units it instantiates."""
    cells = area = None
    macros = 0
    instances = {}
    current = None
    with open(path) as f:
        for line in f:
            line = line.rstrip("\n")
            m = SECTION.match(line)
            if m:
                current = m.group(1).lstrip("\\")
                continue
            m = MODULE_AREA.match(line)
            if m and m.group(1) == module:
                area = float(m.group(2))
                continue
            if current != module:
                continue
            m = CELLS.match(line)
            if m:
                cells = int(m.group(1))
                continue
            m = CELL_TYPE.match(line)
            if m:
                kind = m.group(3).lstrip("\\")
                if any(kind.startswith(p) for p in macro_prefixes):
                    macros += int(m.group(1))
                if kind in units:
                    instances[kind] = int(m.group(1))
    if cells is None or area is None:
        fail(f"no cell count or area for {module} in {path}")
    return cells, area, macros, instances


def parse_repair(path):
    """Area and worst slack of one unit after buffering, timed alone."""
    area = slack = None
    after = False
    try:
        with open(path) as f:
            for line in f:
                if line.startswith("repair: ") and "after buffering" in line:
                    after = True
                m = BUFFERED_AREA.match(line)
                if m:
                    area = float(m.group(1))
                m = WORST.match(line.rstrip("\n"))
                if m and after and slack is None:
                    slack = float(m.group(1))
    except FileNotFoundError:
        pass
    return area, slack


def parse_sta(path):
    wns = tns = worst = None
    worst_rows = []
    crossings = {}
    entries = {}
    resets = {}
    unregistered = []
    setup_lines = None
    memory = []
    section = None
    source = None
    with open(path) as f:
        for line in f:
            line = line.rstrip("\n")
            for pattern, name in ((WNS, "wns"), (TNS, "tns"), (WORST, "worst")):
                m = pattern.match(line)
                if m:
                    if name == "wns":
                        wns = float(m.group(1))
                    elif name == "tns":
                        tns = float(m.group(1))
                    else:
                        worst = float(m.group(1))
            if line.startswith("sta: memory "):
                memory.append(line[len("sta: memory "):])
                continue
            if line.startswith("sta: "):
                section = line[5:]
                if section.startswith("crossing from "):
                    source = crossings.setdefault(section[len("crossing from "):], [])
                    section = "crossing"
                elif section.startswith("crossing into "):
                    source = entries.setdefault(section[len("crossing into "):], [])
                    section = "crossing"
                elif section.startswith("reset into "):
                    source = resets.setdefault(section[len("reset into "):], [])
                    section = "crossing"
                elif section == "check_setup":
                    setup_lines = []
                continue
            if not line.strip() or line.startswith(("Startpoint", "---")):
                continue
            if section == "check_setup":
                if not line.startswith("check_setup "):
                    fail(f"unparsed line in {path}: {line}")
                setup_lines.append(line[len("check_setup "):])
            elif section == "worst paths":
                worst_rows.append(parse_summary(line, path))
            elif section == "crossing":
                if line.startswith("No paths found"):
                    continue
                source.append(parse_summary(line, path))
            elif section == "unregistered unit outputs":
                tokens = line.split()
                if len(tokens) != 3 or tokens[0] != "unregistered":
                    fail(f"unparsed line in {path}: {line}")
                unregistered.append((tokens[1], tokens[2]))
    if wns is None or tns is None or worst is None:
        fail(f"no WNS, TNS or worst slack in {path}")
    if setup_lines is None:
        fail(f"no check_setup section in {path}")
    if section != "done":
        fail(f"timing report {path} ends early")
    return (wns, tns, worst, worst_rows, crossings, entries, resets, unregistered, setup_lines,
            memory)


def parse_summary(line, path):
    tokens = line.split()
    cut = next((i for i, t in enumerate(tokens[:-1]) if t.startswith("(")), None)
    try:
        slack = float(tokens[-1])
    except ValueError:
        slack = None
    if cut is None or slack is None or cut + 2 > len(tokens) - 1:
        fail(f"unparsed path line in {path}: {line}")
    return " ".join(tokens[:cut + 1]), " ".join(tokens[cut + 1:-1]), slack


def parse_depths(path):
    """Cells between the launch pin and the end pin of each full path."""
    depths = []
    depth = None
    with open(path) as f:
        for line in f:
            if line.startswith("Startpoint:"):
                depth = -1
            elif depth is not None and PIN_ROW.match(line):
                if PIN_ROW.match(line).group(1) is not None:
                    depth += 1
            elif depth is not None and "data arrival time" in line:
                depths.append(max(depth, 0))
                depth = None
    return depths


def unit_of(point):
    """Top-level instance of a start or end point, or the port."""
    name = point.split(" (")[0]
    return name.split("/")[0] if "/" in name else "(port)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", required=True,
                        help="name=stat=netlist=seconds=repair log for the glue and every unit")
    parser.add_argument("--sta", required=True)
    parser.add_argument("--paths", required=True)
    parser.add_argument("--macros", default="fakeregfile_ fakeram")
    args = parser.parse_args()
    prefixes = args.macros.split()

    runs = []
    for spec in args.units:
        parts = spec.split("=")
        if len(parts) != 5:
            fail(f"bad unit argument {spec}")
        runs.append(parts)
    names = {name for name, _, _, _, _ in runs}

    # read every unit, then weigh it by its instances under the glue
    stats = {}
    for name, stat, _, seconds, repair in runs:
        stats[name] = parse_stat(stat, name, prefixes, names) + (seconds, parse_repair(repair))
    glue = runs[0][0]
    count = {glue: 1}
    parent = {}
    todo = [glue]
    while todo:
        name = todo.pop()
        for kind, n in stats[name][3].items():
            count[kind] = count.get(kind, 0) + count[name] * n
            parent[kind] = name
            todo.append(kind)
    for name in names:
        if name not in count:
            fail(f"{name} is not instantiated under {glue}")

    print("synth: cells and area per unit (area in um^2, macros included; buffered area and "
          "worst slack alone in ps after repair_design)")
    print(f"  {'unit':<15} {'inst':>4} {'cells':>9} {'area':>11} {'macros':>6} {'synth s':>8} "
          f"{'buf area':>11} {'alone':>8}")
    total_cells = total_area = total_macros = total_buffered = 0
    for name, _, _, _, _ in sorted(runs, key=lambda r: -stats[r[0]][1] * count[r[0]]):
        cells, area, macros, _, seconds, (buffered, alone) = stats[name]
        n = count[name]
        # black-box instances are counted in their own rows
        cells -= sum(stats[name][3].values())
        total_cells += n * cells
        total_area += n * area
        total_macros += n * macros
        # a lane's buffered area is already in its unit's flat netlist
        if parent.get(name, glue) == glue:
            total_buffered += n * (buffered if buffered is not None else area)
        buffered_text = f"{buffered:.1f}" if buffered is not None else "-"
        alone_text = f"{alone:.1f}" if alone is not None else "-"
        print(f"  {name:<15} {n:>4} {cells:>9} {area:>11.1f} {macros:>6} {seconds:>8} "
              f"{buffered_text:>11} {alone_text:>8}")
    print(f"  {'total':<15} {'':>4} {total_cells:>9} {total_area:>11.1f} {total_macros:>6} "
          f"{'':>8} {total_buffered:>11.1f}")

    (wns, tns, worst, rows, crossings, entries, resets, unregistered, setup_lines,
     memory) = parse_sta(args.sta)
    print("synth: OpenSTA memory " + ", ".join(memory))
    depths = parse_depths(args.paths)
    if not rows:
        fail("no paths in the timing report")
    if len(depths) != len(rows):
        fail(f"{len(rows)} summary paths but {len(depths)} full paths")
    print(f"synth: WNS {wns:.1f} ps, TNS {tns:.1f} ps, worst slack {worst:.1f} ps "
          "at 450 MHz, slow corner")
    print(f"synth: {len(rows)} worst paths (slack ps, logic depth, start, end, * crosses units)")
    for (start, end, slack), depth in zip(rows, depths):
        mark = "*" if unit_of(start) != unit_of(end) else " "
        print(f"  {slack:>9.1f} {depth:>4} {mark} {start}  ->  {end}")

    for title, table, empty in (("out of", crossings, "timed path leaves"),
                                ("into", entries, "timed path enters"),
                                ("from the reset into", resets, "timed reset path enters")):
        print(f"synth: worst path {title} each unit (slack ps, start, end)")
        for unit, paths in table.items():
            if not paths:
                print(f"  {unit}: no {empty} it")
            for start, end, slack in paths:
                print(f"  {slack:>9.1f}  {start}  ->  {end}")

    print(f"synth: {len(unregistered)} unit output bits not driven from a flop or macro")
    for pin, state in unregistered:
        print(f"  {pin} ({state.replace('_', ' ')})")

    # Any check_setup line fails the run. Its warnings are printed whole and
    # only the first 20 of the pins they list.
    warnings = [line for line in setup_lines if line.startswith("Warning:")]
    listed = [line for line in setup_lines if not line.startswith("Warning:")]
    print(f"synth: check_setup gives {len(warnings)} warnings listing {len(listed)} lines")
    for line in warnings:
        print(f"  {line}")
    for line in listed[:20]:
        print(f"    {line}")
    if setup_lines:
        fail(f"check_setup gives {len(setup_lines)} lines")
    print("synth: done")


if __name__ == "__main__":
    main()
