#!/usr/bin/env python3

import argparse
import json
import os
import re
import sys

SLACK = re.compile(r"^slack (\S+) (setup|hold) wns (-?[0-9.]+) tns (-?[0-9.]+)$")
UNROUTED_NET = re.compile(r"^unrouted net \S+$")
UNROUTED_COUNT = re.compile(r"^unrouted nets ([0-9]+)$")
ANTENNA_COUNT = re.compile(r"^antenna violations ([0-9]+)$")
CHECKS = (("slow", "setup"), ("slow", "hold"), ("fast", "setup"), ("fast", "hold"))


class CheckError(Exception):
    pass


def read_metrics(path, keys):
    if not os.path.isfile(path):
        raise CheckError(f"missing report {path}")
    with open(path) as handle:
        try:
            metrics = json.load(handle)
        except json.JSONDecodeError as error:
            raise CheckError(f"cannot parse {path}: {error}")
    values = {}
    for key in keys:
        if key not in metrics:
            raise CheckError(f"{path}: no {key}")
        value = metrics[key]
        if not isinstance(value, (int, float)) or isinstance(value, bool):
            raise CheckError(f"{path}: {key} is not a number ({value!r})")
        values[key] = value
    return values


def read_corners(path):
    if not os.path.isfile(path):
        raise CheckError(f"missing report {path}")
    slack = {}
    unrouted = None
    antennas = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            match = SLACK.match(line)
            if match:
                corner, check, wns, tns = match.groups()
                slack[(corner, check)] = (float(wns), float(tns))
                continue
            match = UNROUTED_COUNT.match(line)
            if match:
                unrouted = int(match.group(1))
                continue
            match = ANTENNA_COUNT.match(line)
            if match:
                antennas = int(match.group(1))
                continue
            if UNROUTED_NET.match(line):
                continue
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    for corner, check in CHECKS:
        if (corner, check) not in slack:
            raise CheckError(f"{path}: no {check} slack at the {corner} corner")
    if unrouted is None:
        raise CheckError(f"{path}: no unrouted net count")
    if antennas is None:
        raise CheckError(f"{path}: no antenna violation count")
    return slack, unrouted, antennas


def main():
    parser = argparse.ArgumentParser(description="Check the final layout reports of make pnr.")
    parser.add_argument("logs", help="flow log folder (logs/<platform>/<design>/<variant>)")
    parser.add_argument("reports", help="flow report folder (reports/<platform>/<design>/<variant>)")
    parser.add_argument("--name", default="pnr", help="label of the result lines")
    args = parser.parse_args()
    label = args.name

    try:
        final = read_metrics(
            os.path.join(args.logs, "6_report.json"),
            [
                "finish__design__instance__count",
                "finish__design__instance__area",
                "finish__design__instance__count__macros",
                "finish__design__instance__utilization",
                "finish__design__instance__utilization__stdcell",
            ],
        )
        route = read_metrics(
            os.path.join(args.logs, "5_2_route.json"),
            ["detailedroute__route__drc_errors", "detailedroute__route__wirelength"],
        )
        slack, unrouted, antennas = read_corners(os.path.join(args.reports, "6_corners.rpt"))
    except CheckError as error:
        print(f"{label}: FAIL ({error})")
        return 1

    drc = int(route["detailedroute__route__drc_errors"])

    failures = []
    for corner, check in CHECKS:
        if slack[(corner, check)][0] < 0:
            failures.append(f"{check} slack at the {corner} corner")
    if drc != 0:
        failures.append("router DRC violations")
    if unrouted != 0:
        failures.append("unrouted nets")
    if antennas != 0:
        failures.append("antenna violations")

    print(
        "{}: cells {} area {:.0f} um2 utilization {:.1f} % (standard cells {:.1f} %) macros {} "
        "wire {:.0f} um DRC {} unrouted {} antenna violations {}".format(
            label,
            int(final["finish__design__instance__count"]),
            final["finish__design__instance__area"],
            100 * final["finish__design__instance__utilization"],
            100 * final["finish__design__instance__utilization__stdcell"],
            int(final["finish__design__instance__count__macros"]),
            route["detailedroute__route__wirelength"],
            drc,
            unrouted,
            antennas,
        )
    )
    print(
        "{}: setup WNS {:.3f} ns (slow) {:.3f} ns (fast), hold WNS {:.3f} ns (slow) "
        "{:.3f} ns (fast)".format(
            label,
            slack[("slow", "setup")][0],
            slack[("fast", "setup")][0],
            slack[("slow", "hold")][0],
            slack[("fast", "hold")][0],
        )
    )
    if failures:
        print("{}: FAIL ({})".format(label, ", ".join(failures)))
        return 1
    print(f"{label}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
