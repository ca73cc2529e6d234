#!/usr/bin/env python3
"""Line and branch coverage of the RTL"""

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TARGET_PERCENT = 90.0
BRANCH_KINDS = ("if", "else", "case")
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
]


def log(message):
    print(message, flush=True)


def read_list(path):
    entries = []
    if not os.path.exists(path):
        return entries
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                entries.append(line)
    return entries


def collect_runs(build):
    runs = []
    for files in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "files.f"))):
        name = os.path.basename(os.path.dirname(files))
        runs.append({
            "name": "unit-" + name,
            "files": os.path.relpath(files, ROOT),
            "top": "tb_" + name,
            "gen": os.path.join("dv", "unit", name, "gen.py"),
            "dir": os.path.join(build, "unit", name),
            "default_dir": os.path.join("build", "unit", name),
            "plusargs": [],
        })
    for line in read_list(os.path.join(ROOT, "dv", "tb", "tests.txt")):
        test = line.split()[0]
        runs.append({
            "name": "top-" + test,
            "files": os.path.join("dv", "tb", "tb_m2m.f"),
            "top": "tb_m2m",
            "gen": None,
            "dir": os.path.join(build, "top", test),
            "default_dir": os.path.join("build", "top", test),
            "plusargs": ["+test=" + test],
            "model": os.path.join(build, "top", "tb_m2m"),
        })
    return runs


def rewrite_file_list(source, out_path, default_dir, run_dir):
    # Point folders that the file list names under the default build folder at this run's own
    with open(os.path.join(ROOT, source)) as handle:
        text = handle.read()
    text = text.replace(default_dir, os.path.relpath(run_dir, ROOT))
    with open(out_path, "w") as handle:
        handle.write(text)


def shell(command, log_path, timeout):
    # Run in a group of its own so that a limit also stops the compiler that Verilator starts
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write("\nwall-clock limit of %d s reached\n" % timeout)
            return None


def build_model(files, top, model_dir, run_dir, default_dir, timeout):
    os.makedirs(model_dir, exist_ok=True)
    file_list = os.path.join(model_dir, "files.f")
    rewrite_file_list(files, file_list, default_dir, run_dir)
    command = ["verilator"] + VERILATOR_FLAGS + [
        "--top-module", top, "-f", file_list, "-Mdir", os.path.join(model_dir, "obj"), "-j", "1",
    ]
    return shell(command, os.path.join(model_dir, "build.log"), timeout)


def run_one(run, args):
    start = time.time()
    run_dir = run["dir"]
    os.makedirs(run_dir, exist_ok=True)
    for old in glob.glob(os.path.join(run_dir, "*.dat")):
        os.remove(old)

    # Write the stimulus
    if run["gen"] and os.path.exists(os.path.join(ROOT, run["gen"])):
        code = shell([sys.executable, run["gen"], run_dir], os.path.join(run_dir, "gen.log"),
                     args.timeout)
        if code != 0:
            return run, "gen failed", time.time() - start

    # Build, once for the top-level tests
    model_dir = run.get("model", run_dir)
    binary = os.path.join(model_dir, "obj", "V" + run["top"])
    if run.get("model") is None or not os.path.exists(binary):
        code = build_model(run["files"], run["top"], model_dir, run_dir, run["default_dir"],
                           args.build_timeout)
        if code != 0:
            return run, "build failed", time.time() - start

    # Run with the usual plusargs
    coverage = os.path.join(run_dir, "coverage.dat")
    command = [os.path.relpath(binary, ROOT), "+build=" + os.path.relpath(run_dir, ROOT),
               "+verilator+seed+%d" % args.seed, "+verilator+coverage+file+" + coverage]
    command += run["plusargs"]
    sim_log = os.path.join(run_dir, "sim.log")
    code = shell(command, sim_log, args.timeout)
    with open(sim_log, errors="replace") as handle:
        text = handle.read()
    if code is None:
        status = "hung"
    elif code != 0 or "TEST PASSED" not in text:
        status = "failed"
    else:
        status = "passed"
    if not os.path.exists(coverage):
        status += ", no coverage"
    return run, status, time.time() - start


def files_in_list(path):
    names = set()
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                names |= files_in_list(line[3:].strip())
            elif line and not line.startswith(("+", "-", "//", "#")):
                names.add(os.path.normpath(line))
    return names


def load_exclusions(path):
    rules = []
    for line in read_list(path):
        target, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit("exclusion without a reason: " + line)
        name, _, span = target.partition(":")
        if span:
            first, _, last = span.partition("-")
            lines = (int(first), int(last or first))
        else:
            lines = None
        rules.append((name, lines))
    return rules


def excluded(rules, name, line):
    for pattern, lines in rules:
        if fnmatch.fnmatch(name, pattern) and (lines is None or lines[0] <= line <= lines[1]):
            return True
    return False


