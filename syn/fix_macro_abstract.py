#!/usr/bin/env python3
# =============================================================================
# fix_macro_abstract.py : register file abstract with stripes clear of pins
# =============================================================================

"""Copy of the register file abstract with its power stripes clear of the pins."""

import argparse
import re
import sys

# -----------------------------------------------------------------------------
# Expected shape of the platform's abstract
# -----------------------------------------------------------------------------

# The M4 power stripes of fakeregfile_128x64 run from 0.048 um to 8.312 um,
# so they end 24 nm from the M4 signal pins at the left edge (0 to 0.024 um).
# M4 wants 40 nm at a convex corner, and the router's pin access meets the
# stripes there. The copy ends every stripe at the 0.1 um inset of the M4
# obstruction instead. Apart from two comment lines at the head nothing else
# is changed, and the platform's Liberty view still serves the macro.
MACRO         = "fakeregfile_128x64"
SIZE          = (8.360, 33.600)
PIN_LAYER     = "M4"
PIN_EDGE      = (0.000, 0.024)
SIGNAL_PINS   = 210
POWER_PINS    = {"VDD": "POWER", "VSS": "GROUND"}
STRIPES       = 44
STRIPE_HEIGHT = 0.096
STRIPE_SPAN   = (0.048, 8.312)
OBSTRUCTION   = (0.100, 8.260)

NUMBER = r"-?\d+(?:\.\d+)?"
RECT   = re.compile(rf"^(\s*)RECT\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s*;\s*$")


class Shape(Exception):
    pass


def near(value, expected):
    return abs(value - expected) < 1e-6


# -----------------------------------------------------------------------------
# Reading
# -----------------------------------------------------------------------------

def read_macro(lines):
    """Pins with their use and layer rectangles, and the obstructions."""
    macros = [line.split()[1] for line in lines if line.split()[:1] == ["MACRO"]]
    if macros != [MACRO]:
        raise Shape(f"expected the one macro {MACRO}, found {macros}")

    size = None
    pins = {}
    obstructions = {}
    pin = None
    in_obstruction = False
    layer = None
    for number, line in enumerate(lines):
        words = line.replace(";", " ").split()
        if not words:
            continue
        if words[0] == "SIZE" and pin is None:
            size = (float(words[1]), float(words[3]))
        elif words[0] == "PIN":
            pin = words[1]
            pins[pin] = {"use": None, "rects": []}
            layer = None
        elif words[0] == "END" and pin is not None and words[1:] == [pin]:
            pin = None
        elif words[0] == "OBS":
            in_obstruction = True
            layer = None
        elif words[0] == "END" and in_obstruction and len(words) == 1:
            in_obstruction = False
        elif words[0] == "USE" and pin is not None:
            pins[pin]["use"] = words[1]
        elif words[0] == "LAYER":
            layer = words[1]
        elif words[0] == "RECT":
            match = RECT.match(line)
            if not match:
                raise Shape(f"line {number + 1} not understood: {line.strip()}")
            rect = tuple(float(match.group(index)) for index in range(2, 6))
            if pin is not None:
                pins[pin]["rects"].append((number, layer, rect))
            elif in_obstruction:
                obstructions.setdefault(layer, []).append(rect)
            else:
                raise Shape(f"line {number + 1} is a rectangle outside a pin or OBS")
    if size is None:
        raise Shape("no SIZE")
    return size, pins, obstructions


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def check_shape(size, pins, obstructions):
    """Stripe lines to change, after every check of the expected shape."""
    if not (near(size[0], SIZE[0]) and near(size[1], SIZE[1])):
        raise Shape(f"size {size}, expected {SIZE}")

    signals = [name for name in pins if name not in POWER_PINS]
    if len(signals) != SIGNAL_PINS:
        raise Shape(f"{len(signals)} signal pins, expected {SIGNAL_PINS}")
    for name in signals:
        for number, layer, rect in pins[name]["rects"]:
            if layer != PIN_LAYER or not (near(rect[0], PIN_EDGE[0]) and near(rect[2], PIN_EDGE[1])):
                raise Shape(f"pin {name} at line {number + 1} is not on {PIN_LAYER} "
                            f"from {PIN_EDGE[0]} to {PIN_EDGE[1]} um")

    stripe_lines = []
    for name, use in POWER_PINS.items():
        if name not in pins or pins[name]["use"] != use:
            raise Shape(f"no power pin {name} of use {use}")
        rects = pins[name]["rects"]
        if len(rects) != STRIPES:
            raise Shape(f"{name} has {len(rects)} rectangles, expected {STRIPES}")
        for number, layer, rect in rects:
            if (layer != PIN_LAYER or not near(rect[0], STRIPE_SPAN[0])
                    or not near(rect[2], STRIPE_SPAN[1])
                    or not near(rect[3] - rect[1], STRIPE_HEIGHT)):
                raise Shape(f"{name} stripe at line {number + 1} is not a {PIN_LAYER} stripe "
                            f"from {STRIPE_SPAN[0]} to {STRIPE_SPAN[1]} um, "
                            f"{STRIPE_HEIGHT} um high")
            stripe_lines.append(number)

    blocks = obstructions.get(PIN_LAYER, [])
    if (len(blocks) != 1 or not near(blocks[0][0], OBSTRUCTION[0])
            or not near(blocks[0][2], OBSTRUCTION[1])
            or not near(blocks[0][1], 0.0) or not near(blocks[0][3], SIZE[1])):
        raise Shape(f"{PIN_LAYER} obstruction {blocks}, expected one from "
                    f"{OBSTRUCTION[0]} to {OBSTRUCTION[1]} um over the full height")
    return stripe_lines


