#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and pick their faults
# =============================================================================

"""Usage: scripts/mutants/draw.py COUNT TABLE REVISION [--weighted] [--added BASE]

With --weighted the rows are shared out over the units so that the whole
table follows their logic lines, and the weights are printed. With --added
only the lines that REVISION adds to BASE in the files of ADDED_SCOPE are
drawn, and the weights follow these lines alone."""

import csv
import fnmatch
import os
import re
import subprocess
import sys

SEED = "gatineau-dba-mutants"
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test"]

# Files of a draw over added lines: the SECDED code, the RAM wrappers, the
# register unit's error view and table scrub, the report ingress and the
# units that keep their state RAMs under the code
ADDED_SCOPE = [
    "rtl/gdb_secded_*.sv",
    "rtl/gdb_ram_*.sv",
    "rtl/gdb_regs_ecc.sv",
    "rtl/gdb_regs_table_*.sv",
    "rtl/gdb_ecc_report.sv",
    "rtl/gdb_report_ingress.sv",
    "rtl/gdb_ingress_*.sv",
    "rtl/gdb_solver*.sv",
    "rtl/gdb_credit_engine.sv",
    "rtl/gdb_traffic_monitor.sv",
    "rtl/gdb_grant_output*.sv",
    "rtl/gdb_burst_*.sv",
    "rtl/gdb_placer*.sv",
]
# The two scrub helpers are about to become one, so their lines are left out.
ADDED_EXCLUDED = ["rtl/gdb_ram_scrub*.sv"]

# A file that two unit tests read equally goes to the faster one. The
# register unit's code tests run on their own in regs_ecc, in a fraction of
# the cycles of tb_regs.
PREFERRED_TESTS = {"regs": "regs_ecc"}

# -----------------------------------------------------------------------------
# Fault operators, in the fixed order in which they are tried
# -----------------------------------------------------------------------------

# Binary operators are written with spaces by the formatter, which keeps
# part-selects, ranges and non-blocking assignments out of these patterns.
SWAPS = [
    ("eq_to_ne", r"(?<=[\w)\]'] )==(?= )", "!="),
    ("ne_to_eq", r"(?<=[\w)\]'] )!=(?= )", "=="),
    ("lt_to_le", r"(?<=[\w)\]'] )<(?= [\w(!~'])", "<="),
    ("le_to_lt", r"(?<=[\w)\]'] )<=(?= [\w(!~'])", "<"),
    ("gt_to_ge", r"(?<=[\w)\]'] )>(?= [\w(!~'])", ">="),
    ("ge_to_gt", r"(?<=[\w)\]'] )>=(?= [\w(!~'])", ">"),
    ("add_to_sub", r"(?<=[\w)\]'] )\+(?= [\w(~'])", "-"),
    ("sub_to_add", r"(?<=[\w)\]'] )-(?= [\w(~'])", "+"),
    ("and_to_or", r"(?<=[\w)\]'] )&&(?= )", "||"),
    ("or_to_and", r"(?<=[\w)\]'] )\|\|(?= )", "&&"),
    ("bitand_to_bitor", r"(?<=[\w)\]'] )&(?= [\w(~!'])", "|"),
    ("bitor_to_bitand", r"(?<=[\w)\]'] )\|(?= [\w(~!'])", "&"),
]

OPERATORS = [name for name, _, _ in SWAPS[:6]] + [
    "invert_condition",
    SWAPS[6][0],
    SWAPS[7][0],
    "constant_off_by_one",
    SWAPS[8][0],
    SWAPS[9][0],
    "swap_mux_arms",
    SWAPS[10][0],
    SWAPS[11][0],
    "stuck_enable",
]

