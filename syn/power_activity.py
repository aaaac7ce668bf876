#!/usr/bin/env python3
# =============================================================================
# power_activity.py : net activity of a netlist run onto cell pins
# =============================================================================

"""Activity of the nets of a netlist run given to the pins of its cells."""

import argparse
import re
import sys

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_?]+|\d+"
                   r"|[()\[\]{}.,;:#=]|\S")
SAIF_TOKEN = re.compile(r'\(|\)|"[^"]*"|(?:\\.|[^\s()\\])+')
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1", "tri"}


def saif_unescape(name):
    return re.sub(r"\\(.)", r"\1", name)


def saif_escape(name):
    return re.sub(r"([^A-Za-z0-9_])", r"\\\1", name)


def instance_name(name):
    """Instance names are matched as written, and may hold brackets and dots."""
    if not re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$\[\].]*", name):
        sys.exit(f"power_activity.py: instance name {name} cannot be written")
    return name


def read_saif(path, scope):
    """Header values and the activity of the nets at the scope, by name."""
    with open(path) as handle:
        tokens = SAIF_TOKEN.findall(handle.read())
    header = {}
    nets = {}
    path_names = []
    wanted = scope.split("/")
    position = 0
    depth_stack = []
    while position < len(tokens):
        token = tokens[position]
        if token == "(" and position + 1 < len(tokens):
            keyword = tokens[position + 1]
            if keyword in ("TIMESCALE", "DURATION", "DIVIDER"):
                end = tokens.index(")", position)
                header[keyword] = " ".join(tokens[position + 2:end])
                position = end + 1
                continue
            if keyword == "INSTANCE":
                path_names.append(saif_unescape(tokens[position + 2]))
                depth_stack.append("INSTANCE")
                position += 3
                continue
            if keyword == "NET" and path_names == wanted:
                position += 2
                while tokens[position] == "(":
                    name = saif_unescape(tokens[position + 1])
                    position += 2
                    values = {}
                    while tokens[position] == "(":
                        values[tokens[position + 1]] = int(tokens[position + 2])
                        position += 4
                    nets[name] = values
                    position += 1
                depth_stack.append("NET")
                continue
            depth_stack.append(keyword)
            position += 2
            continue
        if token == ")":
            if depth_stack and depth_stack.pop() == "INSTANCE":
                path_names.pop()
        position += 1
    return header, nets


def net_names(tokens, position):
    """Net names of one connection expression, most significant bit first."""
    names = []
    depth = 0
    current = None
    while True:
        token = tokens[position]
        if token == "(":
            depth += 1
        elif token == ")":
            if depth == 0:
                break
            depth -= 1
        elif token in "{},":
            pass
        elif token == "[":
            index = tokens[position + 1]
            if tokens[position + 2] != "]" or current is None:
                raise ValueError(f"unsupported part select near {current}")
            names[-1] = f"{current}[{index}]"
            position += 2
        elif "'" in token:
            names.append(None)
            current = None
        else:
            current = token[1:] if token.startswith("\\") else token
            names.append(current)
        position += 1
    return names, position


def read_netlist(path, top):
    """Cell instances of the top module as (cell, name, {pin: [nets]})."""
    with open(path) as handle:
        tokens = TOKEN.findall(handle.read())
    try:
        start = next(index for index in range(len(tokens) - 1)
                     if tokens[index] == "module" and tokens[index + 1].lstrip("\\") == top)
    except StopIteration:
        sys.exit(f"power_activity.py: {path} does not define {top}")
    position = tokens.index(";", start) + 1
    instances = []
    while tokens[position] != "endmodule":
        token = tokens[position]
        if token in KEYWORDS:
            position = tokens.index(";", position) + 1
            continue
        cell = token
        name = tokens[position + 1]
        name = name[1:] if name.startswith("\\") else name
        if tokens[position + 2] != "(":
            sys.exit(f"power_activity.py: unexpected text after instance {name} of {cell}")
        position += 3
        pins = {}
        while tokens[position] != ")":
            if tokens[position] == ",":
                position += 1
                continue
            if tokens[position] != "." or tokens[position + 2] != "(":
                sys.exit(f"power_activity.py: connection by order in instance {name} of {cell}")
            pin = tokens[position + 1]
            nets, position = net_names(tokens, position + 3)
            pins[pin] = nets
            position += 1
        instances.append((cell, name, pins))
        position += 2
    return instances


# The simulator writes the nets of the block but stops at library cells, and
# the power analysis matches names to pins only, so it would find the ports
# alone. Every cell pin is written as an entry of its own instance with the
# activity of its net.
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--saif", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--scope", required=True)
    parser.add_argument("--window", nargs=2, type=int, required=True)
    parser.add_argument("--time-unit", required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    header, nets = read_saif(arguments.saif, arguments.scope)
    for keyword in ("TIMESCALE", "DURATION"):
        if keyword not in header:
            sys.exit(f"power_activity.py: no {keyword} in {arguments.saif}")
    if not nets:
        sys.exit(f"power_activity.py: no nets of {arguments.scope} in {arguments.saif}")
    if header["TIMESCALE"] != arguments.time_unit:
        sys.exit(f"power_activity.py: time unit {header['TIMESCALE']} in {arguments.saif}, "
                 f"not {arguments.time_unit}")
    # The file must cover the window to within a thousandth
    window = arguments.window[1] - arguments.window[0]
    duration = int(header["DURATION"])
    if window <= 0 or abs(duration - window) > window / 1000:
        sys.exit(f"power_activity.py: {arguments.saif} covers {duration}, "
                 f"not the window of {window}")
    unknown = sum(1 for values in nets.values() if values.get("TX", 0) > 0)

    def entry(pin, values):
        fields = " ".join(f"({key} {values[key]})" for key in ("T0", "T1", "TX", "TC")
                          if key in values)
        return f"({saif_escape(pin)} {fields})"

    pins_total = 0
    pins_found = 0
    constants = 0
    lines = ["(SAIFILE", '(SAIFVERSION "2.0")', '(DIRECTION "backward")', "(DESIGN )",
             '(PROGRAM_NAME "power_activity.py")', "(DIVIDER / )",
             f"(TIMESCALE {header['TIMESCALE']})", f"(DURATION {header['DURATION']})"]
    levels = arguments.scope.split("/")
    lines.extend(f"(INSTANCE {instance_name(level)}" for level in levels)
    lines.append("(NET")
    lines.extend(entry(name, values) for name, values in sorted(nets.items()))
    lines.append(")")
    for cell, name, pins in read_netlist(arguments.netlist, arguments.top):
        entries = []
        for pin, connected in pins.items():
            width = len(connected)
            for bit, net in enumerate(connected):
                pin_name = pin if width == 1 else f"{pin}[{width - 1 - bit}]"
                pins_total += 1
                if net is None:
                    constants += 1
                elif net in nets:
                    pins_found += 1
                    entries.append(entry(pin_name, nets[net]))
        if entries:
            lines.append(f"(INSTANCE {instance_name(name)}")
            lines.append("(NET")
            lines.extend(entries)
            lines.append(")")
            lines.append(")")
    lines.extend(")" for _ in levels)
    lines.append(")")
    with open(arguments.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    connected = pins_total - constants
    share = 100.0 * pins_found / connected if connected else 0.0
    print(f"nets {len(nets)}, unknown for part of the window {unknown}")
    print(f"cell pins {pins_total}, tied to constants {constants}, "
          f"with simulated activity {pins_found} of {connected} ({share:.1f}%)")


if __name__ == "__main__":
    main()
