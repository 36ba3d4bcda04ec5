#!/usr/bin/env python3
"""Coverage report of the RTL."""

import argparse
import glob
import os
import re
import subprocess
import sys

import known_failures

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BOUND = 90.0
GAPS_SHOWN = 20

POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
HEADER = "# SystemC::Coverage-3"
COVER_ROW = re.compile(r"^\s+\* - ``(c_\w+)``\s*$")
WHOLE_FILE_OFF = re.compile(r'^coverage_off\s+-file\s+"\*?([^"]+)"\s*$')
LINES_OFF = re.compile(r'^coverage_off\s+-file\s+"\*?([^"]+)"\s+-lines\s+(\d+)(?:-(\d+))?\s*$')
QUOTED = re.compile(r"^//\s*`(.+)`\s*$")
WAIVERS = os.path.join("dv", "coverage_waivers.vlt")
SPECIALIZED = re.compile(r"__[A-Za-z0-9_]+$")


class CoverageError(Exception):
    pass


def run(args):
    print("  " + " ".join(args), flush=True)
    done = subprocess.run(args, cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0:
        raise CoverageError(f"{args[0]} failed:\n{done.stdout}{done.stderr}")


def read_points(path):
    """Return (fields, count) for every point of a Verilator coverage file."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1:
                if line != HEADER:
                    raise CoverageError(f"{path}:1: not a Verilator coverage file")
                continue
            match = POINT.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: cannot parse: {line[:80]!r}")
            fields = {}
            for item in match.group("key").split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            if "f" not in fields or "t" not in fields:
                raise CoverageError(f"{path}:{number}: point without file or type")
            points.append((fields, int(match.group("count"))))
    return points


def write_points(path, points):
    with open(path, "w", encoding="latin-1") as handle:
        handle.write(HEADER + "\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{key}' {count}\n")


def read_info(path):
    """Return {file: {"lines": {line: count}, "branches": [(line, count), ...]}} of an lcov file."""
    files = {}
    current = None
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            tag, _, value = line.partition(":")
            if tag == "TN" or tag in ("BRF", "BRH", "LF", "LH"):
                continue
            if tag == "SF":
                name = os.path.normpath(value)
                current = files.setdefault(name, {"lines": {}, "branches": []})
            elif tag == "DA" and current is not None:
                line_no, count = value.split(",")[:2]
                current["lines"][int(line_no)] = max(int(count), current["lines"].get(int(line_no), 0))
            elif tag == "BRDA" and current is not None:
                line_no, _, _, count = value.split(",")
                current["branches"].append((int(line_no), 0 if count == "-" else int(count)))
            elif line == "end_of_record":
                current = None
            else:
                raise CoverageError(f"{path}:{number}: cannot parse: {line[:80]!r}")
    return files


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "."


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def uncovered_runs(lines):
    """Group the uncovered lines of one file into runs with no covered line between."""
    runs = []
    start = None
    last = None
    size = 0
    for line_no in sorted(lines):
        if lines[line_no] == 0:
            if start is None:
                start = line_no
                size = 0
            last = line_no
            size += 1
        elif start is not None:
            runs.append((size, start, last))
            start = None
    if start is not None:
        runs.append((size, start, last))
    return runs


def verdict_of(out, test):
    """Return the verdict line that the test run left for a test."""
    path = os.path.join(out, test + ".verdict")
    if not os.path.exists(path):
        return "no verdict"
    with open(path, encoding="utf-8") as handle:
        text = handle.read().strip()
    found = known_failures.read_verdict(text)
    return f"{found[0]} {found[2]}".strip() if found else "unreadable verdict " + text[:60]


def check_waivers(path):
    """Check that every exclusion has a reason and still names the source line it quotes."""
    problems = []
    comments = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if line.startswith("//"):
                comments.append(line)
                continue
            if not line.startswith("coverage_off"):
                comments = []
                continue
            where = f"{path}:{number}"
            reasons = [c for c in comments if not QUOTED.match(c) and len(c) > 3]
            if not reasons:
                problems.append(f"{where}: exclusion without a reason")
            match = LINES_OFF.match(line)
            if match:
                quoted = [QUOTED.match(c).group(1) for c in comments if QUOTED.match(c)]
                source = match.group(1)
                first = int(match.group(2))
                if not quoted:
                    problems.append(f"{where}: exclusion of lines without the quoted first line")
                elif not os.path.exists(source):
                    problems.append(f"{where}: {source} does not exist")
                else:
                    with open(source, encoding="utf-8") as rtl:
                        text = rtl.read().splitlines()
                    found = text[first - 1].strip() if first <= len(text) else ""
                    if found != quoted[-1]:
                        problems.append(f"{where}: line {first} of {source} is {found!r}, "
                                        f"not {quoted[-1]!r}")
            elif not WHOLE_FILE_OFF.match(line):
                problems.append(f"{where}: cannot parse: {line[:80]!r}")
            comments = []
    return problems


def cover_names(plan):
    """Return [(name, module)] of the test plan's Cover points table."""
    names = []
    in_section = False
    current = None
    column = 0
    with open(plan, encoding="utf-8") as handle:
        for line in handle:
            if line.strip() == "Cover points":
                in_section = True
                continue
            if not in_section:
                continue
            if re.match(r"^\S", line) and names:
                break
            match = COVER_ROW.match(line)
            if match:
                current = match.group(1)
                column = 0
                continue
            if current and re.match(r"^\s+- ", line):
                column += 1
                module = re.match(r"^\s+- ``(\w+)``\s*$", line)
                if column == 2:
                    if not module:
                        raise CoverageError(f"{plan}: cover point {current} names no module it is bound into")
                    names.append((current, module.group(1)))
                    current = None
    if not names:
        raise CoverageError(f"{plan}: no cover point found in its Cover points table")
    return names


def unit_of_module(module):
    """Return the rtl/ folder that holds a module."""
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", module + ".sv"))):
        return os.path.basename(os.path.dirname(path))
    raise CoverageError(f"module {module} is in no file rtl/*/{module}.sv")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/cov", help="folder of the coverage run")
    parser.add_argument("--tests", default="", help="tests that ran, default every test of the list")
    parser.add_argument("--list", default="dv/tests.list")
    args = parser.parse_args()
    os.chdir(ROOT)

    out = args.out
    data = os.path.join(out, "data")
    norm = os.path.join(out, "norm")
    os.makedirs(norm, exist_ok=True)
    failures = []

    # check the exclusions against the sources
    for problem in check_waivers(WAIVERS):
        failures.append(problem)
        print("exclusion: " + problem)

    # find each test's counters
    with open(args.list, encoding="utf-8") as handle:
        listed = [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]
    tests = args.tests.split() or listed
    # A listed test that misses only its listed targets ends in $finish and writes its
    # counters. Any other failure fails the run, so no missing counter file is excused.
    present = []
    for test in tests:
        if os.path.exists(os.path.join(data, test + ".dat")):
            present.append(test)
        else:
            failures.append(f"no counters from {test} ({verdict_of(out, test)})")
    if not present:
        raise CoverageError("no coverage data")
    print(f"reading counters of {len(present)} tests", flush=True)

    # Drop the hierarchy, the build's path to the source and the parameter set from every
    # point before merging. Verilator names a point after the first instance of its module
    # and after the specialized module, so the same RTL arm built into a unit testbench and
    # into tb_top, or into two FIFOs of different depths, would otherwise count as several.
    per_test = {}
    for test in present:
        points = read_points(os.path.join(data, test + ".dat"))
        for fields, _ in points:
            fields.pop("h", None)
            fields.pop("n", None)
            fields["f"] = os.path.normpath(fields["f"])
            if "page" in fields:
                fields["page"] = SPECIALIZED.sub("", fields["page"])
        write_points(os.path.join(norm, test + ".dat"), points)
        per_test[test] = points

    # merge and split by type
    merged = os.path.join(out, "merged.dat")
    print("merging", flush=True)
    run(["verilator_coverage", "--write", merged] + [os.path.join(norm, t + ".dat") for t in present])
    line_info = os.path.join(out, "lines.info")
    branch_info = os.path.join(out, "branches.info")
    run(["verilator_coverage", "--filter-type", "line", "--write-info", line_info, merged])
    run(["verilator_coverage", "--filter-type", "branch", "--write-info", branch_info, merged])
    run(["verilator_coverage", "--annotate", os.path.join(out, "annotate"), "--annotate-min", "1", merged])

    # count the RTL lines and branches of each unit
    lines = {f: v for f, v in read_info(line_info).items() if f.startswith("rtl" + os.sep)}
    branches = {f: v for f, v in read_info(branch_info).items() if f.startswith("rtl" + os.sep)}
    if not lines:
        raise CoverageError("no RTL line in the line report")
    if not branches:
        raise CoverageError("no RTL branch in the branch report")

    # An RTL file with procedural code but no line point was built by no test,
    # unless the whole file is excluded.
    with open(WAIVERS, encoding="utf-8") as handle:
        excluded = [m.group(1) for m in map(WHOLE_FILE_OFF.match, handle) if m]
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", "*.sv"))):
        relative = os.path.relpath(path, ROOT)
        with open(path, encoding="utf-8") as handle:
            procedural = re.search(r"^\s*always", handle.read(), re.M)
        if any(relative.endswith(pattern) for pattern in excluded):
            print(f"{relative} is excluded as a whole")
        elif procedural and relative not in lines:
            failures.append(f"no line points from {relative}")

    units = {}
    for path, record in lines.items():
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0, 0, 0])
        unit[0] += sum(1 for c in record["lines"].values() if c > 0)
        unit[1] += len(record["lines"])
    for path, record in branches.items():
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0, 0, 0])
        unit[2] += sum(1 for _, c in record["branches"] if c > 0)
        unit[3] += len(record["branches"])

    # count each test's hits of the test plan's cover points
    names = cover_names(os.path.join(ROOT, "doc", "test_plan.rst"))
    hits = {name: 0 for name, _ in names}
    hit_by = {name: [] for name, _ in names}
    seen = set()
    for test, points in per_test.items():
        counts = {}
        for fields, count in points:
            if fields["t"] != "user":
                continue
            name = fields.get("o", "")
            seen.add(name)
            counts[name] = counts.get(name, 0) + count
        for name, count in counts.items():
            if name in hits:
                hits[name] += count
                if count:
                    hit_by[name].append(test)
    for name, module in names:
        unit = units.setdefault(unit_of_module(module), [0, 0, 0, 0, 0, 0])
        unit[4] += 1 if hits[name] else 0
        unit[5] += 1

    def figure(hit, total):
        return f"{hit:>6}/{total:<6} {percent(hit, total):>6.2f}" if total else f"{'-':>13} {'-':>6}"

    print()
    print(f"{'unit':<8} {'lines':>13} {'%':>6}   {'branches':>13} {'%':>6}   {'cover points':>13} {'%':>6}")
    totals = [0] * 6
    below = []
    for unit in sorted(units):
        record = units[unit]
        totals = [a + b for a, b in zip(totals, record)]
        print(f"{unit:<8} {figure(record[0], record[1])}   {figure(record[2], record[3])}   "
              f"{figure(record[4], record[5])}")
        for kind, hit, total in (("lines", record[0], record[1]), ("branches", record[2], record[3]),
                                 ("cover points", record[4], record[5])):
            if total and percent(hit, total) < BOUND:
                below.append(f"{unit} {kind} {percent(hit, total):.2f}% below {BOUND:.0f}%")
    print(f"{'total':<8} {figure(totals[0], totals[1])}   {figure(totals[2], totals[3])}   "
          f"{figure(totals[4], totals[5])}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])

    # list the largest uncovered runs of lines
    gaps = []
    for path, record in lines.items():
        for size, first, last in uncovered_runs(record["lines"]):
            gaps.append((size, path, first, last))
    gaps.sort(key=lambda gap: (-gap[0], gap[1], gap[2]))
    print()
    print(f"largest uncovered runs of lines (of {len(gaps)})")
    for size, path, first, last in gaps[:GAPS_SHOWN]:
        print(f"  {size:>4}  {path}:{first}-{last}")

    # count uncovered branches per file
    print()
    print("uncovered branches per file")
    for path in sorted(branches):
        missed = [line_no for line_no, count in branches[path]["branches"] if count == 0]
        if missed:
            where = ", ".join(str(line_no) for line_no in sorted(set(missed)))
            print(f"  {len(missed):>4}  {path}: lines {where}")

    # report every cover point of the test plan with its hits and tests
    print()
    print("cover points")
    for name, module in names:
        if name not in seen:
            failures.append(f"cover point {name} is in no build")
            print(f"  {name:<32} not built")
            continue
        state = "hit" if hits[name] else "MISS"
        tests_hit = " ".join(hit_by[name][:6]) + (" ..." if len(hit_by[name]) > 6 else "")
        print(f"  {name:<32} {hits[name]:>10}  {state:<4}  {tests_hit}")
        if not hits[name]:
            failures.append(f"cover point {name} never hit")
    for name in sorted(seen - set(hits)):
        failures.append(f"cover point {name} is not in the test plan")

    # compare every unit with the bound
    failures.extend(below)
    print()
    for failure in failures:
        print("COVERAGE FAILED: " + failure)
    if failures:
        return 1
    print(f"coverage passed: every unit at {BOUND:.0f}% or more, lines {line_pct:.2f}%, "
          f"branches {branch_pct:.2f}%, {len(names)} cover points hit")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"COVERAGE FAILED: {error}")
        sys.exit(1)
