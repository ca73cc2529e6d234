"""Recorded run times"""

import os
import threading

_LOCK = threading.Lock()


def read_times(path):
    """Wall and processor seconds of each run in a record file, by name; empty without one."""
    times = {}
    if not os.path.exists(path):
        return times
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3 or fields[0].startswith("#"):
                continue
            try:
                times[fields[0]] = (float(fields[1]), float(fields[2]))
            except ValueError:
                continue
    return times


def record_time(path, name, wall, cpu):
    """Keep the latest times of one run, beside the other runs' entries in the file."""
    with _LOCK:
        times = read_times(path)
        times[name] = (wall, cpu)
        os.makedirs(os.path.dirname(path) or ".", exist_ok=True)

        # Write a new file and move it in place, so that a reader never sees half a file
        temporary = "%s.%d" % (path, os.getpid())
        with open(temporary, "w") as handle:
            handle.write("# run, wall seconds, processor seconds of its last run\n")
            for entry in sorted(times):
                handle.write("%s %.0f %.0f\n" % (entry, times[entry][0], times[entry][1]))
        os.replace(temporary, path)


def longest_first(names, recorded, committed):
    """Order runs by their recorded processor time, or else by the committed one.

    A run with neither counts as zero. Runs of equal time keep their given order.
    """
    def seconds(name):
        if name in recorded:
            return recorded[name][1]
        return committed.get(name, 0.0)

    return sorted(names, key=lambda name: -seconds(name))
