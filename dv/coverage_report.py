#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line, branch and cover point figures
# =============================================================================

"""Line and branch coverage of rtl/*.sv from merged Verilator data.

Points of all instances and runs are added up, so every figure is per
source file. A line is covered when any point that spans it was hit.
"""

import argparse
import fnmatch
import glob
import os
import re
import sys

FIELD_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"
CODE_TYPES = ("line", "branch")
IGNORED_TYPES = ("toggle", "expr", "fsm_state", "fsm_arc")

WORST_FILES = 10

# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------


def read_points(path):
    """Returns a list of (fields, count) of one coverage data file."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)\s*$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = pattern.match(text)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split(FIELD_SEPARATOR):
                if VALUE_SEPARATOR in item:
                    name, value = item.split(VALUE_SEPARATOR, 1)
                    fields[name] = value
            points.append((fields, int(match.group(2))))
    return points


def expand_lines(text, first):
    """Turns an S field such as 12-14,17 into a set of line numbers."""
    lines = set()
    for part in (text or "").split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    if not lines:
        lines.add(first)
    return lines


class FileCoverage:
    """Lines and branch points of one source file, over all instances."""

    def __init__(self, name):
        self.name = name
        self.lines = {}
        self.branches = {}

    def add(self, fields, count):
        line = int(fields.get("l", "0"))
        kind = fields.get("t", "")
        for number in expand_lines(fields.get("S"), line):
            self.lines[number] = self.lines.get(number, 0) + count
        if kind == "branch":
            key = (line, int(fields.get("n", "0")), fields.get("o", ""))
            self.branches[key] = self.branches.get(key, 0) + count

    def figures(self, waived):
        lines = [count for number, count in self.lines.items() if number not in waived]
        branches = [count for key, count in self.branches.items() if key[0] not in waived]
        return (sum(1 for count in lines if count), len(lines),
                sum(1 for count in branches if count), len(branches))

    def uncovered(self, waived):
        lines = sorted(number for number, count in self.lines.items()
                       if count == 0 and number not in waived)
        branches = sorted(key for key, count in self.branches.items()
                          if count == 0 and key[0] not in waived)
        return lines, branches


def collect(points, rtl_files):
    files = {}
    cover_points = {}
    for fields, count in points:
        kind = fields.get("t", "")
        name = fields.get("f", "")
        if kind in CODE_TYPES:
            if name in rtl_files:
                files.setdefault(name, FileCoverage(name)).add(fields, count)
        elif kind and kind not in IGNORED_TYPES:
            key = (kind, name, fields.get("h", fields.get("o", "")))
            cover_points[key] = cover_points.get(key, 0) + count
    return files, cover_points


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------


def synthesis_off_regions(path):
    """Lines of every `ifndef SYNTHESIS region up to its `else or `endif."""
    lines = set()
    stack = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            word = text.strip().split()
            directive = word[0] if word else ""
            if directive in ("`ifdef", "`ifndef"):
                waived = directive == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS"
                stack.append([waived, number])
            elif directive == "`else" and stack:
                if stack[-1][0]:
                    lines.update(range(stack[-1][1], number + 1))
                stack[-1][0] = False
            elif directive == "`endif" and stack:
                waived, first = stack.pop()
                if waived:
                    lines.update(range(first, number + 1))
    return lines


def function_lines(path, function):
    """Lines of one function from its header to its endfunction."""
    lines = set()
    first = None
    header = re.compile(r"^\s*function\b.*\b" + re.escape(function) + r"\s*\(")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            if first is None and header.search(text):
                first = number
            elif first is not None and re.match(r"^\s*endfunction\b", text):
                lines.update(range(first, number + 1))
                first = None
    return lines


def read_waivers(path, rtl_files, errors, entries, cover_waivers):
    """Returns {file: {line: reason}} from the waiver file.

    Every waiver of a file other than ifndef-SYNTHESIS is also added to
    entries as (waiver line, file, lines), to find those that no longer
    hide anything. A waiver whose first word is "cover" excludes the cover
    bins whose name matches its second word, where * matches any text, and
    is added to cover_waivers as (waiver line, pattern, reason).
    """
    waived = {}
    if not os.path.isfile(path):
        errors.append(f"waiver file {path} is missing")
        return waived
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            if len(words) < 3 or not words[2].strip():
                errors.append(f"{path}:{number}: a waiver needs a file, a range and a reason")
                continue
            pattern, extent, reason = words
            if pattern == "cover":
                cover_waivers.append((number, extent, reason.strip()))
                continue
            names = [name for name in rtl_files if fnmatch.fnmatch(name, pattern)]
            if not names:
                errors.append(f"{path}:{number}: {pattern} names no RTL file")
                continue
            for name in names:
                if extent == "ifndef-SYNTHESIS":
                    lines = synthesis_off_regions(name)
                elif extent.startswith("function:"):
                    lines = set()
                    for function in extent[len("function:"):].split(","):
                        found = function_lines(name, function)
                        if not found:
                            errors.append(f"{path}:{number}: no function {function} in {name}")
                        lines |= found
                else:
                    match = re.fullmatch(r"(\d+)(?:-(\d+))?", extent)
                    if not match:
                        errors.append(f"{path}:{number}: bad range {extent}")
                        break
                    low = int(match.group(1))
                    high = int(match.group(2) or low)
                    lines = set(range(low, high + 1))
                for line in lines:
                    waived.setdefault(name, {})[line] = reason
                if extent != "ifndef-SYNTHESIS":
                    entries.append((number, name, lines))
    return waived


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------


