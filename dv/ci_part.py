#!/usr/bin/env python3
"""One part of make ci"""

import argparse
import os
import subprocess
import sys
import time


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", help="name that marks every line of the part")
    parser.add_argument("result", help="file that gets the exit code, wall time and processor time")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command

    # Keep the job server's descriptors open for make below
    start = time.time()
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               close_fds=False)
    for raw in process.stdout:
        line = raw.decode(errors="replace").rstrip("\n")
        print("[%s] %s" % (args.name, line), flush=True)

    # Count the processor time of every process that the part waited for
    _, status, usage = os.wait4(process.pid, 0)
    code = os.waitstatus_to_exitcode(status)
    seconds = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    with open(args.result, "w") as handle:
        handle.write("%d %.0f %.0f\n" % (code, seconds, cpu))
    return 1 if code else 0


if __name__ == "__main__":
    sys.exit(main())
