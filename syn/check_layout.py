#!/usr/bin/env python3
# =============================================================================
# check_layout.py : pass or fail of a routed unit from the flow's reports
# =============================================================================

"""Pass or fail of a routed unit from the reports of the layout flow."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Miss(Exception):
    pass


def read_json(path):
    try:
        with open(path) as stream:
            return json.load(stream)
    except (OSError, ValueError) as error:
        raise Miss(f"cannot read {path}: {error}")


def figure(metrics, key, path):
    if key not in metrics:
        raise Miss(f"{path} has no {key}")
    return metrics[key]


def read_check_report(path):
    """Slack and skew by corner, design rule, routing and port lines of the
    layout hook."""
    try:
        text = Path(path).read_text()
    except OSError as error:
        raise Miss(f"cannot read {path}: {error}")
    slack = {}
    skew = {}
    nets = ports = limits = fanout = None
    unrouted_names = []
    unconstrained_names = []
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) == 6:
            slack[words[1]] = (float(words[3]), float(words[5]))
        elif words[0] == "skew" and len(words) == 6:
            skew[words[1]] = (float(words[3]), float(words[5]))
        elif words[0] == "limits" and len(words) == 9:
            limits = (int(words[2]), int(words[4]), int(words[6]), words[8])
        elif words[0] == "fanout" and len(words) == 5:
            fanout = (int(words[2]), words[4])
        elif words[0] == "nets" and len(words) == 5:
            nets = (int(words[2]), int(words[4]))
        elif words[0] == "ports" and len(words) == 6:
            ports = (int(words[1]), int(words[3]), int(words[5]))
        elif words[0] == "unrouted":
            unrouted_names.append(words[1])
        elif words[0] == "unconstrained":
            unconstrained_names.append(" ".join(words[1:]))
        elif words[0] != "unused":
            raise Miss(f"{path}: line not understood: {line}")
    for corner in CORNERS:
        if corner not in slack:
            raise Miss(f"{path} has no slack for corner {corner}")
        if corner not in skew:
            raise Miss(f"{path} has no clock skew for corner {corner}")
    if nets is None or ports is None or limits is None or fanout is None:
        raise Miss(f"{path} lacks the nets, ports, limits or fanout line")
    return (slack, skew, nets, ports, limits, fanout, unrouted_names,
            unconstrained_names)


def count_drc(path):
    """Violations in the router's DRC report, which is empty when clean."""
    try:
        text = Path(path).read_text()
    except OSError as error:
        raise Miss(f"cannot read {path}: {error}")
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def check(args):
    reports = Path(args.reports)
    logs = Path(args.logs)
    results = Path(args.results)
    misses = []

    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)

    if not (results / "6_final.v").is_file() or not (results / "6_final.odb").is_file():
        raise Miss(f"no routed netlist or database in {results}")

    # Size
    instances = figure(finish, "finish__design__instance__count", finish_path)
    fill = finish.get("finish__design__instance__count__class:fill_cell", 0)
    taps = finish.get("finish__design__instance__count__class:tap_cell", 0)
    macros = figure(finish, "finish__design__instance__count__macros", finish_path)
    cells = instances - fill - taps - macros

    # Router
    drc_metric = figure(route, "detailedroute__route__drc_errors", route_path)
    drc_report = count_drc(reports / "5_route_drc.rpt")
    antenna = figure(route, "detailedroute__antenna__violating__nets", route_path)
    drc = max(drc_metric, drc_report)
    if drc:
        misses.append(f"{drc} DRC violations")
    if antenna:
        misses.append(f"{antenna} nets with antenna violations")

    # Hook report
    (slack, skew, nets, ports, limits, fanout, unrouted_names,
     unconstrained_names) = read_check_report(reports / "6_layout_check.rpt")
    signal_nets, unrouted = nets
    if unrouted:
        misses.append(f"{unrouted} unrouted nets ({', '.join(unrouted_names[:5])})")
    port_count, unused, unconstrained = ports
    if unconstrained:
        misses.append(f"{unconstrained} port delays missing "
                      f"({', '.join(unconstrained_names[:5])})")
    for corner in CORNERS:
        setup, hold = slack[corner]
        if setup < 0:
            misses.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            misses.append(f"hold slack {hold:.1f} ps at {corner}")

    # Design rules, at every corner, from the hook and the flow's metrics.
    # Without a fan-out limit in the libraries or constraints no pin can
    # break one, and the largest fan-out is listed instead.
    slew = max(limits[0], figure(finish, "finish__timing__drv__max_slew", finish_path))
    capacitance = max(limits[1], figure(finish, "finish__timing__drv__max_cap", finish_path))
    fanout_count = max(limits[2], figure(finish, "finish__timing__drv__max_fanout", finish_path))
    if slew:
        misses.append(f"{slew} pins over the slew limit")
    if capacitance:
        misses.append(f"{capacitance} pins over the capacitance limit")
    if fanout_count:
        misses.append(f"{fanout_count} pins over the fan-out limit {limits[3]}")

    header = ("unit", "cells", "macros", "setup_WC", "hold_WC", "setup_BC",
              "hold_BC", "skew_WC", "skew_BC", "drc", "antenna", "nets",
              "unrouted", "ports", "unused", "slew", "cap", "fanout",
              "fanout_max", "result")
    row = (args.top, cells, macros,
           f"{slack['WC'][0]:.1f}", f"{slack['WC'][1]:.1f}",
           f"{slack['BC'][0]:.1f}", f"{slack['BC'][1]:.1f}",
           f"{skew['WC'][0]:.1f}", f"{skew['BC'][0]:.1f}",
           drc, antenna, signal_nets, unrouted, port_count, unused,
           slew, capacitance, fanout_count, fanout[0],
           "pass" if not misses else "fail")
    with open(args.out, "w") as stream:
        stream.write(" ".join(f"{word:>10}" for word in header) + "\n")
        stream.write(" ".join(f"{word:>10}" for word in row) + "\n")
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    try:
        misses = check(args)
    except (Miss, ValueError) as error:
        print(f"{args.top}: cannot check the layout: {error}")
        return 1
    for miss in misses:
        print(f"{args.top}: {miss}")
    if misses:
        print(f"{args.top}: {len(misses)} misses: {'; '.join(misses)}")
        return 1
    print(f"{args.top}: layout meets every criterion")
    return 0


if __name__ == "__main__":
    sys.exit(main())
