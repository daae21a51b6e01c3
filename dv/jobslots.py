"""Job slots shared with an outer make through its jobserver."""

import os
import re
import threading
from contextlib import contextmanager

AUTH = re.compile(r"--jobserver-auth=fifo:(\S+)")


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
    """At most `limit` tasks at once, each holding one slot of the outer make.

    The recipe that started us already holds one slot, which the first task
    takes. Every further task reads a token from the fifo and writes it back
    when it ends, so the parts of one make run share its -j count.
    """

    def __init__(self, fifo):
        self.fifo = fifo
        self.lock = threading.Lock()
        self.own_free = True
        self.fd = os.open(fifo, os.O_RDWR) if fifo else None

    @classmethod
    def from_env(cls):
        return cls(outer_fifo())

    @property
    def shared(self):
        return self.fd is not None

    def acquire(self):
        with self.lock:
            if self.own_free or self.fd is None:
                self.own_free = False
                return None
        token = b""
        while not token:
            token = os.read(self.fd, 1)
        return token

    def release(self, token):
        if token is None:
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
