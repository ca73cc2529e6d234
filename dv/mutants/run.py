#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from job_slots import Slots  # noqa: E402

TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COPIED = ["Makefile", "rtl", "dv", "sw", "tools"]
TIME_LIMIT_S = 900
EQUIV_PREFIX = "equiv-"
MAX_WAIVERS = 2


def read_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                fields = line.rstrip("\n").split("\t")
                fields += [""] * (9 - len(fields))
                rows.append(dict(zip(["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"], fields)))
    return rows


def rtl_files(copy, row):
    test = row["test"]
    if test.startswith(EQUIV_PREFIX):
        folders = sorted(entry.name for entry in os.scandir(os.path.join(copy, "rtl")) if entry.is_dir())
        return sum([["-y", "rtl/" + folder] for folder in folders], []) + [row["file"]]
    if test.startswith("top-"):
        listing = os.path.join(copy, "rtl", "amv_m2m_top.f")
    else:
        listing = os.path.join(copy, "dv", "unit", test[len("unit-"):], "files.f")
    files = []
    with open(listing) as handle:
        for line in handle:
            word = line.strip()
            if word.startswith("rtl/") and word.endswith(".v"):
                files.append(word)
    return files


def run_one(row, build):
    copy = os.path.join(build, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, name),
                            ignore=shutil.ignore_patterns("__pycache__", ".pytest_cache"))
        else:
            shutil.copy(source, copy)

    # Apply the fault to the copy
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # Follow the line if edits above it have moved it, to the nearest copy of its text
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        places = sorted((abs(index - number), index) for index, text in enumerate(lines)
                        if text.strip() == row["old"])
        if not places or (len(places) > 1 and places[0][0] == places[1][0]):
            return row, "LINE GONE", 0.0
        number = places[0][1]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    # Refuse a fault that does not build
    start = time.time()
    check = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                            "-Irtl/include"] + rtl_files(copy, row),
                           cwd=copy, capture_output=True, text=True)
    if check.returncode != 0:
        return row, "NO BUILD", time.time() - start

    if row["test"].startswith(EQUIV_PREFIX):
        return row, prove(row, copy), time.time() - start

    # Run its test
    try:
        result = subprocess.run(["make", "-s", "BUILD=" + os.path.join(copy, "build"), row["test"]],
                                cwd=copy, capture_output=True, text=True, timeout=TIME_LIMIT_S)
        state = "KILLED" if result.returncode != 0 else "SURVIVED"
    except subprocess.TimeoutExpired:
        state = "TIMEOUT"
    return row, state, time.time() - start


def prove(row, copy):
    name = row["test"][len(EQUIV_PREFIX):]
    harness = os.path.join(ROOT, "dv", "mutants", "equiv", name)
    script = os.path.join(harness, name + ".sby")
    if not os.path.isfile(script):
        return "NOT PROVED"

    # Keep an unmutated tree beside the copy for the original module
    gold = os.path.join(copy, "gold")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(gold, "rtl"))

    # Rename the mutated module so that both can be read together
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(copy, row["file"])) as handle:
        text = handle.read()
    renamed, count = re.subn(r"^module\s+%s\b" % re.escape(module), "module %s_mutant" % module, text,
                             flags=re.MULTILINE)
    if count != 1:
        return "NOT PROVED"
    mutant = os.path.join(copy, module + "_mutant.v")
    with open(mutant, "w") as handle:
        handle.write(renamed)

    # Run the proof from its own folder
    environment = dict(os.environ, AMV_GOLD_RTL=os.path.join(gold, "rtl"), AMV_MUTANT=mutant)
    work = os.path.join(copy, "proof")
    try:
        result = subprocess.run(["sby", "-f", "-d", work, script], cwd=harness, env=environment,
                                capture_output=True, text=True, timeout=TIME_LIMIT_S)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    with open(os.path.join(copy, "proof.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    # Count only a finished proof, not a failed base case, an undecided induction or an error
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "EQUIVALENT"
    return "NOT PROVED"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    table = read_table()

    # Refuse a table with more waivers than the plan allows
    waived = [row["id"] for row in table if row["waiver"]]
    if len(waived) > MAX_WAIVERS:
        print("mutants: %d rows waived (%s), at most %d allowed" % (len(waived), ", ".join(waived), MAX_WAIVERS),
              flush=True)
        return 1

    rows = [row for row in table if not args.ids or row["id"] in args.ids]
    print("mutants: running %d deliberate test bugs on %d jobs" % (len(rows), args.jobs), flush=True)
    counts = {}
    bad = 0
    slots = Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(slots.run, run_one, row, os.path.abspath(args.build)) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, state, seconds = future.result()
            if state == "SURVIVED" and row["waiver"]:
                state = "WAIVED"
            counts[state] = counts.get(state, 0) + 1
            if state not in ("KILLED", "WAIVED", "EQUIVALENT"):
                bad += 1
            print("%-10s %s %s:%s by %s %.0fs" % (state, row["id"], row["file"], row["line"], row["test"], seconds),
                  flush=True)
    print("mutants: " + ", ".join("%d %s" % (count, state.lower()) for state, count in sorted(counts.items())))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
