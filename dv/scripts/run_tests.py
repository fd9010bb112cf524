#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run listed simulation tests and summarize
# =============================================================================
"""Runs every line of a test list against prebuilt Verilator benches.

A list line is "<bench> <test> <seed> [plusargs...]". A test passes only when
its binary exits with status 0 and prints "TEST PASSED <test>". A known-issues
line names a bench, test and seed and the text its failing run prints. Such a
failure is reported but does not fail the run when its output contains that
text. Any other failure of the test fails the run.
"""

import argparse
import concurrent.futures
import os
import re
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


KNOWN = re.compile(r'^(\S+)\s+(\S+)\s+(\S+)\s+"([^"]+)"\s*:\s*(\S.*)$')


def read_known(path):
    known = {}
    if not path or not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = KNOWN.match(line)
            if not match:
                raise ValueError(f'{path}:{number}: expected \'bench test seed "text" : reason\'')
            key = match.group(1, 2, 3)
            if key in known:
                raise ValueError(f"{path}:{number}: {' '.join(key)} listed twice")
            known[key] = (match.group(4), match.group(5))
    return known


def run_one(build, bench, test, seed, extra, timeout, log_dir, coverage_dir):
    binary = os.path.join(build, bench, "V" + bench)
    log_path = os.path.join(log_dir, f"{bench}.{test}.{seed}.log")
    if not os.path.exists(binary):
        return False, log_path, "bench not built", ""
    command = [binary, f"+test={test}", f"+seed={seed}", f"+verilator+seed+{seed}"] + extra
    coverage_path = ""
    if coverage_dir:
        coverage_path = os.path.join(coverage_dir, f"{bench}.{test}.{seed}.dat")
        command.append(f"+verilator+coverage+file+{coverage_path}")
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, log_path, f"wall-clock timeout after {timeout} s", ""
    output = result.stdout + result.stderr
    with open(log_path, "w") as handle:
        handle.write(output)
    passed = result.returncode == 0 and f"TEST PASSED {test}" in result.stdout
    reason = ""
    if not passed:
        failed = [l for l in result.stdout.splitlines() if "TEST FAILED" in l or "ASSERT" in l]
        reason = failed[0] if failed else f"exit status {result.returncode}"
    elif coverage_path and not os.path.exists(coverage_path):
        passed = False
        reason = "no coverage data written"
    return passed, log_path, reason, output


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
    try:
        known = read_known(args.known)
    except (OSError, ValueError) as error:
        print(f"known issues: {error}")
        return 1
    log_dir = os.path.join(args.build, "logs")
    os.makedirs(log_dir, exist_ok=True)

    passed = failed = known_failed = 0
    known_passed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(
                run_one, args.build, b, t, s, x, args.timeout, log_dir, args.coverage
            ): (b, t, s)
            for b, t, s, x in entries
        }
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            ok, log_path, reason, output = future.result()
            name = " ".join(key)
            if ok and key in known:
                passed += 1
                known_passed.append(name)
                print(f"PASS  {name}  (listed as a known issue)")
            elif ok:
                passed += 1
                print(f"PASS  {name}")
            elif key in known and known[key][0] in output:
                known_failed += 1
                print(f"KNOWN {name}  ({known[key][1]})  {reason}  [{log_path}]")
            elif key in known:
                failed += 1
                expected = known[key][0]
                print(f'FAIL  {name}  {reason}, not the known failure "{expected}"  [{log_path}]')
            else:
                failed += 1
                print(f"FAIL  {name}  {reason}  [{log_path}]")

    if not entries:
        print("no tests listed")
        return 1
    if known_failed:
        print(f"known issues: {known_failed} listed tests failed as expected")
    if known_passed:
        listed = ", ".join(sorted(known_passed))
        print(f"known issues: {len(known_passed)} listed tests passed ({listed})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