def listed_files(path, seen=None):
    """Source files of a file list, following -f and -F."""
    seen = seen if seen is not None else set()
    names = set()
    if path in seen or not os.path.isfile(path):
        return names
    seen.add(path)
    with open(path, encoding="utf-8") as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            names |= listed_files(words[index + 1], seen)
            index += 1
        elif not word.startswith(("-", "+", "//", "#")):
            names.add(os.path.normpath(word))
        index += 1
    return names


def has_logic(name):
    with open(name, encoding="utf-8", errors="replace") as handle:
        return re.search(r"^\s*(always\w*|assign|function)\b", handle.read(), re.M) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def spans(numbers):
    """Groups sorted line numbers into runs of consecutive lines."""
    runs = []
    for number in numbers:
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return runs


def ranges(numbers):
    """Turns sorted line numbers into compact ranges such as 12-14."""
    return ", ".join(f"{low}" if low == high else f"{low}-{high}" for low, high in spans(numbers))


def source_line(name, number):
    try:
        with open(name, encoding="utf-8", errors="replace") as handle:
            for index, text in enumerate(handle, start=1):
                if index == number:
                    return text.strip()
    except OSError:
        pass
    return ""


def file_table(files, waived, rtl_files, out):
    totals = [0, 0, 0, 0]
    rows = []
    for name in sorted(rtl_files):
        if name not in files:
            continue
        figures = files[name].figures(waived.get(name, {}))
        rows.append((name, figures))
        totals = [total + value for total, value in zip(totals, figures)]
    out.append(f"{'File':<34} {'Lines':>15} {'Branches':>15}")
    for name, (line_hit, line_total, branch_hit, branch_total) in rows:
        out.append(f"{name:<34} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
                   f" {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    return rows, totals


def uncovered_report(files, waived, rtl_files, details_path, verbose):
    """Writes every uncovered line and branch to a file, and returns the
    lines of the worst files, in full or as one line per file."""
    rows = [(name, files[name].figures(waived.get(name, {})))
            for name in sorted(rtl_files) if name in files]
    ranked = sorted(rows, key=lambda row: (row[1][1] - row[1][0]) + (row[1][3] - row[1][2]),
                    reverse=True)
    details = []
    out = []
    for rank, (name, figures) in enumerate(ranked):
        lines, branches = files[name].uncovered(waived.get(name, {}))
        if not lines and not branches:
            continue
        text = [f"{name}: {figures[1] - figures[0]} lines and {figures[3] - figures[2]}"
                f" branches uncovered"]
        for first, last in spans(lines):
            where = f"{first}" if first == last else f"{first}-{last}"
            text.append(f"  line   {where:<10} {source_line(name, first)[:80]}")
        for line, column, arm in branches:
            text.append(f"  branch {line}:{column:<7} {arm:<10} {source_line(name, line)[:80]}")
        details.extend(text)
        if rank < WORST_FILES:
            out.extend(text if verbose else [
                f"  {name:<32} lines {percent(figures[0], figures[1]):5.1f}%"
                f" branches {percent(figures[2], figures[3]):5.1f}%"
                f" ({figures[1] - figures[0]} lines, {figures[3] - figures[2]} branches)"])
    os.makedirs(os.path.dirname(details_path) or ".", exist_ok=True)
    with open(details_path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(details) + "\n")
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--merged", required=True, help="merged coverage data")
    parser.add_argument("--runs", required=True, help="folder of <run>.dat and <run>.result")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--details", required=True, help="file for the uncovered lines")
    parser.add_argument("--lists", nargs="*", default=[], help="file lists of the runs")
    arguments = parser.parse_args()

    errors = []
    rtl_files = sorted(glob.glob("rtl/*.sv"))
    entries = []
    cover_waivers = []
    waived = read_waivers(arguments.waivers, rtl_files, errors, entries, cover_waivers)
    out = []

    # Runs
    results = sorted(glob.glob(os.path.join(arguments.runs, "*.result")))
    if not results:
        errors.append("no coverage run took place")
    out.append("Runs")
    top_points = []
    for result in results:
        run = os.path.basename(result)[: -len(".result")]
        with open(result, encoding="utf-8") as handle:
            status = handle.read().strip()
        data = os.path.join(arguments.runs, run + ".dat")
        if status != "pass":
            errors.append(f"run {run}: {status}")
        elif not os.path.isfile(data) or os.path.getsize(data) == 0:
            errors.append(f"run {run}: no coverage data")
            status = "fail: no coverage data"
        if status != "pass":
            out.append(f"  {run:<44} {status}")
            continue
        run_points = read_points(data)
        if run.startswith("top."):
            top_points.extend(run_points)
        files, _ = collect(run_points, rtl_files)
        figures = [0, 0, 0, 0]
        for name, coverage in files.items():
            figures = [total + value for total, value in
                       zip(figures, coverage.figures(waived.get(name, {})))]
        if not files:
            out.append(f"  {run:<44} no RTL points")
            continue
        out.append(f"  {run:<44} lines {percent(figures[0], figures[1]):5.1f}%"
                   f" branches {percent(figures[2], figures[3]):5.1f}%"
                   f" over {len(files)} files")

    if top_points:
        files, _ = collect(top_points, rtl_files)
        figures = [0, 0, 0, 0]
        for name, coverage in files.items():
            figures = [total + value for total, value in
                       zip(figures, coverage.figures(waived.get(name, {})))]
        out.append(f"  {'top-level tests together':<44} lines {percent(figures[0], figures[1]):5.1f}%"
                   f" branches {percent(figures[2], figures[3]):5.1f}%")

    # Files
    if not os.path.isfile(arguments.merged):
        errors.append("no merged coverage data")
        points = []
    else:
        points = read_points(arguments.merged)
    files, cover_points = collect(points, rtl_files)
    out.append("")
    rows, totals = file_table(files, waived, rtl_files, out)
    built = set()
    for path in arguments.lists:
        built |= listed_files(path)
    for name in rtl_files:
        if name in files:
            continue
        if name not in built and has_logic(name):
            out.append(f"{name:<34} no data: no coverage run builds it")
            errors.append(f"{name} is built by no coverage run")
        else:
            out.append(f"{name:<34} no points: continuous assignments, instances or types")
    waived_lines = 0
    waived_branches = 0
    for name, lines in sorted(waived.items()):
        coverage = files.get(name)
        if coverage:
            waived_lines += sum(1 for line in lines if line in coverage.lines)
            waived_branches += sum(1 for key in coverage.branches if key[0] in lines)
    for number, name, lines in entries:
        coverage = files.get(name)
        if not coverage:
            continue
        missed_lines, missed_branches = coverage.uncovered({})
        if not any(line in lines for line in missed_lines) and \
           not any(key[0] in lines for key in missed_branches):
            out.append(f"Waiver {arguments.waivers}:{number} hides nothing uncovered any more")
    out.append(f"Waived: {waived_lines} lines and {waived_branches} branches"
               f" (see {arguments.waivers})")

    # Worst files and their uncovered cases
    out.append("")
    out.append(f"Uncovered lines and branches of the worst {WORST_FILES} files"
               f" (all files in {arguments.details})")
    out.extend(uncovered_report(files, waived, rtl_files, arguments.details, True))
    if top_points:
        top_details = os.path.splitext(arguments.details)[0] + "_top.txt"
        out.append("")
        out.append(f"Worst {WORST_FILES} files of the top-level tests alone"
                   f" (all files in {top_details})")
        out.extend(uncovered_report(collect(top_points, rtl_files)[0], waived, rtl_files,
                                    top_details, False))

    # Cover points of the testbenches
    out.append("")
    groups = {}
    patterns = [(number, re.compile(re.escape(pattern).replace(r"\*", ".*") + "$"), reason)
                for number, pattern, reason in cover_waivers]
    used = set()
    excluded = {}
    for (kind, name, point), count in cover_points.items():
        group = point.rsplit(".", 1)[0] if kind == "covergroup" else f"{kind} {name}"
        groups.setdefault(group, []).append((point, count))
        for number, pattern, reason in patterns:
            if pattern.match(point):
                used.add(number)
                if count:
                    out.append(f"Waiver {arguments.waivers}:{number} excludes {point},"
                               f" which was hit")
                else:
                    excluded[point] = reason
    for number, pattern, reason in patterns:
        if number not in used:
            errors.append(f"{arguments.waivers}:{number}: the cover waiver names no bin")
    hit_bins = sum(1 for count in cover_points.values() if count)
    missed_bins = len(cover_points) - hit_bins - len(excluded)
    out.append(f"Cover points: {hit_bins} of {len(cover_points)} bins hit, {len(excluded)}"
               f" excluded, {missed_bins} missed")
    for group in sorted(groups):
        bins = groups[group]
        missed = sorted(point.rsplit(".", 1)[-1] for point, count in bins
                        if not count and point not in excluded)
        text = f"  {group:<48} {sum(1 for _, count in bins if count):>3}/{len(bins):<3}"
        if missed:
            text += " missed " + " ".join(missed)[:200]
        out.append(text)
    for point in sorted(excluded):
        out.append(f"  excluded {point}: {excluded[point]}")

    # Figures
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    out.append("")
    for error in errors:
        out.append(f"coverage error: {error}")
    out.append(f"coverage: lines {line_figure:.1f}% ({totals[0]}/{totals[1]}), branches"
               f" {branch_figure:.1f}% ({totals[2]}/{totals[3]}) (target {arguments.target:g}%)")
    print("\n".join(out))

    if errors or not totals[1]:
        return 1
    if line_figure < arguments.target or branch_figure < arguments.target:
        print("coverage: below target")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