CONTROL_NAMES = re.compile(
    r"(valid|ready|state|enable|_en\b|busy|done|start|full|empty|last|pending"
    r"|active|sleep|write|read|push|pop|stall|hold|error|flag|mark|select"
    r"|fire|take|accept|request|ack|wait|clear|load|step|advance|go\b)"
)
ENABLE_NAMES = re.compile(
    r"^\s*(assign\s+)?\w*(enable|_en|valid|ready|push|pop|write|start|load|step)(_nxt)?"
    r"(\[[^\]]*\])?\s*=\s*[^=]"
)
DECLARATION_START = re.compile(
    r"^\s*(logic|wire|reg|int|bit|parameter|localparam|typedef|input|output)\b"
)
DECLARATION = re.compile(
    r"^\s*(logic|input|output|inout|wire|reg|int|bit|parameter|localparam|typedef"
    r"|module|import|genvar|function|task|return|for\b|always|end|begin|case|unique"
    r"|default|endcase|endmodule|\)|`)"
)


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def invert_condition(code):
    match = re.match(r"^(\s*(?:end else |else )?if )\((.*)\)( begin)?$", code)
    if not match or not balanced(match.group(2)) or "i_rst_n" in match.group(2):
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def constant_off_by_one(code):
    match = re.search(r"\b(\d+)'([dbh])([0-9a-fA-F_]+)\b", code)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3)
        value = int(digits.replace("_", ""), {"d": 10, "b": 2, "h": 16}[base])
        value = value - 1 if value == (1 << width) - 1 else value + 1
        text = {"d": str(value), "b": format(value, "b"), "h": format(value, "x")}[base]
        if base != "d":
            text = text.zfill(len(digits.replace("_", "")))
        return code[: match.start()] + f"{width}'{base}{text}" + code[match.end():]
    for match in re.finditer(r"(?<![\w'.\[:])(\d+)(?![\w'.\]:{])", code):
        # Widths of casts and indexes are left alone.
        if "[" in code[: match.start()].rsplit("]", 1)[-1]:
            continue
        if re.match(r"[^()]*\)'", code[match.end():]):
            continue
        value = int(match.group(1))
        return code[: match.start()] + str(value + 1) + code[match.end():]
    return None


def swap_mux_arms(code):
    outside = re.sub(r"\[[^\]]*\]", lambda m: "_" * len(m.group(0)), code)
    if outside.count("?") != 1 or outside.count(":") != 1 or not code.endswith(";"):
        return None
    question, colon = outside.index("?"), outside.index(":")
    if colon < question:
        return None
    first = code[question + 1 : colon].strip()
    second = code[colon + 1 : -1].strip()
    if not first or not second or first == second:
        return None
    return f"{code[: question + 1]} {second} : {first};"


def stuck_enable(code):
    match = ENABLE_NAMES.match(code)
    if not match or not code.endswith(";"):
        return None
    value = code.split("=", 1)[1]
    if not re.search(r"&&|\|\||!|==|[<>]", value) or value.strip() == "1'b1;":
        return None
    return code.split("=", 1)[0] + "= 1'b1;"


def swap(code, pattern, replacement):
    for match in re.finditer(pattern, code):
        # The first <= after a bare target is a non-blocking assignment.
        if re.fullmatch(r"\s*[\w.]+(\[[^\]]*\])*\s*", code[: match.start()]):
            continue
        # Widths of casts are left alone.
        if re.match(r"[^()]*\)'", code[match.end():]):
            continue
        return code[: match.start()] + replacement + code[match.end():]
    return None


def mutate(code, operator):
    """The line with the fault, or None where the operator does not apply."""
    for name, pattern, replacement in SWAPS:
        if name == operator:
            return swap(code, pattern, replacement)
    return {
        "invert_condition": invert_condition,
        "constant_off_by_one": constant_off_by_one,
        "swap_mux_arms": swap_mux_arms,
        "stuck_enable": stuck_enable,
    }[operator](code)


# -----------------------------------------------------------------------------
# Files, their unit tests and the candidate lines
# -----------------------------------------------------------------------------


# The draw reads the files of one commit, so that it can be repeated.
def git_files(revision, pattern):
    names = subprocess.run(
        ["git", "ls-tree", "-r", "--name-only", revision],
        capture_output=True, text=True, check=True,
    ).stdout.split()
    return sorted(name for name in names if fnmatch.fnmatch(name, pattern))


def git_lines(revision, path):
    return subprocess.run(
        ["git", "show", f"{revision}:{path}"], capture_output=True, text=True, check=True,
    ).stdout.splitlines()


def added_lines(base, revision, path):
    """Numbers of the lines of path at revision that are new since base."""
    diff = subprocess.run(
        ["git", "diff", "-U0", "--no-color", base, revision, "--", path],
        capture_output=True, text=True, check=True,
    ).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + count))
    return numbers


def in_scope(path):
    return (any(fnmatch.fnmatch(path, pattern) for pattern in ADDED_SCOPE)
            and not any(fnmatch.fnmatch(path, pattern) for pattern in ADDED_EXCLUDED))


def list_files(revision, list_file):
    files = []
    for line in git_lines(revision, list_file):
        line = line.strip()
        if line.startswith("-f "):
            files += list_files(revision, line[3:].strip())
        elif line and not line.startswith(("//", "#", "+", "-")):
            files.append(line)
    return files


