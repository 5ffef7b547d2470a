#!/usr/bin/env python3
"""Prove the rows of equivalent.tsv that name an equivalence script."""
import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")


def read_rows(path):
    with open(path) as handle:
        return [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]


def prove(row, script):
    ident, _unit, path, number, _kind, old_text, new_text, _test = row
    work = os.path.join(ROOT, "build", "eqy", ident)
    os.makedirs(work, exist_ok=True)

    # the script reads the mutated copy from the build folder
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.readlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old_text:
        return "line gone"
    lines[index] = lines[index].replace(old_text, new_text, 1)
    with open(os.path.join(work, os.path.basename(path)), "w") as handle:
        handle.writelines(lines)

    result = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "run"), os.path.join(ROOT, script)],
                            cwd=ROOT, capture_output=True, text=True)
    return "proved" if result.returncode == 0 else "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = {row[0]: row for row in read_rows(TABLE)}
    failed = 0
    for ident, _how, script in (row[:3] for row in read_rows(EQUIVALENT)):
        if args.ids and ident not in args.ids or script == "-":
            continue
        status = prove(rows[ident], script)
        failed += status != "proved"
        print(f"{ident}  {status}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
