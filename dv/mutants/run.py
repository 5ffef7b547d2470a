#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test there."""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
KNOWN = os.path.join(ROOT, "dv", "known_issues.list")


def read_rows(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]


# Every copy compiles through the cache of the tree, so unmutated objects are reused
BUILD_ENV = dict(os.environ)
BUILD_ENV.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
BUILD_ENV.setdefault("CCACHE_BASEDIR", ROOT)


def run_one(row, timeout):
    ident, unit, path, number, _kind, old_text, new_text, test = row
    work = os.path.join(ROOT, "build", "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))

    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.readlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old_text:
        return ident, "line gone", (0.0, 0.0)
    lines[index] = lines[index].replace(old_text, new_text, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)

    start = time.time()
    build = subprocess.run(["make", "--no-print-directory", "-C", work, f"build-{test}", "NS=8"],
                           capture_output=True, text=True, env=BUILD_ENV)
    built = time.time()
    times = (built - start, 0.0)
    if build.returncode != 0:
        return ident, "does not build", times
    try:
        result = subprocess.run(["make", "--no-print-directory", "-C", work, test, "NS=8", "SEED=1"],
                                capture_output=True, text=True, timeout=timeout, env=BUILD_ENV)
    except subprocess.TimeoutExpired:
        return ident, "survived (wall-clock time-out, no kill)", (built - start, time.time() - built)
    times = (built - start, time.time() - built)
    return ident, "killed" if result.returncode != 0 else "survived", times


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="")
    parser.add_argument("--jobs", type=int, default=max(2, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = read_rows(TABLE)
    if args.units:
        rows = [row for row in rows if row[1] in args.units.split()]
    if not rows:
        print("no mutants selected")
        return 1
    waived = {row[0]: row[1] for row in read_rows(WAIVERS)}
    equivalent = {row[0]: row[1] for row in read_rows(EQUIVALENT)}
    known = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as handle:
            for line in handle:
                fields = [field.strip() for field in line.split("#", 1)[0].split("|")]
                if len(fields) > 1 and fields[0]:
                    known[fields[0]] = fields[1]

    # The first mutant of each test fills the compiler cache with the objects that the others share,
    # so the rest start only once it is built
    firsts, rests = [], []
    for row in rows:
        (rests if any(first[7] == row[7] for first in firsts) else firsts).append(row)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.timeout), firsts))
        results += list(pool.map(lambda row: run_one(row, args.timeout), rests))
    results.sort()

    killed = survived = 0
    for ident, status, (build_seconds, run_seconds) in results:
        if status == "killed":
            killed += 1
        elif status.startswith("survived") and ident in equivalent:
            killed += 1
            status += f" (equivalent: {equivalent[ident]})"
        elif ident in waived:
            status += f" (waived: {waived[ident]})"
        elif ident in known:
            status += f" (known issue: {known[ident]})"
        else:
            survived += 1
        print(f"{ident}  build {build_seconds:6.1f} s  run {run_seconds:6.1f} s  {status}")
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