# -----------------------------------------------------------------------------
# Writing
# -----------------------------------------------------------------------------

def held_back(line):
    match = RECT.match(line)
    indent = match.group(1)
    bottom, top = match.group(3), match.group(5)
    return (f"{indent}RECT {OBSTRUCTION[0]:.3f} {bottom} "
            f"{OBSTRUCTION[1]:.3f} {top} ;\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--platform", required=True, help="abstract of the platform")
    parser.add_argument("--out", required=True, help="corrected copy")
    args = parser.parse_args()

    try:
        with open(args.platform) as stream:
            lines = stream.readlines()
        stripe_lines = check_shape(*read_macro(lines))
    except (OSError, ValueError, IndexError, Shape) as error:
        print(f"{args.platform}: not the expected abstract of {MACRO}, left alone: {error}")
        return 1

    fixed = list(lines)
    for number in stripe_lines:
        fixed[number] = held_back(lines[number])

    # Confirm the copy
    changed = sum(1 for old, new in zip(lines, fixed) if old != new)
    size, pins, obstructions = read_macro(fixed)
    for name in POWER_PINS:
        for number, _, rect in pins[name]["rects"]:
            if not (near(rect[0], OBSTRUCTION[0]) and near(rect[2], OBSTRUCTION[1])):
                print(f"{args.out}: stripe at line {number + 1} was not moved")
                return 1
    if changed != len(stripe_lines):
        print(f"{args.out}: {changed} lines changed, expected {len(stripe_lines)}")
        return 1

    header = (f"# Copy of the platform's {MACRO} abstract written by fix_macro_abstract.py.\n"
              f"# The M4 power stripes end at {OBSTRUCTION[0]:.3f} and {OBSTRUCTION[1]:.3f} um.\n")
    with open(args.out, "w") as stream:
        stream.write(header)
        stream.writelines(fixed)
    print(f"{args.out}: {changed} stripes of {MACRO} held back to "
          f"{OBSTRUCTION[0]:.3f} to {OBSTRUCTION[1]:.3f} um")
    return 0


if __name__ == "__main__":
    sys.exit(main())
