#!/usr/bin/env python3
"""Formal proofs"""

import argparse
import concurrent.futures
import glob
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from job_slots import Slots  # noqa: E402

TIME_LIMIT_S = 600


def log(message):
    print(message, flush=True)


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


def task_applies(prefix, task, tags):
    # A line prefix names tasks or task tags, each possibly negated with ~
    names = prefix.replace(",", " ").split()
    own = {task} | set(tags.get(task, []))
    negated = [name[1:] for name in names if name.startswith("~")]
    plain = [name for name in names if not name.startswith("~")]
    if plain:
        return bool(own & set(plain))
    return not own & set(negated)


def read_config(path):
    tasks = []
    tags = {}
    sections = {}
    section = None
    with open(path) as handle:
        for line in handle:
            stripped = line.strip()
            if stripped.startswith("[") and stripped.endswith("]"):
                section = stripped[1:-1]
                sections.setdefault(section, [])
            elif section == "tasks" and stripped and not stripped.startswith("#"):
                words = stripped.split()
                tasks.append(words[0])
                tags[words[0]] = words[1:]
            elif section is not None and stripped and not stripped.startswith("#"):
                sections[section].append(stripped)
    sections["_tags"] = tags
    return tasks or [None], sections


def section_lines(sections, name, task):
    lines = []
    for line in sections.get(name, []):
        match = re.match(r"^([~\w, ]+):\s+(.*)$", line)
        if match and task is not None:
            if task_applies(match.group(1), task, sections["_tags"]):
                lines.append(match.group(2))
        elif not match:
            lines.append(line)
    return lines


def describe(sections, task):
    options = {}
    for line in section_lines(sections, "options", task):
        key, _, value = line.partition(" ")
        options[key] = value.strip()
    engines = section_lines(sections, "engines", task)
    mode = options.get("mode", "?")
    kind = {"prove": "full", "bmc": "BMC", "cover": "cover"}.get(mode, mode)
    if mode in ("bmc", "cover"):
        kind += " %s" % options.get("depth", "20")
    elif mode == "prove" and engines and engines[0].split()[0] == "smtbmc":
        kind = "k-ind %s" % options.get("depth", "20")
    return kind, " ".join(engines[0].split()[:2]) if engines else "?"


def descendants(pid):
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open("/proc/%s/stat" % entry) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(entry))
    found = []
    pending = [pid]
    while pending:
        parent = pending.pop()
        for child in children.get(parent, []):
            found.append(child)
            pending.append(child)
    return found


def stop(process):
    # Kill sby and every process below it, since it starts the provers in their own process groups.
    # Return the processor time of the processes below sby, which no wait collects once killed.
    victims = descendants(process.pid)
    seconds = 0.0
    for pid in victims:
        try:
            with open("/proc/%d/stat" % pid) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            seconds += sum(int(field) for field in fields[11:15]) / os.sysconf("SC_CLK_TCK")
        except (OSError, ValueError):
            pass
    for pid in [process.pid] + victims:
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    return seconds


