#!/usr/bin/env python3
"""Known failures of the test suite."""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN_LIST = os.path.join(ROOT, "dv", "known_failures.list")
TEST_LISTS = (os.path.join(ROOT, "dv", "tests.list"), os.path.join(ROOT, "dv", "long_tests.list"))

# timeout(1) exits with 124 when it ends the command
TIMEOUT_STATUS = 124

TAG = r"[a-z0-9_]+"
ENTRY = re.compile(r"^(\S+)\s+miss=(\S*)\s*(.*)$")
MISS_WORD = re.compile(r"^MISS\b")
MISS_LINE = re.compile(rf"^MISS ({TAG}): \S")
MISSED_LINE = re.compile(rf"^TEST MISSED(?: \S+)?: ({TAG}(?:,{TAG})*)\s*$")
ERROR_WORD = re.compile(r"\bERROR\b")
SIMULATOR_ERROR = re.compile(r"%(Error|Fatal)\b")


class ListError(Exception):
    def __init__(self, problems):
        super().__init__(problems[0] if len(problems) == 1 else f"{len(problems)} problems")
        self.problems = problems


class Entry:
    def __init__(self, name, tags, reason, line):
        self.name = name
        self.tags = tags
        self.reason = reason
        self.line = line


def shown(path):
    """A path as the user gives it, relative to the tree where it lies inside."""
    relative = os.path.relpath(os.path.abspath(path), ROOT)
    return path if relative.startswith("..") else relative


def test_names(paths=TEST_LISTS):
    names = set()
    for path in paths:
        if not os.path.exists(path):
            raise ListError([f"test list {shown(path)} does not exist"])
        with open(path, encoding="utf-8") as handle:
            for text in handle:
                if text.strip() and not text.lstrip().startswith("#"):
                    names.add(text.split()[0])
    return names


