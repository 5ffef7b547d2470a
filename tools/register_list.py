#!/usr/bin/env python3
"""Register bits of a reference written by synthesis, one name a line."""
import re
import sys

DECLARATION = re.compile(
    r"^\s*(?:wire|reg|input|output|inout)\s+(?:signed\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;",
    re.M)
REGISTER_Q = re.compile(r"\\\$[a-z]*dff[a-z]*\s*#\(.*?\.Q\((.*?)\)\s*\)\s*;", re.S)
PART = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?$")


def main():
    text = open(sys.argv[1]).read()
    ranges = {}
    for match in DECLARATION.finditer(text):
        high, low, name = match.groups()
        ranges[name.lstrip("\\")] = None if high is None else (int(high), int(low))

    count = 0
    for match in REGISTER_Q.finditer(text):
        expression = match.group(1).strip()
        if expression.startswith("{"):
            parts = [part.strip() for part in expression.strip("{} ").split(",")]
        else:
            parts = [expression]
        for part in parts:
            found = PART.match(part)
            if not found:
                sys.exit(f"register output not understood: {part}")
            name, high, low = found.groups()
            name = name.lstrip("\\")
            if name not in ranges:
                sys.exit(f"register output without a declaration: {name}")
            declared = ranges[name]
            if high is None:
                if declared is None:
                    print(name)
                    count += 1
                    continue
                high, low = declared
            else:
                high = int(high)
                low = high if low is None else int(low)
            for bit in range(min(high, low), max(high, low) + 1):
                print(f"{name}[{bit}]")
                count += 1
    if count == 0:
        sys.exit("no register found")


if __name__ == "__main__":
    main()
