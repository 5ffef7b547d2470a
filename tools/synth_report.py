#!/usr/bin/env python3
"""Table of the full-size synthesis stages from the FLOW-040 and FLOW-046 notes of each block."""
import os
import re
import sys

RESULT = re.compile(r"\[FLOW-040\] ([\d,]+) cells, ([\d,]+) of them registers, area ([\d.,]+); "
                    r"the clock of (\d+) ps is (met with|missed by) ([\d.,]+) ps")
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)(?:[,;]| in module)")
MODULE = re.compile(r"^Module (\S+):")
PATH = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)$")
ELAPSED = re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)")
RESIDENT = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")


def number(text):
    return float(text.replace(",", ""))


def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def read_usage(folder):
    with open(os.path.join(folder, "time.txt")) as handle:
        text = handle.read()
    elapsed = ELAPSED.search(text)
    resident = RESIDENT.search(text)
    if not elapsed or not resident:
        raise ValueError("no wall time or peak memory in time.txt")
    return seconds(elapsed.group(1)), int(resident.group(1)) / 1e6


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
    module = None
    with open(os.path.join(folder, "estimate.txt")) as handle:
        for line in handle:
            found_module = MODULE.match(line)
            path = PATH.match(line.strip())
            if found_module:
                module = found_module.group(1)
            elif path and float(path.group(3)) < 0:
                missing.append((module, path.group(1), path.group(2), float(path.group(3))))
    missing.sort(key=lambda row: row[3])
    wall, memory = read_usage(folder)
    return {
        "cells": number(cells), "registers": number(registers), "area": number(area), "slack": slack,
        "latest": latest.groups() if latest else ("?", "?"), "missing": missing,
        "wall": wall, "memory": memory,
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

    print(f"{'block':12s} {'cells':>12s} {'registers':>11s} {'area um2':>12s} {'slack ps':>9s} "
          f"{'wall s':>7s} {'peak GB':>7s}  latest path")
    for block, row in rows.items():
        print(f"{block:12s} {row['cells']:12,.0f} {row['registers']:11,.0f} {row['area']:12,.1f} "
              f"{row['slack']:+9.0f} {row['wall']:7.0f} {row['memory']:7.1f}  "
              f"{row['latest'][0]} -> {row['latest'][1]}")

    # The whole is the sum of the unit stages and the top-level stage, whose units are black
    # boxes, so each cell is counted once. Its wall time is that of the stages one after another.
    if rows and not failed:
        total = {key: sum(row[key] for row in rows.values())
                 for key in ("cells", "registers", "area", "wall")}
        worst = min(row["slack"] for row in rows.values())
        peak = max(row["memory"] for row in rows.values())
        print(f"{'whole':12s} {total['cells']:12,.0f} {total['registers']:11,.0f} {total['area']:12,.1f} "
              f"{worst:+9.0f} {total['wall']:7.0f} {peak:7.1f}  sum of the stages, each against the "
              f"port budgets")

    # The estimate times each module that is built apart against a share of the period at its
    # ports, so a path may be listed in two modules, each with the share it was given
    for block, row in rows.items():
        if row["slack"] >= 0:
            continue
        for module, start, end, slack in row["missing"][:6]:
            print(f"missed: {block} in {module}: {start} -> {end} {slack:+.1f} ps")

    if failed:
        print("stages without a result: " + " ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