def parse_info(path, rules):
    # Keep the RTL files only, and take the highest count seen at each point
    files = {}
    current = None
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("SF:"):
                name = os.path.relpath(os.path.join(ROOT, line[3:]), ROOT)
                current = files.setdefault(name, {"lines": {}, "branches": {}}) \
                    if name.startswith("rtl" + os.sep) else None
            elif current is None:
                continue
            elif line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                number = int(number)
                if not excluded(rules, name, number):
                    current["lines"][number] = max(current["lines"].get(number, 0), int(count))
            elif line.startswith("BRDA:"):
                number, block, kind, count = line[5:].split(",")[:4]
                number = int(number)
                if kind in BRANCH_KINDS and not excluded(rules, name, number):
                    key = (number, block, kind)
                    current["branches"][key] = max(current["branches"].get(key, 0),
                                                   int(count) if count != "-" else 0)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, rules, build, out_path):
    rows = []
    total = [0, 0, 0, 0]
    for name in sorted(files):
        lines = files[name]["lines"]
        branches = files[name]["branches"]
        counts = [sum(1 for c in lines.values() if c), len(lines),
                  sum(1 for c in branches.values() if c), len(branches)]
        total = [a + b for a, b in zip(total, counts)]
        rows.append((name, counts))

    # Committed RTL files that no test compiles count as uncovered
    tracked = subprocess.run(["git", "ls-files", "rtl/*.v"], cwd=ROOT, capture_output=True,
                             text=True, check=True).stdout.split()
    compiled = set()
    for run in collect_runs(build):
        if os.path.exists(os.path.join(ROOT, run["dir"], "coverage.dat")):
            compiled |= files_in_list(run["files"])
    unseen = [p for p in tracked if p not in files and p not in compiled and not excluded(rules, p, 0)]
    pointless = [p for p in tracked if p not in files and p in compiled]

    text = []
    text.append("%-44s %16s %8s %16s %8s" % ("RTL file", "lines", "%", "branches", "%"))
    for name, counts in rows:
        text.append("%-44s %7d / %6d %7.1f %7d / %6d %7.1f" % (
            name, counts[0], counts[1], percent(counts[0], counts[1]),
            counts[2], counts[3], percent(counts[2], counts[3])))
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    text.append("%-44s %7d / %6d %7.1f %7d / %6d %7.1f" % (
        "total", total[0], total[1], line_percent, total[2], total[3], branch_percent))
    for name in pointless:
        text.append("compiled, no coverage points: " + name)
    for name in unseen:
        text.append("no coverage, no test that ran compiles it: " + name)
    with open(out_path, "w") as handle:
        handle.write("\n".join(text) + "\n")
    log("\n".join(text))
    return line_percent, branch_percent, unseen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join("build", "coverage"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one run, s")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--exclusions", default=os.path.join("dv", "coverage", "exclusions.txt"))
    parser.add_argument("--report-only", action="store_true", help="merge the coverage already run")
    parser.add_argument("tests", nargs="*", help="run only these, e.g. unit-l1_cache top-por")
    args = parser.parse_args()

    build = os.path.relpath(os.path.abspath(args.build), ROOT)
    rules = load_exclusions(os.path.join(ROOT, args.exclusions))
    runs = collect_runs(build)
    if args.tests:
        runs = [run for run in runs if run["name"] in args.tests]
    results = []

    # Build and run every testbench
    if not args.report_only:
        # The top-level tests share one model, so build it before they start
        top_runs = [run for run in runs if run.get("model")]
        if top_runs:
            first = top_runs[0]
            log("coverage: building tb_m2m")
            code = build_model(first["files"], first["top"], first["model"], first["dir"],
                               first["default_dir"], args.build_timeout)
            if code != 0:
                log("coverage: tb_m2m build failed, see %s" % os.path.join(first["model"], "build.log"))
        log("coverage: %d runs on %d jobs" % (len(runs), args.jobs))
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_one, run, args) for run in runs]
            for future in concurrent.futures.as_completed(futures):
                run, status, seconds = future.result()
                results.append((run["name"], status))
                log("coverage: %-28s %-20s %6.0f s" % (run["name"], status, seconds))

    # Merge the runs that wrote coverage
    data = sorted(glob.glob(os.path.join(ROOT, build, "*", "*", "coverage.dat")))
    if not data:
        log("coverage: no coverage data")
        return 1
    merged = os.path.join(build, "merged.dat")
    info = os.path.join(build, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + data, cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], cwd=ROOT, check=True)
    log("coverage: merged %d runs into %s" % (len(data), merged))

    files = parse_info(os.path.join(ROOT, info), rules)
    line_percent, branch_percent, unseen = report(files, rules, build,
                                                 os.path.join(ROOT, build, "report.txt"))

    # Summary
    failed = sorted(name for name, status in results if status != "passed")
    for name, status in sorted(results):
        log("run %-28s %s" % (name, status))
    ok = True
    if failed:
        log("coverage: %d of %d runs did not pass: %s" % (len(failed), len(results), " ".join(failed)))
        ok = False
    if line_percent < TARGET_PERCENT or branch_percent < TARGET_PERCENT or unseen:
        log("coverage: below %.0f%% (lines %.1f%%, branches %.1f%%, %d files untested)" % (
            TARGET_PERCENT, line_percent, branch_percent, len(unseen)))
        ok = False
    log("COVERAGE %s" % ("PASSED" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
