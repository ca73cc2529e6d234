"""Processor slots shared with make's job server"""

import collections
import os
import re
import select
import stat
import threading


def _split_flags(flags):
    # Take the job server and the job count out of make's flags, keep the rest
    auth = None
    kept = []
    for word in flags.split():
        match = re.match(r"^--jobserver-(?:auth|fds)=(.*)$", word)
        if match:
            auth = match.group(1)
        elif not re.match(r"^-j\d*$", word):
            kept.append(word)
    return auth, " ".join(kept)


def _open_server(auth):
    if not auth:
        return None
    try:
        if auth.startswith("fifo:"):
            read_fd = os.open(auth[len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
            return read_fd, read_fd
        read_fd, write_fd = (int(part) for part in auth.split(","))
        for fd in (read_fd, write_fd):
            mode = os.fstat(fd).st_mode
            if not (stat.S_ISFIFO(mode) or stat.S_ISCHR(mode)):
                return None
        os.set_blocking(read_fd, False)
        return read_fd, write_fd
    except (OSError, ValueError):
        return None


class Slots:
    """Slots for the processes of one runner.

    Under make -j the first slot is that of the runner's own recipe and each further one is a token
    read from the job server, so that the runners of make ci share one budget. Without a job server
    the runner keeps to its own count.
    """

    def __init__(self, limit):
        self.limit = max(1, limit)
        self.in_use = 0
        self.tokens = []
        self.lock = threading.Condition()
        self.queue = collections.deque()
        self.flags = os.environ.get("MAKEFLAGS", "")
        auth, kept = _split_flags(self.flags)
        self.server = _open_server(auth)

        # Run one process at a time where make's job server cannot be reached, as from a recipe of
        # an older make that keeps its pipe to recursive recipes, so that the sum stays in budget
        if auth and not self.server:
            print("job slots: make's job server %s cannot be opened, so one process runs at a time"
                  % auth, flush=True)
            self.limit = 1

        # Children run make on their own, so they get the flags without the job server
        if auth:
            os.environ["MAKEFLAGS"] = kept
            os.environ.pop("MFLAGS", None)

    def shared(self):
        return self.server is not None

    def make_environment(self):
        """Environment of a make that takes its further jobs from the job server itself."""
        environment = dict(os.environ)
        if self.server:
            environment["MAKEFLAGS"] = self.flags
        return environment

    def inherited(self):
        # Descriptors of a pipe job server, which such a make must inherit
        if self.server and self.server[0] != self.server[1]:
            return list(self.server)
        return []

    def _read_token(self, timeout):
        ready, _, _ = select.select([self.server[0]], [], [], timeout)
        if not ready:
            return None
        try:
            token = os.read(self.server[0], 1)
        except BlockingIOError:
            return None
        return token or None

    def _rebalance(self):
        # Hold one token fewer than the slots in use, since the recipe's own slot needs none
        with self.lock:
            while self.server and len(self.tokens) > max(0, self.in_use - 1):
                os.write(self.server[1], self.tokens.pop())
            self.lock.notify_all()

    def take(self, wanted=1):
        """Wait for one slot, then take up to wanted - 1 more that are free at once."""
        wanted = max(1, min(wanted, self.limit))

        # First come, first served, so that the runner's own order is kept
        ticket = object()
        with self.lock:
            self.queue.append(ticket)
            while self.queue[0] is not ticket or self.in_use >= self.limit:
                self.lock.wait()
            self.in_use += 1
        taken = 1

        # Wait for a token, unless the recipe's own slot comes free first
        while self.server:
            with self.lock:
                if len(self.tokens) >= self.in_use - 1:
                    break
            token = self._read_token(0.5)
            if token:
                with self.lock:
                    self.tokens.append(token)

        with self.lock:
            self.queue.popleft()
        self._rebalance()
        return taken + self.take_free(wanted - 1)

    def take_free(self, count):
        """Take up to count slots that are free now, without waiting and without passing a waiter."""
        taken = 0
        while taken < count:
            token = None
            with self.lock:
                if self.in_use >= self.limit or self.queue:
                    break
            if self.server:
                token = self._read_token(0)
                if not token:
                    break
            with self.lock:
                if token:
                    self.tokens.append(token)
                self.in_use += 1
            taken += 1
        self._rebalance()
        return taken

    def give(self, count=1):
        with self.lock:
            self.in_use -= count
        self._rebalance()

    def run(self, function, *args, wanted=1):
        taken = self.take(wanted)
        try:
            return function(*args)
        finally:
            self.give(taken)
