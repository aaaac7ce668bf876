#!/usr/bin/env python3
# =============================================================================
# apply.py : list mutants and apply one to a copy
# =============================================================================

"""Usage: scripts/mutants/apply.py list TABLE TEST..
       scripts/mutants/apply.py apply TABLE ID FOLDER"""

import csv
import shutil
import sys

LINE_GONE = 3


def read_table(table):
    with open(table, newline="") as handle:
        return list(csv.DictReader(handle))


def code_of(text):
    return text.split("//", 1)[0].strip()


def apply(row, folder):
    shutil.rmtree(folder, ignore_errors=True)
    for tree in ("rtl", "dv"):
        shutil.copytree(tree, f"{folder}/{tree}")

    path = f"{folder}/{row['file']}"
    with open(path) as handle:
        lines = handle.readlines()

    # A line that has moved is found by its text, if that is unique.
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and code_of(lines[number]) == row["old"]):
        matches = [index for index, text in enumerate(lines) if code_of(text) == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]

    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "list":
        tests = set(sys.argv[3:])
        print(" ".join(row["id"] for row in read_table(sys.argv[2]) if row["test"] in tests))
    elif len(sys.argv) == 5 and sys.argv[1] == "apply":
        rows = [row for row in read_table(sys.argv[2]) if row["id"] == sys.argv[3]]
        if len(rows) != 1:
            sys.exit(f"apply.py: no mutant {sys.argv[3]}")
        if not apply(rows[0], sys.argv[4]):
            print(f"apply.py: the line of {sys.argv[3]} is gone", file=sys.stderr)
            sys.exit(LINE_GONE)
        print(rows[0]["test"])
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
