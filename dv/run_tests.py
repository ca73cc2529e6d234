#!/usr/bin/env python3
"""Test runner"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TIME_LIMIT_S = 3600


def read_list(path):
    entries = {}
    if not os.path.exists(path):
        return entries
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            entries[name] = reason.strip()
    return entries


def collect_tests():
    # Start the long top-level runs first, so that the short ones fill the gaps
    tests = []
    inline_list = os.path.join(ROOT, "dv", "tb", "tests_inline.txt")
    for name in read_list(inline_list):
        tests.append("inline-" + name)
    top_list = os.path.join(ROOT, "dv", "tb", "tests.txt")
    for name in read_list(top_list):
        tests.append("top-" + name)
    tests.append("model")
    unit_root = os.path.join(ROOT, "dv", "unit")
    if os.path.isdir(unit_root):
        for name in sorted(os.listdir(unit_root)):
            if os.path.exists(os.path.join(unit_root, name, "files.f")):
                tests.append("unit-" + name)
    return tests


def run_one(test, build):
    start = time.time()
    if test == "model":
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "tests"]
        cwd = os.path.join(ROOT, "dv", "model")
    else:
        command = ["make", "-s", "BUILD=" + build, test]
        cwd = ROOT
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True,
                                timeout=TIME_LIMIT_S)
        output = result.stdout + result.stderr
        passed = result.returncode == 0
        if test == "model":
            passed = passed and re.search(r"\b\d+ passed\b", output) is not None
    except subprocess.TimeoutExpired:
        output = "wall-clock limit of %d s reached" % TIME_LIMIT_S
        passed = False
    return test, passed, time.time() - start, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    # Known failures still run; they are reported but do not fail the run
    known = read_list(os.path.join(ROOT, "dv", "known_failures.txt"))
    tests = args.tests or collect_tests()
    if args.list:
        print("\n".join(tests))
        return 0

    print("running %d tests on %d jobs" % (len(tests), args.jobs), flush=True)
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, test, build) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, seconds, output = future.result()
            if ok:
                passed += 1
                note = " (listed as a known failure, now passing)" if test in known else ""
                print("PASS %s %.0fs%s" % (test, seconds, note), flush=True)
            elif test in known:
                known_failed += 1
                print("KNOWN FAIL %s %.0fs: %s" % (test, seconds, known[test]), flush=True)
            else:
                failed += 1
                print("FAIL %s %.0fs" % (test, seconds), flush=True)
                for line in output.strip().splitlines()[-30:]:
                    print("    " + line)

    if known_failed:
        print("known failures, listed in the README: %d" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
