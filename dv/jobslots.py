"""Job slots shared with an outer make through its jobserver."""

import array
import fcntl
import os
import re
import select
import threading
import termios
import time
from contextlib import contextmanager

AUTH = re.compile(r"--jobserver-auth=fifo:(\S+)")
OWN = b""


def outer_fifo(flags=None):
    """Path of the outer make's jobserver fifo, or None.

    Only the fifo form of make 4.4 is taken. A make started with -j1, or an
    older make that passes file descriptors, gives none, so the caller keeps
    its own job count.
    """
    flags = os.environ.get("MAKEFLAGS", "") if flags is None else flags
    if " -- " in f" {flags}":
        flags = f" {flags}".split(" -- ", 1)[0]
    match = AUTH.search(flags)
    if match is None or not os.path.exists(match.group(1)):
        return None
    return match.group(1)


class Slots:
    """One slot of the outer make for each task that runs.

    The recipe that started us already holds one slot, which any one task may
    take. Every further task reads a token from the fifo and writes it back
    when it ends, so the parts of one make share its -j count. Without an
    outer jobserver every task runs at once, within the caller's own limit.
    """

    def __init__(self, fifo, spare=0):
        self.fifo = fifo
        # A driver of lower priority takes a token only while more than
        # spare tokens are free, so the others get theirs first
        self.spare = spare
        self.lock = threading.Lock()
        self.own_free = True
        # Tasks get slots in the order they ask. Only the first in line waits
        # on the fifo, so a driver with many tasks queued has no better chance
        # at a freed token than a bench's make, which asks for one at a time.
        self.next_ticket = 0
        self.serving = 0
        # Our own open file of the fifo, so that reading it without blocking
        # leaves make's as it is
        self.fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK) if fifo else None

    @classmethod
    def from_env(cls, spare=0):
        return cls(outer_fifo(), spare)

    def free_tokens(self):
        count = array.array("i", [0])
        fcntl.ioctl(self.fd, termios.FIONREAD, count)
        return count[0]

    @property
    def shared(self):
        return self.fd is not None

    def acquire(self):
        """Wait for a slot; returns what release() takes back."""
        if self.fd is None:
            return None
        with self.lock:
            ticket = self.next_ticket
            self.next_ticket += 1
        # The own slot can come free while we wait for the fifo, so we wait on
        # the fifo a short while at a time and look at the own slot in between.
        # A token that nobody else has taken for a second is ours even within
        # the spare ones, so that no core stays idle.
        idle_since = None
        while True:
            with self.lock:
                first = ticket == self.serving
                if first and self.own_free:
                    self.own_free = False
                    self.serving += 1
                    return OWN
            if not first:
                time.sleep(0.05)
                continue
            if self.spare:
                free = self.free_tokens()
                idle_since = (idle_since or time.monotonic()) if free else None
                if free <= self.spare and (idle_since is None or time.monotonic() - idle_since < 1.0):
                    time.sleep(0.2)
                    continue
            readable, _, _ = select.select([self.fd], [], [], 0.2)
            if not readable:
                continue
            try:
                token = os.read(self.fd, 1)
            except BlockingIOError:
                continue
            if token:
                with self.lock:
                    self.serving += 1
                return token

    def release(self, token):
        if token is None:
            return
        if token == OWN:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fd, token)

    @contextmanager
    def slot(self):
        token = self.acquire()
        try:
            yield
        finally:
            self.release(token)

    def close(self):
        if self.fd is not None:
            os.close(self.fd)
            self.fd = None
