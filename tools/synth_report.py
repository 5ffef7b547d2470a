#!/usr/bin/env python3
"""Table of the full-size synthesis stages from the FLOW-040 and FLOW-046 notes of each block."""
import os
import re
import sys

RESULT = re.compile(r"\[FLOW-040\] ([\d,]+) cells, ([\d,]+) of them registers, area ([\d.,]+); "
                    r"the clock of (\d+) ps is (met with|missed by) ([\d.,]+) ps")
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]")
PATH = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)$")


def number(text):
    return float(text.replace(",", ""))


def read_block(folder):
    with open(os.path.join(folder, "flow040.txt")) as handle:
        text = handle.read()
    found = RESULT.search(text)
    if not found:
        raise ValueError("unparsed FLOW-040 note: " + text.strip()[:200])
    cells, registers, area, _, verdict, slack = found.groups()
    slack = number(slack) if verdict == "met with" else -number(slack)
    latest = LATEST.search(text)
    missing = []
    with open(os.path.join(folder, "estimate.txt")) as handle:
        for line in handle:
            path = PATH.match(line.strip())
            if path and float(path.group(3)) < 0:
                missing.append((path.group(1), path.group(2), float(path.group(3))))
    missing.sort(key=lambda row: row[2])
    return {
        "cells": number(cells), "registers": number(registers), "area": number(area), "slack": slack,
        "latest": latest.groups() if latest else ("?", "?"), "missing": missing,
    }


def main():
    folder, blocks = sys.argv[1], sys.argv[2:]
    rows, failed = {}, []
    for block in blocks:
        try:
            rows[block] = read_block(os.path.join(folder, block))
        except (OSError, ValueError) as error:
            failed.append(block)
            print(f"{block}: no result ({error})")

    print(f"{'block':12s} {'cells':>12s} {'registers':>11s} {'area um2':>12s} {'slack ps':>9s}  latest path")
    for block, row in rows.items():
        print(f"{block:12s} {row['cells']:12,.0f} {row['registers']:11,.0f} {row['area']:12,.1f} "
              f"{row['slack']:+9.0f}  {row['latest'][0]} -> {row['latest'][1]}")
    if rows and not failed:
        total = {key: sum(row[key] for row in rows.values()) for key in ("cells", "registers", "area")}
        worst = min(row["slack"] for row in rows.values())
        print(f"{'whole':12s} {total['cells']:12,.0f} {total['registers']:11,.0f} {total['area']:12,.1f} "
              f"{worst:+9.0f}  units and top-level logic, each against the port budgets")

    # The estimate times each module that is built once on its own, against a guess of the times
    # at its ports, so we list its paths only for a block that misses as a whole
    for block, row in rows.items():
        if row["slack"] >= 0:
            continue
        for start, end, slack in row["missing"][:5]:
            print(f"missed: {block} {start} -> {end} {slack:+.1f} ps")

    if failed:
        print("stages without a result: " + " ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
