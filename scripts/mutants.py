#!/usr/bin/env python3
"""Draw RTL mutants into dv/mutants.tsv, or run the drawn ones.

The rows of dv/mutants.tsv are deliberate test bugs. Each is applied to a
copy of the tree under build/mutants/, never to the product.
"""

import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys
import time

import known_failures

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "tests"]

# unit tests that should catch a fault of each unit
UNIT_TESTS = {
    "csr": "csr_regs csr_access csr_commit",
    "fault": "fault_unit",
    "sched": "sched_walker sched_walker_tall sched_commit sched_commit_small sched_slack sched_drr",
    "mesh": "mesh_pos mesh_rt mesh_wide mesh_bank mesh_be mesh_err mesh_halt mesh_owner",
    "xform": "xform_unit",
    "pdiv": "pdiv_unit",
    "filt": "filt_unit",
    "sharp": "sharp_unit",
    "out": "out_display out_writeback",
    "tcache": ("tcache_basic tcache_straddle tcache_oddheight tcache_ctx tcache_yuv "
               "tcache_twoeye tcache_be tcache_protocol tcache_quadlock tcache_becap"),
    "axi_rd": "axi_rd_unit",
    "ctxq": "ctxq_unit",
    "prim": "ram_macro pdiv_unit xform_unit filt_unit sharp_unit out_display",
}

# fault operators, tried in this order of preference after a seeded shuffle
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0", "'1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|valid|ready|state|count|cnt|ptr|pending|busy|"
    r"flip|done|full|empty|credit|halt|drain|grant|req|en\b|_en|enable|"
    r"push|pop|take|seen|intake|doorbell|<= 1'b|<= '0")

SKIP = re.compile(
    r"^\s*(//|import|module|endmodule|input|output|localparam|parameter|for\s*\(|"
    r"typedef|logic|genvar|end|begin|function|endfunction|always|assign\s+\w+\s*=\s*'0;)")


def candidate_lines(path):
    """Return (line number, text) of code lines outside assertions."""
    lines = []
    in_assert = False
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if in_assert:
                if stripped.startswith("`endif"):
                    in_assert = False
                continue
            if not stripped or SKIP.match(text) or stripped.startswith("`"):
                continue
            lines.append((number, text.rstrip("\n")))
    return lines


def load_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw_notes():
    """Header lines that record earlier draws."""
    notes = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            notes = [text.rstrip("\n") for text in handle if text.startswith("# rows ")]
    return notes