def parse(path=KNOWN_LIST, names=None):
    """Return the entries of a known-failure list by test name, or raise ListError."""
    if names is None:
        names = test_names()
    if not os.path.exists(path):
        raise ListError([f"{shown(path)} does not exist"])
    entries = {}
    first_line = {}
    problems = []
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    for number, text in enumerate(lines, start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        where = f"line {number}"
        if text[0].isspace() or text.startswith("miss="):
            problems.append(f"{where}: no test name at the start of the line")
            continue
        match = ENTRY.match(text)
        if not match:
            problems.append(f"{where}: no miss= after the test name")
            continue
        name, tags, reason = match.groups()
        if name in first_line:
            problems.append(f"{where}: {name} is listed twice (first at line {first_line[name]})")
            continue
        first_line[name] = number
        tags = tags.split(",")
        if any(not re.fullmatch(TAG, tag) for tag in tags):
            problems.append(f"{where}: {name} has an empty or malformed tag in miss={match.group(2)}")
            continue
        if len(set(tags)) != len(tags):
            problems.append(f"{where}: {name} names a tag twice")
            continue
        if not reason.strip():
            problems.append(f"{where}: {name} has no reason")
            continue
        if name not in names:
            problems.append(f"{where}: {name} is in no test list")
            continue
        entries[name] = Entry(name, tuple(tags), reason.strip(), number)
    if problems:
        raise ListError(problems)
    return entries


def classify(name, text, status, post_status, entries):
    """Return (verdict, reason) of one test from its log text and exit status."""
    entry = entries.get(name)
    if status == TIMEOUT_STATUS:
        return "FAIL", "wall-clock time-out"
    if text is None or not text.strip():
        return "FAIL", "no log"

    # sort the lines of the log
    lines = text.splitlines()
    misses = []
    error_lines = []
    unparsed = []
    passed = failed = missed = False
    watchdog = assertion = simulator_error = False
    for line in lines:
        stripped = line.strip()
        if MISS_WORD.match(stripped):
            match = MISS_LINE.match(stripped)
            if match:
                misses.append(match.group(1))
            else:
                unparsed.append(stripped)
            continue
        if stripped.startswith("TEST MISSED"):
            match = MISSED_LINE.match(stripped)
            if match:
                missed = True
                misses.extend(match.group(1).split(","))
            else:
                unparsed.append(stripped)
            continue
        if "TEST PASSED" in stripped:
            passed = True
        if "TEST FAILED" in stripped:
            failed = True
        # Verilator words the $fatal of a failing test as an assertion too, with %Fatal
        if "Assertion failed" in stripped and "%Error" in stripped:
            assertion = True
        if SIMULATOR_ERROR.search(stripped):
            simulator_error = True
        if ERROR_WORD.search(stripped):
            error_lines.append(stripped)
        # a test may carry the word in its own name (top_iso_watchdog)
        if "watchdog" in stripped.replace(name, "") and (
                "TEST FAILED" in stripped or ERROR_WORD.search(stripped)):
            watchdog = True
    tags = sorted(set(misses))
    listed = [tag for tag in tags if entry and tag in entry.tags]
    unlisted = [tag for tag in tags if tag not in listed]

    # any failure besides a miss
    if watchdog:
        return "FAIL", "watchdog"
    if assertion:
        return "FAIL", "assertion failed"
    first_error = f", first {error_lines[0][:80]}" if error_lines else ""
    if failed:
        return "FAIL", "test failed" + (" besides its listed miss" if listed else "") + first_error
    if simulator_error:
        return "FAIL", "simulator error"
    if status != 0:
        return "FAIL", f"exit status {status}"
    if error_lines:
        if listed:
            return "FAIL", "error besides its listed miss"
        return "FAIL", "error line: " + error_lines[0][:80]
    if unparsed:
        return "FAIL", "unparsed line: " + unparsed[0][:80]
    if passed and missed:
        return "FAIL", "both TEST PASSED and TEST MISSED"
    if not passed and not missed:
        return "FAIL", "no TEST PASSED or TEST MISSED line"
    if post_status not in (None, 0):
        return "FAIL", "post check failed"

    # misses, each excused only by its own entry
    if unlisted and entry is None:
        return "FAIL", f"missed {','.join(unlisted)}, not listed"
    if unlisted:
        return "FAIL", f"missed {','.join(unlisted)}, not listed for it"
    if tags:
        return "KNOWN-FAIL", f"missed {','.join(tags)}"
    if entry:
        return "PASS", "listed as a known failure, now passes"
    return "PASS", ""


def verdict_line(name, verdict, reason, log=None):
    notes = [text for text in (reason, f"see {log}" if log and verdict != "PASS" else "") if text]
    return f"{verdict} {name}" + (f" ({', '.join(notes)})" if notes else "")


REPORT_LINE = re.compile(r"^(PASS|FAIL|KNOWN-FAIL) (\S+)(?: \((.*)\))?$")


def read_verdict(text):
    """Return (verdict, name, reason) of a verdict line, or None."""
    match = REPORT_LINE.match(text.strip())
    if not match:
        return None
    return match.group(1), match.group(2), match.group(3) or ""


def is_kill(verdict, reason):
    """Tell whether a verdict kills a mutant. A build error or a time-out is no kill."""
    if verdict != "FAIL":
        return False
    return not (reason.startswith("wall-clock time-out") or reason.startswith("no build"))


def check(args):
    try:
        entries = parse(args.list)
    except ListError as error:
        for problem in error.problems:
            print(f"KNOWN FAILURES: {shown(args.list)}: {problem}")
        count = len(error.problems)
        print(f"known failures FAILED: {count} problem{'s' if count != 1 else ''} in the list")
        return 1
    tags = sorted({tag for entry in entries.values() for tag in entry.tags})
    print(f"known failures: {len(entries)} entries, tags {' '.join(tags)}")
    return 0


def classify_command(args):
    try:
        entries = parse(args.list)
    except ListError as error:
        print(verdict_line(args.name, "FAIL", f"known-failure list rejected: {error}", args.log))
        return 0
    text = None
    if os.path.exists(args.log):
        with open(args.log, encoding="latin-1") as handle:
            text = handle.read()
    post = None if args.post == "" else int(args.post)
    verdict, reason = classify(args.name, text, args.status, post, entries)
    print(verdict_line(args.name, verdict, reason, args.log))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=KNOWN_LIST)
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("check", help="check the list")
    one = sub.add_parser("classify", help="print the verdict line of one test")
    one.add_argument("--name", required=True)
    one.add_argument("--log", required=True)
    one.add_argument("--status", type=int, required=True)
    one.add_argument("--post", default="", help="exit status of the post check, if it ran")
    args = parser.parse_args()
    if args.command == "check":
        return check(args)
    return classify_command(args)


if __name__ == "__main__":
    sys.exit(main())