def unit_tests(revision):
    """Each RTL file goes with the unit test that reads the fewest RTL files."""
    owner = {}
    # The top is left to the top-level tests.
    skipped = {"rtl/gdb_top.sv"}
    for test_list in git_files(revision, "dv/unit/*/test.f"):
        test = os.path.basename(os.path.dirname(test_list))
        rtl = [path for path in list_files(revision, test_list) if path.startswith("rtl/")]
        for path in rtl:
            if path in skipped:
                continue
            if path not in owner or len(rtl) < owner[path][1]:
                owner[path] = (test, len(rtl))
            elif len(rtl) == owner[path][1] and PREFERRED_TESTS.get(owner[path][0]) == test:
                owner[path] = (test, len(rtl))
    return {path: test for path, (test, _) in owner.items()}


def candidates(revision, path):
    """Lines of logic outside the assertion blocks, each as (line, code)."""
    lines = []
    skipping = False
    block = None
    text_lines = git_lines(revision, path)
    # A line must be unique in its file, so that it is found after it moves.
    counts = {}
    for text in text_lines:
        code = strip_comment(text).strip()
        counts[code] = counts.get(code, 0) + 1
    for number, text in enumerate(text_lines, start=1):
        code = strip_comment(text)
        if text.startswith("`ifndef SYNTHESIS"):
            skipping = True
        elif skipping and text.startswith("`endif"):
            skipping = False

        # Module headers, functions and declarations over several lines
        if block is None:
            if re.match(r"^\s*module\b", code):
                block = r"^\);"
            elif re.match(r"^\s*function\b", code):
                block = r"^\s*endfunction\b"
            elif DECLARATION_START.match(code) and ";" not in code:
                block = r".*;"
        elif re.match(block, code):
            block = None
            continue
        if block is not None or skipping or not code.strip():
            continue
        if "i_rst_n" in code or "$" in code or counts[code.strip()] > 1:
            continue

        # Constant values alone: reset values, defaults and enumerations
        if re.match(r"^\s*[\w.\[\]]+\s*(<=|=)\s*[\w']+[;,]?$", code):
            continue
        if re.match(r"^\s*[A-Z][A-Z0-9_]*\s*=", code):
            continue
        if DECLARATION.match(code) and not code.lstrip().startswith("end else if ("):
            continue
        # Parameters of instances shape the design rather than its logic.
        if re.match(r"^\s*\.[A-Z]", code):
            continue
        # Conditions on parameters alone choose generate branches.
        if re.match(r"^\s*if \(([^a-z]*)\)", code):
            continue
        lines.append((number, code))
    return lines


def is_control(code):
    body = code.strip()
    if re.match(r"^(end else |else )?if \(", body) or "?" in body:
        return True
    target = re.match(r"^(assign\s+)?([\w.\[\]]+)\s*(<=|=)(?!=)", body)
    value = body[target.end():] if target else body
    if re.search(r" (==|!=|<|<=|>|>=|&&|\|\|) ", value) or re.search(r"(^|[ (])!\w", value):
        return True
    name = target.group(2) if target else ""
    return bool(CONTROL_NAMES.search(name)) and "data" not in name


def shuffle(items, count):
    """shuf over a fixed byte stream, one item per line."""
    stream = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pbkdf2", "-nosalt", "-pass", f"pass:{SEED}"],
        input=b"\0" * (1 << 20),
        capture_output=True,
        check=True,
    ).stdout
    source = os.path.join(os.environ.get("TMPDIR", "/tmp"), f"mutant-draw-{os.getpid()}")
    with open(source, "wb") as handle:
        handle.write(stream)
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.remove(source)
    return result.stdout.split()


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------


def unit_quotas(count, lines, drawn, floor=0):
    """Rows of each unit, by the largest remainder of its weight.

    A unit's weight is the number of rows that its share of the logic lines
    would give it in the whole table, less the rows it already has. With a
    floor, every unit first takes that many rows, and the rest are shared
    out by weight."""
    total_rows = count + sum(drawn.values())
    total_lines = sum(lines.values())
    weights = {
        unit: max(0.0, total_rows * lines[unit] / total_lines - drawn.get(unit, 0))
        for unit in lines
    }
    scale = (count - floor * len(lines)) / sum(weights.values())
    shares = {unit: floor + weight * scale for unit, weight in weights.items()}
    quotas = {unit: int(share) for unit, share in shares.items()}
    order = sorted(shares, key=lambda unit: (quotas[unit] - shares[unit], unit))
    for unit in order[: count - sum(quotas.values())]:
        quotas[unit] += 1
    # With a floor the shares are printed, since they hold the floor's rows.
    return (shares if floor else weights), quotas


