#!/usr/bin/env python3
"""Draw mutant lines from the RTL with shuf and pick each one's fault from a fixed operator list.

Rows are only ever added: an existing table is kept and new rows get the next numbers. With
--relocate, rows whose line moved are given its new number, and rows whose line is gone from the
RTL leave the table, which is the one way a row leaves it besides not building.
"""
import argparse
import os
import random
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = ["ingress", "cdc", "tr", "mimo", "srcmon", "foe", "cpr", "frm", "demap", "seq", "csr"]
CONTROL_UNITS = {"seq", "csr"}
CONTROL_WORDS = re.compile(
    r"valid|state|lock|count|_cnt|enable|_en\b|swap|pending|full|empty|pointer|_ptr|"
    r"hold|restart|timeout|hit|miss|commit|sticky|irq|ready|last|suspect")

# Fixed operator list, tried in this order from a random start for each line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    ("&&", "||"), ("||", "&&"), (" + ", " - "), (" - ", " + "), (">>>", ">>"),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" & ", " | "), (" | ", " & "), (" ^ ", " | "),
]


def candidate_lines(unit):
    lines = []
    folder = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".v"):
            continue
        path = os.path.join("rtl", unit, name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                code = text.split("//", 1)[0]
                if "<=" not in code and "assign" not in code and "if (" not in code:
                    continue
                if any(old in code[mutable_region(code):] for old, _ in OPERATORS):
                    lines.append((path, number, text.rstrip("\n")))
    return lines


def is_control(unit, text):
    return unit in CONTROL_UNITS or bool(CONTROL_WORDS.search(text))


def shuf(items, seed):
    source = "\n".join(str(index) for index in range(len(items)))
    result = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"], input=source,
                            capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


NONBLOCKING = re.compile(r"^\s*[\w\[\]\.:+\-*() ]+?<=")
CONTINUOUS = re.compile(r"^\s*assign\s+[^=]+=")


def mutable_region(code):
    """Start of the part of a line that an operator may change: the right-hand side or a condition."""
    match = NONBLOCKING.match(code) or CONTINUOUS.match(code)
    return match.end() if match else 0


def mutate(text, rng):
    code = text.split("//", 1)[0]
    start_at = mutable_region(code)
    region = code[start_at:]
    start = rng.randrange(len(OPERATORS))
    for offset in range(len(OPERATORS)):
        old, new = OPERATORS[(start + offset) % len(OPERATORS)]
        if old in region:
            return text[:start_at] + region.replace(old, new, 1) + text[len(code):]
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.\n")
        handle.write("# id\tunit\tfile\tline\tkind\told text\tnew text\ttest\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")


def relocate(rows):
    """Follows each row's old text to its line now. A line that is gone drops the row. Where the
    text stands on several lines, the one nearest the old place shifted like the file's other rows
    is taken."""
    found = {}
    shifts = {}
    for row in rows:
        path = os.path.join(ROOT, row[2])
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        found[row[0]] = [index + 1 for index, text in enumerate(lines) if text.strip() == row[5]]
        if len(found[row[0]]) == 1:
            shifts.setdefault(row[2], []).append(found[row[0]][0] - int(row[3]))
    kept = []
    for row in rows:
        matches = found[row[0]]
        number = int(row[3])
        if not matches:
            print(f"{row[0]}: line gone from {row[2]}, row leaves the table")
            continue
        file_shifts = sorted(shifts.get(row[2], [0]))
        expected = number + file_shifts[len(file_shifts) // 2]
        nearest = min(matches, key=lambda candidate: abs(candidate - expected))
        if nearest != number:
            print(f"{row[0]}: {row[2]} line {number} moved to {nearest}")
        kept.append(row[:3] + [str(nearest)] + row[4:])
    return kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--units", default=" ".join(UNITS))
    parser.add_argument("--relocate", action="store_true")
    args = parser.parse_args()

    existing = read_table()
    if args.relocate:
        write_table(relocate(existing))
        return 0
    taken = {(row[2], row[3]) for row in existing}

    pool_control, pool_data = [], []
    for unit in args.units.split():
        for path, number, text in candidate_lines(unit):
            if (path, str(number)) in taken:
                continue
            (pool_control if is_control(unit, text) else pool_data).append((unit, path, number, text))

    rng = random.Random(args.seed)
    half = args.count // 2
    chosen = shuf(pool_control, args.seed)[:half] + shuf(pool_data, args.seed + 1)[:args.count - half]

    rows = list(existing)
    next_id = max([int(row[0][1:]) for row in existing] + [0])
    for unit, path, number, text in chosen:
        next_id += 1
        new_text = mutate(text, rng)
        kind = "control" if is_control(unit, text) else "data"
        rows.append([f"M{next_id:02d}", unit, path, str(number), kind, text.strip(),
                     new_text.strip(), f"unit-{unit}"])

    write_table(rows)
    print(f"{len(rows) - len(existing)} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
