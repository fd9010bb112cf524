#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run listed simulation tests and summarize
# =============================================================================
"""Runs every line of a test list against prebuilt Verilator benches.

A list line is "<bench> <test> <seed> [plusargs...]". A test passes only when
its binary exits with status 0 and prints "TEST PASSED <test>". Tests named in
the known-issues file are run and reported, but do not fail the run.
"""

import argparse
import concurrent.futures
import os
import subprocess
import sys


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                fields = line.split()
                entries.append((fields[0], fields[1], fields[2], fields[3:]))
    return entries


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, _, reason = line.partition(":")
                    known[tuple(key.split()[:3])] = reason.strip()
    return known


def run_one(build, bench, test, seed, extra, timeout, log_dir, coverage_dir):
    binary = os.path.join(build, bench, "V" + bench)
    log_path = os.path.join(log_dir, f"{bench}.{test}.{seed}.log")
    if not os.path.exists(binary):
        return False, log_path, "bench not built"
    command = [binary, f"+test={test}", f"+seed={seed}", f"+verilator+seed+{seed}"] + extra
    coverage_path = ""
    if coverage_dir:
        coverage_path = os.path.join(coverage_dir, f"{bench}.{test}.{seed}.dat")
        command.append(f"+verilator+coverage+file+{coverage_path}")
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, log_path, f"wall-clock timeout after {timeout} s"
    with open(log_path, "w") as handle:
        handle.write(result.stdout)
        handle.write(result.stderr)
    passed = result.returncode == 0 and f"TEST PASSED {test}" in result.stdout
    reason = ""
    if not passed:
        failed = [l for l in result.stdout.splitlines() if "TEST FAILED" in l or "ASSERT" in l]
        reason = failed[0] if failed else f"exit status {result.returncode}"
    elif coverage_path and not os.path.exists(coverage_path):
        passed = False
        reason = "no coverage data written"
    return passed, log_path, reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="comma-separated benches")
    parser.add_argument("--coverage", default="", help="folder for coverage data files")
    args = parser.parse_args()

    entries = read_list(args.list)
    if args.only:
        entries = [e for e in entries if e[0] in args.only.split(",")]
    known = read_known(args.known)
    log_dir = os.path.join(args.build, "logs")
    os.makedirs(log_dir, exist_ok=True)

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(
                run_one, args.build, b, t, s, x, args.timeout, log_dir, args.coverage
            ): (b, t, s)
            for b, t, s, x in entries
        }
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            ok, log_path, reason = future.result()
            name = " ".join(key)
            if ok:
                passed += 1
                print(f"PASS  {name}")
            elif key in known:
                known_failed += 1
                print(f"KNOWN {name}  ({known[key]})  {reason}  [{log_path}]")
            else:
                failed += 1
                print(f"FAIL  {name}  {reason}  [{log_path}]")

    if not entries:
        print("no tests listed")
        return 1
    if known_failed:
        print(f"known issues: {known_failed} listed tests failed as expected")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