def run_one(sby, task, build, limit):
    name = os.path.splitext(os.path.basename(sby))[0]
    label = name + (":" + task if task else "")
    work = os.path.join(build, name + ("_" + task if task else ""))
    command = ["sby", "-f", "-d", work, os.path.relpath(sby, ROOT)] + ([task] if task else [])
    os.makedirs(build, exist_ok=True)
    log_path = work + ".log"
    start = time.time()
    timed_out = False
    returncode = None
    cpu = 0.0
    with open(log_path, "w") as handle:
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        except OSError as error:
            handle.write("cannot start sby: %s\n" % error)
            return label, "ERROR", 0.0, 0.0, [], log_path

        # Wait for sby with its resource use, which includes the provers it waited for, and add
        # that of the provers still running when a proof is stopped at the limit
        while returncode is None:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid == process.pid:
                returncode = os.waitstatus_to_exitcode(status)
                cpu = usage.ru_utime + usage.ru_stime
                break
            if time.time() - start > limit:
                cpu = stop(process)
                timed_out = True
                pid, status, usage = os.wait4(process.pid, 0)
                returncode = os.waitstatus_to_exitcode(status)
                cpu += usage.ru_utime + usage.ru_stime
                break
            time.sleep(0.5)
        process.returncode = returncode
    seconds = time.time() - start
    with open(log_path, errors="replace") as handle:
        text = handle.read()

    # Take the verdict from the last summary line of sby, and nothing else
    status = "ERROR"
    matches = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    if matches:
        status = matches[-1][0]
        if status == "PASS" and (returncode != 0 or matches[-1][1] != "0"):
            status = "ERROR"
    if status == "UNKNOWN":
        status = "UNDECIDED"
    if timed_out:
        status = "TIMEOUT"
    failed = re.findall(r"failed assertion \S+?\.(\S+) at", text)
    failed += re.findall(r"Assert failed in \S+: \S+ \((\S+)\)", text)
    return label, status, seconds, cpu, sorted(set(failed)), log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join("build", "formal"))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=TIME_LIMIT_S, help="wall-clock limit of one proof, s")
    parser.add_argument("--list", action="store_true", help="list the proofs and stop")
    parser.add_argument("targets", nargs="*", help="property files or tasks to run, e.g. amv_l1_cache or amv_window:ownership")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    files = sorted(glob.glob(os.path.join(ROOT, "dv", "formal", "*.sby")))
    known = read_list(os.path.join(ROOT, "dv", "formal", "known_failures.txt"))

    # Collect every task of every property file
    jobs = []
    for path in files:
        name = os.path.splitext(os.path.basename(path))[0]
        tasks, sections = read_config(path)
        for task in tasks:
            label = name + (":" + task if task else "")
            if args.targets and name not in args.targets and label not in args.targets:
                continue
            kind, engine = describe(sections, task)
            jobs.append((label, path, task, kind, engine))
    if args.list:
        for label, _, _, kind, engine in jobs:
            log("%-34s %-10s %s" % (label, kind, engine))
        return 0
    if not jobs:
        log("formal: no proof matches %s" % " ".join(args.targets))
        return 1
    for name in known:
        if name not in [job[0] for job in jobs] and not args.targets:
            log("formal: known failure %s names no proof" % name)
            return 1
    log("formal: %d proofs on %d jobs, limit %d s each" % (len(jobs), args.jobs, args.timeout))

    # Run the proofs, a few at a time. Start the bounded ones first, since they take longest, so
    # that the short ones fill the gaps at the end of the run.
    start = time.time()
    results = {}
    order = sorted(jobs, key=lambda job: not job[3].startswith("BMC"))
    # A k-induction runs its base case and induction step at once, so it asks for two slots
    slots = Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(slots.run, run_one, path, task, build, args.timeout,
                               wanted=2 if kind.startswith("k-ind") else 1): label
                   for label, path, task, kind, _ in order}
        for future in concurrent.futures.as_completed(futures):
            label, status, seconds, cpu, failed, log_path = future.result()
            results[label] = (status, seconds, cpu)
            log("formal: %-34s %-9s %5.0f s, %5.0f s processor" % (label, status, seconds, cpu))
            for prop in failed:
                log("formal:   failed %s" % prop)
            if status != "PASS":
                log("formal:   log %s, which ends:" % os.path.relpath(log_path, ROOT))
                with open(log_path, errors="replace") as handle:
                    for line in handle.read().splitlines()[-15:]:
                        log("formal:     " + line)

    # Summarize every proof, known failures apart
    log("")
    log("%-34s %-10s %-13s %-10s %6s %9s" % ("proof", "kind", "engine", "result", "time", "processor"))
    bad = []
    known_failed = []
    for label, _, _, kind, engine in jobs:
        status, seconds, cpu = results[label]
        result = status
        if status == "FAIL" and label in known:
            result = "KNOWN FAIL"
            known_failed.append(label)
        elif status != "PASS":
            bad.append(label)
        elif label in known:
            result = "PASS (listed as a known failure)"
        log("%-34s %-10s %-13s %-10s %5.0f s %7.0f s" % (label, kind, engine, result, seconds, cpu))
    log("")
    for label in known_failed:
        log("formal: known failure %s: %s" % (label, known[label]))
    log("formal: %d passed, %d known failures, %d failed, undecided or errors" %
        (len(jobs) - len(bad) - len(known_failed), len(known_failed), len(bad)))
    log("formal: %.0f s wall clock, %.0f s processor time in all" %
        (time.time() - start, sum(result[2] for result in results.values())))
    if bad:
        log("formal: not passed: " + " ".join(bad))
    log("FORMAL %s" % ("PASSED" if not bad else "FAILED"))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
