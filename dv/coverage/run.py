#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL"""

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
HERE = os.path.join("dv", "coverage")
TARGET_PERCENT = 90.0
BRANCH_KINDS = ("if", "else", "case")
BUILDS = ("amv_m2m_top", "amv_inline_top")
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
]

# Start every variable without an initializer from a random value drawn from the seed
RANDOM_START = ["+verilator+rand+reset+2"]

# Compile the large models without optimization. Verilator inlines every task of a top-level
# testbench into one coroutine of over 300,000 lines of C++, whose build at the default -Os did
# not end within an hour, and the top-level runs chosen here are short.
FAST_COMPILE = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]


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


def expected_file_tests():
    # Tests whose expected files come from the reference model
    sys.path.insert(0, os.path.join(ROOT, "dv", "tb"))
    import gen_e2e
    import gen_inline
    return set(gen_e2e.TESTS), set(gen_inline.TESTS)


def collect_runs(build):
    runs = []

    # Unit testbenches
    for files in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "files.f"))):
        name = os.path.basename(os.path.dirname(files))
        gen = os.path.join("dv", "unit", name, "gen.py")
        runs.append({
            "name": "unit-" + name,
            "files": os.path.relpath(files, ROOT),
            "top": "tb_" + name,
            "gen": [gen, "{dir}"] if os.path.exists(os.path.join(ROOT, gen)) else None,
            "dir": os.path.join(build, "unit", name),
            "default_dir": os.path.join("build", "unit", name),
            "plusargs": [],
            "model": None,
        })

    # Top-level tests of both builds, each build sharing one model
    e2e_tests, inline_tests = expected_file_tests()
    for entry in read_list(os.path.join(ROOT, HERE, "top_tests.txt")):
        test = entry.split()[0]
        kind, _, name = test.partition("-")
        if kind == "top":
            top, files, gen = "tb_m2m", "tb_m2m.f", "gen_e2e.py" if name in e2e_tests else None
        elif kind == "inline":
            top, files, gen = "tb_inline", "tb_inline.f", \
                "gen_inline.py" if name in inline_tests else None
        else:
            raise SystemExit("coverage: unknown top-level test " + test)
        cache = os.path.join(build, kind, "model_cache")
        runs.append({
            "name": test,
            "files": os.path.join("dv", "tb", files),
            "top": top,
            "gen": [os.path.join("dv", "tb", gen), "{dir}", name, "--cache", cache, "--jobs", "1"]
            if gen else None,
            "dir": os.path.join(build, kind, name),
            "default_dir": os.path.join("build", kind, name),
            "plusargs": ["+test=" + name],
            "model": os.path.join(build, "models", top),
        })
    return runs


def rewrite_file_list(source, out_path, default_dir, run_dir):
    # Point folders that the file list names under the default build folder at this run's own
    with open(os.path.join(ROOT, source)) as handle:
        text = handle.read()
    text = text.replace(default_dir, os.path.relpath(run_dir, ROOT))
    with open(out_path, "w") as handle:
        handle.write(text)


CPU_SECONDS = {}