def class_quotas(quotas, pools, count):
    """Half of each unit's rows in control logic, the odd ones in turn."""
    split = {}
    for unit, quota in quotas.items():
        split[unit] = {"control": quota // 2, "data": quota // 2}
    odd = sorted((unit for unit, quota in quotas.items() if quota % 2),
                 key=lambda unit: (-quotas[unit], unit))
    for index, unit in enumerate(odd):
        kind = "control" if index % 2 == 0 else "data"
        split[unit][kind] += 1
    # A unit short of data lines takes control lines in their place, and
    # where it can, the next unit whose odd row went to control takes a data
    # row for it, so that the halves stay even.
    for unit, kinds in split.items():
        spare = kinds["data"] - len(pools["data"].get(unit, []))
        if spare > 0:
            kinds["data"] -= spare
            kinds["control"] += spare
            for other in odd:
                if spare == 0:
                    break
                if (other != unit and split[other]["control"] > split[other]["data"]
                        and split[other]["data"] < len(pools["data"].get(other, []))):
                    split[other]["control"] -= 1
                    split[other]["data"] += 1
                    spare -= 1
    for kind in ("control", "data"):
        total = sum(kinds[kind] for kinds in split.values())
        if total != count // 2 + (count % 2 if kind == "control" else 0):
            sys.exit(f"draw.py: {total} {kind} rows, not half of {count}")
    return split


def main():
    arguments = [argument for argument in sys.argv[1:] if argument != "--weighted"]
    weighted = len(arguments) != len(sys.argv) - 1
    base = None
    if "--added" in arguments:
        place = arguments.index("--added")
        if place + 1 >= len(arguments):
            sys.exit(__doc__)
        base = arguments[place + 1]
        del arguments[place : place + 2]
    if len(arguments) != 3:
        sys.exit(__doc__)
    count, table, revision = int(arguments[0]), arguments[1], arguments[2]

    # Rows of earlier draws stay, and their lines are not drawn again.
    rows = []
    if os.path.exists(table):
        with open(table, newline="") as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}

    owners = unit_tests(revision)
    pools = {"control": {}, "data": {}}
    ordered = {"control": [], "data": []}
    codes = {}
    lines = {}
    for path in git_files(revision, "rtl/gdb_*.sv"):
        if path.endswith("_pkg.sv") or path not in owners:
            continue
        added = None
        if base is not None:
            if not in_scope(path):
                continue
            added = added_lines(base, revision, path)
        for number, code in candidates(revision, path):
            if added is not None and number not in added:
                continue
            key = f"{path}:{number}"
            if not any(mutate(code, operator) for operator in OPERATORS):
                continue
            lines[owners[path]] = lines.get(owners[path], 0) + 1
            if (path, str(number)) in taken or (path, code.strip()) in taken_text:
                continue
            codes[key] = code
            kind = "control" if is_control(code) else "data"
            pools[kind].setdefault(owners[path], []).append(key)
            ordered[kind].append(key)

    # One pool per class, or with weights one per class and unit
    units = sorted(lines)
    if weighted:
        # The rows of earlier draws hold none of the added lines.
        drawn = {}
        for row in rows if base is None else []:
            drawn[row["test"]] = drawn.get(row["test"], 0) + 1
        # A draw over added lines gives every unit at least one row, so
        # that the small units of the code and the wrappers are drawn too.
        weights, quotas = unit_quotas(count, lines, drawn, 0 if base is None else 1)
        split = class_quotas(quotas, pools, count)
        print(f"{'unit':<20} {'lines':>6} {'drawn':>6} {'weight':>7} {'control':>8} {'data':>5}")
        for unit in sorted(units, key=lambda unit: (-lines[unit], unit)):
            print(f"{unit:<20} {lines[unit]:>6} {drawn.get(unit, 0):>6} {weights[unit]:>7.2f}"
                  f" {split[unit]['control']:>8} {split[unit]['data']:>5}")
        draws = [(kind, pools[kind].get(unit, []), split[unit][kind])
                 for kind in ("control", "data") for unit in units]
    else:
        draws = [(kind, ordered[kind], count // 2) for kind in ("control", "data")]

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for kind, pool, number_of_rows in draws:
        if number_of_rows == 0:
            continue
        for key in shuffle(pool, number_of_rows):
            path, number = key.rsplit(":", 1)
            code = codes[key]
            applicable = [operator for operator in OPERATORS if mutate(code, operator)]
            operator = applicable[next_id % len(applicable)]
            rows.append({
                "id": f"M{next_id:02d}",
                "file": path,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": code.strip(),
                "new": mutate(code, operator).strip(),
                "test": owners[path],
            })
            next_id += 1

    with open(table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
