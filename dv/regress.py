#!/usr/bin/env python3
"""Run the regression list, compare against the known-issues list and print a summary."""
import argparse
import concurrent.futures
import glob
import json
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COVERAGE_RUNS = os.path.join(ROOT, "build", "coverage", "runs")


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append([field.strip() for field in line.split("|")])
    return rows


def coverage_words(name, target):
    """Make variables of one run when the regression collects coverage."""
    words = ["COVERAGE=1"]
    if not target.startswith(("top-build", "accept-ci")):
        words.append("COV_FILE=" + os.path.join(COVERAGE_RUNS, name + ".dat"))
    return words


def collect_accept_coverage(name, since):
    """The acceptance runs write coverage.dat in their own folders, so move this row's ones."""
    for path in glob.glob(os.path.join(ROOT, "build", "accept", "*", "*", "coverage.dat")):
        if os.path.getmtime(path) >= since:
            run = os.path.basename(os.path.dirname(path))
            shutil.move(path, os.path.join(COVERAGE_RUNS, f"{name}.{run}.dat"))


TOP_TARGETS = ("top-test", "accept-ci", "bittrue-top")


def top_weight(target):
    """Rough cost of a top-level row, so that the longest start first and none ends the run alone."""
    words = dict(word.split("=", 1) for word in target.split()[1:] if "=" in word)
    if target.startswith("accept-ci"):
        return 1e9
    path = os.path.join(ROOT, "dv", "tests", "cases", words.get("TEST", "clean") + ".json")
    try:
        with open(path) as handle:
            case = json.load(handle)
    except (OSError, ValueError):
        return 0
    return case.get("cycles", 0) * (2 if case.get("model") else 1)


def wait_with_usage(proc, timeout):
    """Exit code and CPU seconds (user and system) of a run and every child it waited for, or None
    for the code after a time-out. The run is then ended with all its children, so no compiler or
    simulator of it goes on in the background."""
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            break
        if time.time() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(proc.pid, 0)
            status = None
            break
        time.sleep(0.2)
    proc.returncode = -1 if status is None else os.waitstatus_to_exitcode(status)
    return (None if status is None else proc.returncode), usage.ru_utime + usage.ru_stime


def run_group(tests, log_dir, timeout, coverage):
    results = []
    for name, target in tests:
        log_path = os.path.join(log_dir, name + ".log")
        start = time.time()
        command = ["make", "--no-print-directory"] + target.split()
        if coverage:
            command += coverage_words(name, target)
        with open(log_path, "w") as log:
            proc = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    start_new_session=True)
            code, cpu = wait_with_usage(proc, timeout)
        status = "timeout" if code is None else "pass" if code == 0 else "fail"
        if coverage and target.startswith("accept-ci"):
            collect_accept_coverage(name, start)
        results.append((name, status, time.time() - start, cpu, log_path))
    return results


def print_times(results, wall, path):
    """Rows by CPU time, heaviest first, and the totals. The table is also written for CI."""
    rows = sorted(results, key=lambda row: -row[3])
    total = sum(row[3] for row in rows)
    with open(path, "w") as table:
        table.write("# name | status | wall s | cpu s\n")
        for name, status, seconds, cpu, _ in rows:
            table.write(f"{name} | {status} | {seconds:.1f} | {cpu:.1f}\n")
    print("time per row, by CPU (user and system of the row and its children)")
    for name, status, seconds, cpu, _ in rows:
        print(f"  {name:32s} {cpu:8.1f} s CPU {seconds:8.1f} s wall  {status}")
    print(f"regression: {wall:.0f} s wall, {total:.0f} s CPU in {len(rows)} rows, "
          f"CPU over two cores {total / 2:.0f} s")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "regress.list"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.list"))
    parser.add_argument("--jobs", type=int, default=max(2, len(os.sched_getaffinity(0)) * 3 // 4))
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--build-timeout", type=int, default=3600,
                        help="time limit of a top-level testbench build, which takes longer with coverage")
    parser.add_argument("--only", default="")
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage and keep each run's counts for make coverage")
    args = parser.parse_args()

    tests = read_table(args.list)
    known = {row[0]: row[1] if len(row) > 1 else "" for row in read_table(args.known)}
    if args.only:
        tests = [row for row in tests if args.only in row[0]]
    if not tests:
        print("no tests selected")
        return 1

    # Unit tests that share a build folder run one after another. Top-level tests run side by side
    # in folders of their own, once their shared testbench is built.
    groups = {}
    top_sizes = set()
    for name, target in tests:
        words = target.split()
        if words[0] in TOP_TARGETS:
            key = name
            top_sizes.update(word for word in words if word.startswith("NS="))
        else:
            key = " ".join(word for word in words if not word.startswith(("SEED=", "ARGS=", "TEST=", "+")))
        groups.setdefault(key, []).append((name, target))

    log_dir = os.path.join(ROOT, "build", "regress")
    os.makedirs(log_dir, exist_ok=True)
    if args.coverage:
        shutil.rmtree(COVERAGE_RUNS, ignore_errors=True)
        os.makedirs(COVERAGE_RUNS)
    # Unit groups run while the shared builds are made, then the top-level rows, longest first
    order = sorted(groups.values(), key=lambda group: (group[0][1].split()[0] in TOP_TARGETS,
                                                       -top_weight(group[0][1])
                                                       if group[0][1].split()[0] in TOP_TARGETS else 0))
    shared = [("top_build_" + size.lower(), "top-build " + size) for size in sorted(top_sizes)]
    if any(group[0][1].startswith(("accept-ci", "bittrue-top")) for group in order):
        shared.append(("bittrue_build", "build/accept/bittrue"))
    results = []
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = [pool.submit(run_group, [row], log_dir, args.build_timeout, args.coverage and
                              row[1].startswith("top-build")) for row in shared]

        def run_after_builds(group):
            if group[0][1].split()[0] in TOP_TARGETS:
                for build in builds:
                    build.result()
            return run_group(group, log_dir, args.timeout, args.coverage)

        for group_results in pool.map(run_after_builds, order):
            results.extend(group_results)
        for build in builds:
            results.extend(build.result())

    # The list of runs tells make coverage which data files to expect
    if args.coverage:
        with open(os.path.join(COVERAGE_RUNS, "runs.list"), "w") as listing:
            for name, status, seconds, cpu, log_path in sorted(results):
                if not name.startswith(("top_build_", "bittrue_build")):
                    listing.write(f"{name} | {status}\n")

    print_times(results, time.time() - started, os.path.join(log_dir, "times.list"))

    passed = failed = known_failed = 0
    for name, status, seconds, cpu, log_path in sorted(results):
        if status == "pass":
            passed += 1
            note = "  (listed as a known issue, now passes)" if name in known else ""
            print(f"PASS  {name:32s} {seconds:7.1f} s{note}")
        elif name in known:
            known_failed += 1
            print(f"KNOWN {name:32s} {seconds:7.1f} s  {status}: {known[name]}")
        else:
            failed += 1
            print(f"FAIL  {name:32s} {seconds:7.1f} s  {status}, log {os.path.relpath(log_path, ROOT)}")
            with open(log_path) as log:
                tail = log.readlines()[-15:]
            sys.stdout.write("".join("      " + line for line in tail))

    print(f"known issues failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
