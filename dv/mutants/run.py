#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test there."""
import argparse
import concurrent.futures
import os
import shutil
import signal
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

# Options for Verilator in every mutant build, to compare build options on the mutants' own builds
MAKE_WORDS = [f"EXTRA_VFLAGS={os.environ['MUTANT_VFLAGS']}"] if os.environ.get("MUTANT_VFLAGS") else []


def run_timed(command, log_path, timeout=None):
    """Exit code (None after a time-out), wall seconds and CPU seconds (user and system of the run
    and every child it waited for)."""
    start = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=BUILD_ENV,
                                start_new_session=True)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if timeout is not None and time.time() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(proc.pid, 0)
                code = None
                break
            time.sleep(0.2)
    proc.returncode = -1 if code is None else code
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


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
        return ident, "line gone", (0.0, 0.0, 0.0, 0.0)
    lines[index] = lines[index].replace(old_text, new_text, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)

    make = ["make", "--no-print-directory", "-C", work]
    code, build_wall, build_cpu = run_timed(make + [f"build-{test}", "NS=8"] + MAKE_WORDS,
                                            os.path.join(work, "build.log"))
    if code != 0:
        return ident, "does not build", (build_wall, build_cpu, 0.0, 0.0)
    code, run_wall, run_cpu = run_timed(make + [test, "NS=8", "SEED=1"] + MAKE_WORDS,
                                        os.path.join(work, "run.log"), timeout)
    times = (build_wall, build_cpu, run_wall, run_cpu)
    if code is None:
        return ident, "survived (time-out, killed with its children)", times
    return ident, "killed" if code != 0 else "survived", times


def cache_counts():
    """Hits and misses of the compiler cache so far, or None without one."""
    if not shutil.which("ccache"):
        return None
    result = subprocess.run(["ccache", "--print-stats"], capture_output=True, text=True, env=BUILD_ENV)
    counts = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    hits = int(counts.get("direct_cache_hit", 0)) + int(counts.get("preprocessed_cache_hit", 0))
    return hits, int(counts.get("cache_miss", 0))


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
    cache_before = cache_counts()
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.timeout), firsts))
        results += list(pool.map(lambda row: run_one(row, args.timeout), rests))
    results.sort()

    killed = survived = 0
    for ident, status, (build_wall, build_cpu, run_wall, run_cpu) in results:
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
        print(f"{ident}  build {build_cpu:6.1f} s CPU {build_wall:6.1f} s wall  "
              f"run {run_cpu:6.1f} s CPU {run_wall:6.1f} s wall  {status}")

    build_cpu = sum(times[1] for _, _, times in results)
    run_cpu = sum(times[3] for _, _, times in results)
    print(f"mutants: {time.time() - started:.0f} s wall, {build_cpu:.0f} s CPU in builds, {run_cpu:.0f} s CPU in runs")
    cache_after = cache_counts()
    if cache_before and cache_after:
        hits, misses = (after - before for after, before in zip(cache_after, cache_before))
        print(f"compiler cache: {hits} hits, {misses} misses ({100 * hits / max(hits + misses, 1):.0f}% hit rate)")
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