def shell(command, log_path, timeout):
    # Run in a group of its own so that a limit also stops the compiler that Verilator starts
    with open(os.path.join(ROOT, log_path), "w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        deadline = time.time() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.time() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                handle.write("\nwall-clock limit of %d s reached\n" % timeout)
                status = None
                break
            time.sleep(0.5)

        # Count the processor time of the command and every process it waited for
        key = os.path.dirname(log_path)
        CPU_SECONDS[key] = CPU_SECONDS.get(key, 0.0) + usage.ru_utime + usage.ru_stime
        if status is None:
            return None
        return os.waitstatus_to_exitcode(status)


def build_model(file_list, top, model_dir, timeout, extra=()):
    os.makedirs(model_dir, exist_ok=True)
    command = ["verilator"] + VERILATOR_FLAGS + list(extra) + [
        "--top-module", top, "-f", file_list, "-Mdir", os.path.join(model_dir, "obj"),
    ]
    return shell(command, os.path.join(model_dir, "build.log"), timeout)


def build_shared(run, args):
    start = time.time()
    code = build_model(run["files"], run["top"], run["model"], args.build_timeout,
                       FAST_COMPILE + ["-j", str(args.model_jobs)])
    return code, time.time() - start


def run_one(run, args, shared_ok):
    start = time.time()
    run_dir = run["dir"]
    os.makedirs(run_dir, exist_ok=True)
    for old in glob.glob(os.path.join(ROOT, run_dir, "*.dat")):
        os.remove(old)

    # Write the stimulus and the expected files
    if run["gen"]:
        command = [sys.executable] + [part.format(dir=run_dir) for part in run["gen"]]
        code = shell(command, os.path.join(run_dir, "gen.log"), args.timeout)
        if code is None:
            return run, "gen timed out", time.time() - start
        if code != 0:
            return run, "gen failed", time.time() - start

    # Build a unit testbench in its own folder, or take the shared model
    if run["model"]:
        if not shared_ok.get(run["top"]):
            return run, "build failed", time.time() - start
        model_dir = run["model"]
    else:
        model_dir = run_dir
        file_list = os.path.join(run_dir, "files.f")
        rewrite_file_list(run["files"], file_list, run["default_dir"], run_dir)
        code = build_model(file_list, run["top"], run_dir, args.build_timeout, ["-j", "1"])
        if code is None:
            return run, "build timed out", time.time() - start
        if code != 0:
            return run, "build failed", time.time() - start
    binary = os.path.join(model_dir, "obj", "V" + run["top"])

    # Run with the plusargs of its make target
    coverage = os.path.join(run_dir, "coverage.dat")
    command = [binary, "+build=" + run_dir, "+verilator+seed+%d" % args.seed] + RANDOM_START + [
        "+verilator+coverage+file+" + coverage] + run["plusargs"]
    sim_log = os.path.join(run_dir, "sim.log")
    code = shell(command, sim_log, args.timeout)
    with open(os.path.join(ROOT, sim_log), errors="replace") as handle:
        text = handle.read()
    if code is None:
        status = "timed out"
    elif code != 0 or "TEST PASSED" not in text:
        status = "failed"
    elif not os.path.exists(os.path.join(ROOT, coverage)):
        status = "no coverage written"
    else:
        status = "passed"
    return run, status, time.time() - start


def files_in_list(path):
    names = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                names += files_in_list(line[3:].strip())
            elif line and not line.startswith(("+", "-", "//", "#")):
                names.append(os.path.normpath(line))
    return names


def shipped_files():
    names = []
    for build in BUILDS:
        for name in files_in_list(os.path.join("rtl", build + ".f")):
            if name not in names:
                names.append(name)
    return names


def build_denominator(build, args):
    # Compile both shipped builds into one model and write its coverage points with zero counts,
    # so that every line and branch of the shipped RTL counts even where no run reaches it
    start = time.time()
    folder = os.path.join(build, "builds")
    os.makedirs(os.path.join(ROOT, folder), exist_ok=True)
    file_list = os.path.join(folder, "files.f")
    with open(os.path.join(ROOT, file_list), "w") as handle:
        handle.write("+incdir+rtl/include\n")
        handle.write("\n".join(shipped_files()) + "\n")
        handle.write(os.path.join(HERE, "amv_builds.sv") + "\n")
    raw = os.path.join(folder, "points.dat")
    for old in (raw, os.path.join(folder, "coverage.dat")):
        if os.path.exists(os.path.join(ROOT, old)):
            os.remove(os.path.join(ROOT, old))
    code = build_model(file_list, "amv_builds", folder, args.build_timeout,
                       FAST_COMPILE + ["-j", str(args.model_jobs)])
    if code != 0:
        return "build failed", time.time() - start
    code = shell([os.path.join(folder, "obj", "Vamv_builds"), "+verilator+coverage+file+" + raw],
                 os.path.join(folder, "sim.log"), args.timeout)
    if code != 0 or not os.path.exists(os.path.join(ROOT, raw)):
        return "no coverage points", time.time() - start
    with open(os.path.join(ROOT, raw)) as source, \
            open(os.path.join(ROOT, folder, "coverage.dat"), "w") as target:
        for line in source:
            target.write(re.sub(r"' \d+$", "' 0", line))
    return "passed", time.time() - start


def load_exclusions(path):
    rules = []
    problems = []
    for line in read_list(path):
        target, _, reason = line.partition(" ")
        if not reason.strip():
            problems.append("exclusion without a reason: " + line)
            continue
        name, _, span = target.partition(":")
        lines = None
        if span:
            first, _, last = span.partition("-")
            if not first.isdigit() or not (last or first).isdigit():
                problems.append("exclusion with an unreadable line range: " + line)
                continue
            lines = (int(first), int(last or first))
        rules.append({"text": line, "pattern": name, "lines": lines, "used": 0})
    return rules, problems


def excluded(rules, name, line):
    for rule in rules:
        span = rule["lines"]
        if fnmatch.fnmatch(name, rule["pattern"]) and (span is None or span[0] <= line <= span[1]):
            rule["used"] += 1
            return True
    return False


def parse_info(path, rules, shipped):
    # Keep the shipped RTL files, and take the highest count seen at each point
    files = {}
    others = set()
    current = None
    name = None
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("SF:"):
                name = os.path.relpath(os.path.join(ROOT, line[3:]), ROOT)
                if name in shipped:
                    current = files.setdefault(name, {"lines": {}, "branches": {}})
                else:
                    current = None
                    if name.startswith("rtl" + os.sep):
                        others.add(name)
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
    return files, sorted(others)


def user_points(path):
    # Cover properties in a coverage file, as (checker module, property) and count
    points = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
            if fields.get("t") != "user":
                continue
            key = (fields.get("page", "").rpartition("/")[2], fields.get("o", ""))
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def file_row(name, counts):
    return "%-44s %7d / %6d %7.1f %7d / %6d %7.1f" % (
        name, counts[0], counts[1], percent(counts[0], counts[1]),
        counts[2], counts[3], percent(counts[2], counts[3]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join("build", "coverage"))
    parser.add_argument("--jobs", type=int, default=3, help="builds and runs at a time")
    parser.add_argument("--model-jobs", type=int, default=1,
                        help="compile jobs of each top-level model")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one run, s")
    parser.add_argument("--build-timeout", type=int, default=1800, help="limit of one build, s")
    parser.add_argument("--report-only", action="store_true", help="merge the coverage already run")
    parser.add_argument("tests", nargs="*", help="run only these, e.g. unit-l1_cache top-reg_rw")
    args = parser.parse_args()

    started = time.time()
    build = os.path.relpath(os.path.abspath(args.build), ROOT)
    shipped = shipped_files()
    rules, problems = load_exclusions(os.path.join(ROOT, HERE, "exclusions.txt"))
    cover_list = []
    for line in read_list(os.path.join(ROOT, HERE, "cover_points.txt")):
        target, _, text = line.partition(" ")
        module, _, label = target.partition(".")
        cover_list.append((module, label, text.strip()))
    runs = collect_runs(build)
    if args.tests:
        runs = [run for run in runs if run["name"] in args.tests]
    results = {}

    # Start the shared models and the coverage points of the shipped builds first, then the unit
    # runs, and each top-level run once its model is built
    if not args.report_only:
        shared_ok = {}
        tops = {}
        for run in runs:
            if run["model"]:
                tops.setdefault(run["top"], run)
        log("coverage: %d runs, %d shared models and the shipped builds on %d jobs" % (
            len(runs), len(tops), args.jobs))
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            pending = {}
            for top, run in tops.items():
                pending[pool.submit(build_shared, run, args)] = ("model", top)
            pending[pool.submit(build_denominator, build, args)] = ("points", None)
            for run in runs:
                if not run["model"]:
                    pending[pool.submit(run_one, run, args, shared_ok)] = ("run", run)
            while pending:
                done, _ = concurrent.futures.wait(pending,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    kind, item = pending.pop(future)
                    if kind == "model":
                        code, seconds = future.result()
                        shared_ok[item] = code == 0
                        log("coverage: %-28s %-20s %6.0f s, cpu %6.0f s" % (
                            "model " + item, "built" if code == 0 else "build failed", seconds,
                            CPU_SECONDS.get(tops[item]["model"], 0.0)))
                        for run in runs:
                            if run["model"] and run["top"] == item:
                                pending[pool.submit(run_one, run, args, shared_ok)] = ("run", run)
                    elif kind == "points":
                        status, seconds = future.result()
                        results["shipped builds"] = status
                        log("coverage: %-28s %-20s %6.0f s, cpu %6.0f s" % (
                            "shipped builds", status, seconds,
                            CPU_SECONDS.get(os.path.join(build, "builds"), 0.0)))
                    else:
                        run, status, seconds = future.result()
                        results[run["name"]] = status
                        log("coverage: %-28s %-20s %6.0f s, cpu %6.0f s" % (
                            run["name"], status, seconds, CPU_SECONDS.get(run["dir"], 0.0)))

    # Merge the coverage points of the shipped builds with every run that wrote coverage
    denominator = os.path.join(build, "builds", "coverage.dat")
    data = [os.path.join(run["dir"], "coverage.dat") for run in runs]
    data = [path for path in data if os.path.exists(os.path.join(ROOT, path))]
    if not os.path.exists(os.path.join(ROOT, denominator)) or not data:
        log("coverage: no coverage data")
        log("COVERAGE FAILED")
        return 1
    merged = os.path.join(build, "merged.dat")
    info = os.path.join(build, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged, denominator] + data, cwd=ROOT,
                   check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], cwd=ROOT, check=True)
    log("coverage: merged %d runs into %s" % (len(data), merged))

    # Lines and branches per shipped file
    files, others = parse_info(os.path.join(ROOT, info), rules, set(shipped))
    reached = set()
    for path in data:
        with open(os.path.join(ROOT, path), errors="replace") as handle:
            reached |= set(re.findall(r"\x01f\x02([^\x01']+)", handle.read()))
    reached = {os.path.normpath(name) for name in reached}
    text = ["%-44s %16s %8s %16s %8s" % ("RTL file", "lines", "%", "branches", "%")]
    total = [0, 0, 0, 0]
    for name in shipped:
        lines = files.get(name, {}).get("lines", {})
        branches = files.get(name, {}).get("branches", {})
        counts = [sum(1 for c in lines.values() if c), len(lines),
                  sum(1 for c in branches.values() if c), len(branches)]
        total = [a + b for a, b in zip(total, counts)]
        text.append(file_row(name, counts))
    text.append(file_row("total", total))
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    unreached = [name for name in shipped if name in files and name not in reached]
    for name in unreached:
        text.append("reached by no run, counted as uncovered: " + name)
    for name in shipped:
        if name not in files:
            text.append("no coverage points: " + name)
    for name in others:
        text.append("not in a shipped build, not counted: " + name)
    for rule in rules:
        if not rule["used"]:
            problems.append("exclusion that matches no coverage point: " + rule["text"])

    # Cover points of the test plan, with the runs that hit them
    hits = {}
    for path in data:
        run = os.path.relpath(os.path.dirname(path), build)
        for key, count in user_points(os.path.join(ROOT, path)).items():
            if count:
                hits.setdefault(key, []).append((run, count))
    text.append("")
    text.append("%-42s %6s  %s" % ("cover point", "hits", "runs"))
    missed = []
    for module, label, corner in cover_list:
        seen = hits.get((module, label), [])
        count = sum(c for _, c in seen)
        text.append("%-42s %6d  %s" % (module + "." + label, count,
                                       " ".join("%s:%d" % entry for entry in sorted(seen)) or "-"))
        if not count:
            missed.append("%s.%s (%s)" % (module, label, corner))
    with open(os.path.join(ROOT, build, "report.txt"), "w") as handle:
        handle.write("\n".join(text) + "\n")
    log("\n".join(text))

    # Verdict
    ok = True
    failed = sorted(name for name, status in results.items() if status != "passed")
    for name in failed:
        log("coverage: run %s %s" % (name, results[name]))
    if failed:
        log("coverage: %d of %d runs did not pass" % (len(failed), len(results)))
        ok = False
    if line_percent < TARGET_PERCENT or branch_percent < TARGET_PERCENT:
        log("coverage: below %.0f%% (lines %.1f%%, branches %.1f%%)" % (
            TARGET_PERCENT, line_percent, branch_percent))
        ok = False
    if unreached:
        log("coverage: %d shipped files reached by no run" % len(unreached))
        ok = False
    for name in missed:
        log("coverage: cover point never hit: " + name)
        ok = False
    for problem in problems:
        log("coverage: " + problem)
        ok = False
    log("coverage: lines %.1f%%, branches %.1f%%, %d of %d cover points hit, %.0f s, cpu %.0f s" % (
        line_percent, branch_percent, len(cover_list) - len(missed), len(cover_list),
        time.time() - started, sum(CPU_SECONDS.values())))
    log("COVERAGE %s" % ("PASSED" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
