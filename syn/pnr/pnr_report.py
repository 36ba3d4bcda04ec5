#!/usr/bin/env python3
"""Layout figures of one unit from the flow's reports."""

import argparse
import json
import os
import re
import sys


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"{path} not found")
    with open(path) as text:
        return text.read()


def metric(path, key):
    try:
        data = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise Missing(f"{path} does not parse: {error}")
    if key not in data:
        raise Missing(f"{path} has no {key}")
    value = data[key]
    if not isinstance(value, (int, float)):
        raise Missing(f"{path} gives {key} as {value!r}")
    return value


def corners(path, expected):
    """Setup and hold slack of each corner, routed nets and unconstrained lines, as syn/pnr/corners.tcl writes them."""
    found = {}
    nets = None
    unconstrained = []
    done = False
    pattern = re.compile(r"^corner (\S+) (setup|hold) worst_slack (\S+) total_negative_slack (\S+)$")
    for line in read(path).splitlines():
        line = line.strip()
        if line.startswith("unconstrained "):
            unconstrained.append(line[len("unconstrained "):])
            continue
        if line == "check_setup done":
            done = True
            continue
        counted = re.match(r"^nets connected (\d+) unrouted (\d+)$", line)
        if counted:
            nets = (int(counted.group(1)), int(counted.group(2)))
            continue
        match = pattern.match(line)
        if not match:
            raise Missing(f"{path} has an unparsed line: {line!r}")
        corner, check, worst, total = match.groups()
        try:
            found[(corner, check)] = (float(worst), float(total))
        except ValueError:
            raise Missing(f"{path} has no number in: {line!r}")
    for corner in expected:
        for check in ("setup", "hold"):
            if (corner, check) not in found:
                raise Missing(f"{path} has no {check} slack for corner {corner}")
    if nets is None:
        raise Missing(f"{path} has no count of routed nets")
    if not done:
        raise Missing(f"{path} has no check_setup result")
    return found, nets, unconstrained


def power(path, expected):
    """Total power of each corner from the report_power section of 6_finish.rpt."""
    text = read(path)
    start = text.find("finish report_power")
    if start < 0:
        raise Missing(f"{path} has no report_power section")
    section = text[start:]
    totals = {}
    for corner in expected:
        at = section.find(f"Corner: {corner}")
        if at < 0:
            raise Missing(f"{path} has no power for corner {corner}")
        match = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", section[at:], re.M)
        if not match:
            raise Missing(f"{path} has no Total line of power for corner {corner}")
        totals[corner] = float(match.group(4))
    return totals


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--logs", required=True, help="the flow's logs folder of the unit")
    parser.add_argument("--reports", required=True, help="the flow's reports folder of the unit")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()
    expected = args.corners.split()

    try:
        route = os.path.join(args.logs, "5_2_route.json")
        finish = os.path.join(args.logs, "6_report.json")
        nets = metric(route, "detailedroute__route__net")
        drc = metric(route, "detailedroute__route__drc_errors")
        area = metric(finish, "finish__design__instance__area")
        utilization = metric(finish, "finish__design__instance__utilization")
        slack, (connected, unrouted), unconstrained = corners(os.path.join(args.reports, "6_corners.rpt"), expected)
        totals = power(os.path.join(args.reports, "6_finish.rpt"), expected)
    except Missing as error:
        print(f"pnr: {args.unit} FAILED, {error}")
        return 1

    print(f"pnr: {args.unit} routed nets {nets}, {unrouted} of {connected} connected signal nets without a wire, "
          f"DRC count {drc}")
    print(f"pnr: {args.unit} cell area {area:.1f} um^2, utilization {utilization * 100:.1f}%")
    problems = []
    for corner in expected:
        setup_ws, setup_tns = slack[(corner, "setup")]
        hold_ws, hold_tns = slack[(corner, "hold")]
        print(f"pnr: {args.unit} {corner} WNS {min(setup_ws, 0.0):.1f} ps, TNS {setup_tns:.1f} ps, "
              f"worst setup slack {setup_ws:.1f} ps, worst hold slack {hold_ws:.1f} ps, "
              f"hold TNS {hold_tns:.1f} ps, power {totals[corner] * 1000:.3f} mW")
        if setup_ws < 0 or hold_ws < 0:
            problems.append(f"negative slack at {corner}")
    for line in unconstrained[:20]:
        print(f"pnr: {args.unit} unconstrained: {line}")

    # The layout passes only routed, clean and timed with every port constrained.
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if drc:
        problems.append(f"{drc} DRC violations")
    if unconstrained:
        problems.append(f"{len(unconstrained)} lines of unconstrained ports or endpoints")
    if problems:
        print(f"pnr: {args.unit} FAILED, " + ", ".join(problems))
        return 1
    print(f"pnr: {args.unit} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
