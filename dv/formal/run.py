#!/usr/bin/env python3
"""Formal proofs"""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def log(message):
    print(message, flush=True)


def tasks_of(path):
    tasks = []
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
            elif section == "[tasks]" and line and not line.startswith("#"):
                tasks.append(line.split()[0])
    return tasks or [None]


def run_one(sby, task, build, timeout):
    name = os.path.splitext(os.path.basename(sby))[0]
    label = name + (":" + task if task else "")
    work = os.path.join(build, name + ("_" + task if task else ""))
    command = ["sby", "-f", "-d", work, os.path.relpath(sby, ROOT)] + ([task] if task else [])
    os.makedirs(build, exist_ok=True)
    log_path = work + ".log"
    start = time.time()
    with open(log_path, "w") as handle:
        try:
            subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write("\nwall-clock limit of %d s reached\n" % timeout)
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    status = "UNDECIDED"
    match = re.search(r"DONE \((\w+), rc=\d+\)", text)
    if match:
        status = match.group(1)
    if "wall-clock limit" in text:
        status = "TIMEOUT"
    failed = re.findall(r"failed assertion \S+?\.(\S+) at", text)
    return label, status, time.time() - start, sorted(set(failed)), log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join("build", "formal"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one proof, s")
    parser.add_argument("targets", nargs="*", help="property files to run, e.g. amv_l1_cache")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    files = sorted(glob.glob(os.path.join(ROOT, "dv", "formal", "*.sby")))
    if args.targets:
        files = [path for path in files if os.path.splitext(os.path.basename(path))[0] in args.targets]
    jobs = [(path, task) for path in files for task in tasks_of(path)]
    log("formal: %d proofs from %d property files on %d jobs" % (len(jobs), len(files), args.jobs))

    # Run every task of every property file
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, path, task, build, args.timeout) for path, task in jobs]
        for future in concurrent.futures.as_completed(futures):
            label, status, seconds, failed, log_path = future.result()
            results.append((label, status))
            log("formal: %-36s %-9s %6.0f s" % (label, status, seconds))
            for prop in failed:
                log("formal:   failed %s" % prop)
            if status != "PASS":
                log("formal:   log %s" % os.path.relpath(log_path, ROOT))

    # Summary
    bad = sorted(label for label, status in results if status != "PASS")
    log("formal: %d of %d proofs passed" % (len(results) - len(bad), len(results)))
    if bad:
        log("formal: not passed: " + " ".join(bad))
    log("FORMAL %s" % ("PASSED" if not bad else "FAILED"))
    return 0 if not bad else 1


if __name__ == "__main__":
    sys.exit(main())
