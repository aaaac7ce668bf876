#!/usr/bin/env python3
# =============================================================================
# power_summary.py : one row of power figures from the analysis reports
# =============================================================================

"""One row of power figures from the reports of the power analysis."""

import argparse
import json
import os
import re
import sys

GROUPS = ("internal", "switching", "leakage", "total")
HEADER = ("unit", "window", "total_mW", "internal_mW", "switching_mW", "leakage_mW",
          "macros_mW", "macro_share", "annotated", "unknown_nets")


def fail(text):
    print(f"power_summary.py: {text}")
    sys.exit(1)


def read_power(path):
    try:
        with open(path) as handle:
            report = json.load(handle)
        return {group: {key: float(report[group][key]) for key in GROUPS}
                for group in ("Total", "Macro")}
    except (OSError, ValueError, KeyError, TypeError) as error:
        fail(f"cannot read {path}: {error}")


def read_annotation(path):
    """Pins annotated from the activity file and pins left without activity."""
    counts = {}
    try:
        with open(path) as handle:
            for line in handle:
                match = re.fullmatch(r"\s*(\w+)\s+(\d+)\s*", line)
                if match:
                    counts[match.group(1)] = int(match.group(2))
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    if "saif" not in counts or "unannotated" not in counts:
        fail(f"no saif and unannotated counts in {path}")
    return counts["saif"], sum(counts.values())


def read_unknown(path):
    try:
        with open(path) as handle:
            text = handle.read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    match = re.search(r"^nets (\d+), unknown for part of the window (\d+)$", text, re.MULTILINE)
    if not match:
        fail(f"no net counts in {path}")
    return int(match.group(2)), int(match.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--window", required=True)
    parser.add_argument("--folder", required=True)
    parser.add_argument("--min-annotated", type=float, required=True)
    arguments = parser.parse_args()

    power = read_power(os.path.join(arguments.folder, "power.json"))
    annotated, pins = read_annotation(os.path.join(arguments.folder, "annotation.txt"))
    unknown, nets = read_unknown(os.path.join(arguments.folder, "activity.txt"))

    total = power["Total"]["total"]
    if total <= 0:
        fail(f"total power {total} W")
    share = 100.0 * annotated / pins if pins else 0.0
    row = (arguments.unit, arguments.window,
           *(f"{1e3 * power['Total'][key]:.4f}" for key in GROUPS[3:] + GROUPS[:3]),
           f"{1e3 * power['Macro']['total']:.4f}",
           f"{100.0 * power['Macro']['total'] / total:.1f}%",
           f"{annotated}/{pins} ({share:.1f}%)",
           f"{unknown}/{nets}")
    with open(os.path.join(arguments.folder, "summary.txt"), "w") as handle:
        handle.write("  ".join(f"{name:>14}" for name in HEADER) + "\n")
        handle.write("  ".join(f"{value:>14}" for value in row) + "\n")
    if share < arguments.min_annotated:
        fail(f"{share:.1f}% of pins annotated from the simulation, "
             f"under {arguments.min_annotated:g}%")


if __name__ == "__main__":
    main()