def save_table(rows, note):
    notes = draw_notes() + [note]
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL only.\n")
        for text in notes:
            handle.write(text + "\n")
        handle.write("# " + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def shuffled(pool, seed):
    """Order the pool with shuf fed by a fixed random source."""
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "w") as handle:
        handle.write(f"{seed}\n" * 100000)
    listing = "\n".join(str(i) for i in range(len(pool))) + "\n"
    order = subprocess.run(["shuf", f"--random-source={source}"], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()
    return [pool[int(i)] for i in order]


def draw(args):
    rows = load_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pools = {"control": [], "data": []}
    for unit in sorted(args.units):
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            rel = os.path.join("rtl", unit, name)
            for number, text in candidate_lines(os.path.join(ROOT, rel)):
                if (rel, str(number)) in taken:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append((unit, rel, number, text))

    rng = random.Random(args.seed)
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    first_id = next_id
    for kind in ("control", "data"):
        pool = shuffled(pools[kind], args.seed)
        added = 0
        for unit, rel, number, text in pool:
            if added >= args.count // 2:
                break
            operators = OPERATORS[:]
            rng.shuffle(operators)
            for pattern, replacement in operators:
                if re.search(pattern, text):
                    new = re.sub(pattern, replacement, text, count=1)
                    rows.append({
                        "id": str(next_id), "unit": unit, "file": rel,
                        "line": str(number), "class": kind,
                        "old": text.strip(), "new": new.strip(),
                        "tests": UNIT_TESTS[unit],
                    })
                    print(f"drew {next_id}: {rel}:{number} ({kind})")
                    next_id += 1
                    added += 1
                    break
    save_table(rows, f"# rows {first_id} to {next_id - 1} drawn with shuf and seed {args.seed} "
                     f"from {' '.join(sorted(args.units))}")


def check_rows(rows, equivalent, waived, still_open):
    """Return a problem for every row whose text has moved, and for every broken reference."""
    problems = []
    listed = set()
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for text in handle:
            if text.strip() and not text.startswith("#"):
                listed.add(text.split()[0])
    ids = set()
    for row in rows:
        where = f"row {row.get('id', '?')}"
        if len(row) != len(COLUMNS) or any(not row[c] for c in COLUMNS):
            problems.append(f"{where}: needs {len(COLUMNS)} filled columns")
            continue
        if row["id"] in ids:
            problems.append(f"{where}: id used twice")
        ids.add(row["id"])
        if row["file"].split("/")[:2] != ["rtl", row["unit"]]:
            problems.append(f"{where}: {row['file']} is not in rtl/{row['unit']}")
        if row["old"] == row["new"]:
            problems.append(f"{where}: the new text equals the old")
        path = os.path.join(ROOT, row["file"])
        if not os.path.exists(path):
            problems.append(f"{where}: {row['file']} does not exist")
            continue
        with open(path) as handle:
            text = handle.read().splitlines()
        number = int(row["line"])
        found = text[number - 1].strip() if 0 < number <= len(text) else "<past the end>"
        if found != row["old"]:
            problems.append(f"{where}: {row['file']}:{number} reads {found!r}, not {row['old']!r}")
        resolved = row["id"] in equivalent or row["id"] in waived or row["id"] in still_open
        for test in row["tests"].split():
            if test not in listed:
                problems.append(f"{where}: test {test} is not in dv/tests.list")
        if not resolved and not row["tests"].split():
            problems.append(f"{where}: no test named")
    for name, table in (("mutants_equiv.tsv", equivalent), ("mutants_waived.tsv", waived),
                        ("mutants_open.tsv", still_open)):
        for key in sorted(set(table) - ids):
            problems.append(f"dv/{name}: row {key} is not in dv/mutants.tsv")
    return problems


def known_list_problems():
    """Problems of the known-failure list, which decides what a listed test may miss."""
    try:
        known_failures.parse()
    except known_failures.ListError as error:
        return ["dv/known_failures.list: " + problem for problem in error.problems]
    return []


def check(args):
    rows = load_table()
    problems = check_rows(rows, load_resolved("mutants_equiv.tsv"), load_resolved("mutants_waived.tsv"),
                          load_resolved("mutants_open.tsv"))
    problems += known_list_problems()
    for problem in problems:
        print("MUTANT TABLE: " + problem)
    if problems:
        print(f"mutant table FAILED: {len(problems)} problems in {len(rows)} rows")
        return 1
    print(f"mutant table: every one of {len(rows)} rows reads its old text at its line, "
          "and the known-failure list is accepted")
    return 0


def run_one(row):
    """Apply one row to a copy of the tree and run its tests there."""
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(work, part),
                        ignore=shutil.ignore_patterns("build"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        text = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        return row, "TEXT CHANGED, not run"
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(text)
    env = dict(os.environ, TESTS=row["tests"], JOBS="2", TEST_TIMEOUT="600", STOP_ON_FAIL="1",
               TEST_TIMES=os.path.join(ROOT, "dv", "test_times.list"))
    result = subprocess.run(["bash", "dv/run_tests.sh"], cwd=work, env=env,
                            capture_output=True, text=True)
    with open(os.path.join(work, "result.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)

    # Read the verdicts of the run. A listed test that misses only its listed targets does not
    # kill, and any other failure of it does.
    verdicts = [v for v in map(known_failures.read_verdict, result.stdout.splitlines()) if v]
    killers = [name for verdict, name, reason in verdicts if known_failures.is_kill(verdict, reason)]
    if killers:
        return row, "killed by " + killers[0]
    if "BUILD FAILED" in result.stdout:
        return row, "no build"
    if any(reason.startswith("wall-clock time-out") for _, _, reason in verdicts):
        return row, "time-out, no kill"
    if not verdicts or result.returncode != 0:
        return row, "NOT RUN, see " + os.path.relpath(os.path.join(work, "result.log"), ROOT)
    return row, "SURVIVED"


def load_resolved(name):
    """Rows proved equivalent or waived, keyed by id."""
    path = os.path.join(ROOT, "dv", name)
    resolved = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                resolved[fields[0]] = fields
    return resolved


def run_resolved(row, equivalent, waived):
    """Run a row's equivalence proof, or report its waiver."""
    if row["id"] in equivalent:
        result = subprocess.run(["bash", "scripts/mutant_equiv.sh", row["id"]], cwd=ROOT,
                                capture_output=True, text=True)
        log = os.path.join(ROOT, "build", "mutants", f"equiv_{row['id']}.log")
        os.makedirs(os.path.dirname(log), exist_ok=True)
        with open(log, "w") as handle:
            handle.write(result.stdout + result.stderr)
        return row, "proved equivalent" if result.returncode == 0 else "PROOF FAILED"
    return row, "waived: " + waived[row["id"]][1]


def run_cost(row):
    """Seconds a row is expected to take, from the recorded test times."""
    times = {}
    path = os.path.join(ROOT, "dv", "test_times.list")
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                fields = text.split()
                if len(fields) == 2 and not text.startswith("#"):
                    times[fields[0]] = int(fields[1])
    return sum(times.get(test, 60) for test in row["tests"].split())


def run(args):
    rows = load_table()
    equivalent = load_resolved("mutants_equiv.tsv")
    waived = load_resolved("mutants_waived.tsv")
    still_open = load_resolved("mutants_open.tsv")
    if len(waived) > 2:
        print(f"{len(waived)} mutants waived, at most 2 may be")
        return 1

    # refuse to start while any row has lost its line, equivalent and waived rows too
    problems = check_rows(rows, equivalent, waived, still_open) + known_list_problems()
    for problem in problems:
        print("MUTANT TABLE: " + problem)
    if problems:
        print(f"mutants FAILED: {len(problems)} problems in the table, no mutant run")
        return 1
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    if args.rows:
        rows = [r for r in rows if r["id"] in args.rows.split(",")]
    counts = {}
    print(f"running {len(rows)} mutants, {args.jobs} at a time", flush=True)
    start = time.monotonic()
    def dispatch(row):
        begun = time.monotonic()
        if row["id"] in still_open:
            return row, "open, listed as a known issue: " + still_open[row["id"]][1], 0
        if row["id"] in equivalent or row["id"] in waived:
            return (*run_resolved(row, equivalent, waived), time.monotonic() - begun)
        return (*run_one(row), time.monotonic() - begun)

    # start the rows with the longest tests first
    rows.sort(key=run_cost, reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(dispatch, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"mutant {row['id']} ({row['file']}:{row['line']}): {verdict} in {seconds:.0f} s",
                  flush=True)
    print(f"mutants took {time.monotonic() - start:.0f} s")
    killed = sum(v for k, v in counts.items() if k.startswith("killed"))
    proved = counts.get("proved equivalent", 0)
    excused = sum(v for k, v in counts.items() if k.startswith("waived"))
    listed = sum(v for k, v in counts.items() if k.startswith("open"))
    failed = len(rows) - killed - proved - excused - listed
    print(f"mutants: {killed} killed, {proved} proved equivalent, {excused} waived, "
          f"{listed} open and listed, {failed} survived or not applicable")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--seed", type=int, required=True)
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("units", nargs="+")
    running = sub.add_parser("run")
    running.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    running.add_argument("--rows", default="", help="run only these ids, separated by commas")
    running.add_argument("units", nargs="*")
    sub.add_parser("check")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
