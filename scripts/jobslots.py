"""Job slots shared with make's jobserver"""
import os
import re
import select
import threading


class Slots:
    """Slots for child processes.

    Under make -jN the slots come from make's jobserver, so that the tests, planted faults and proofs
    of one make command share its N slots, and the compiles of every child make draw on them too.
    Otherwise a fixed count is used.
    """

    def __init__(self, fallback):
        self.fallback = max(1, fallback)
        self.lock = threading.Lock()
        self.running = 0
        self.tokens = []
        self.read_fd = self.write_fd = None
        self._open_jobserver(os.environ.get("MAKEFLAGS", ""))

        # Lend the slot that make gave this script to the pool, because the script itself only waits.
        # Every child then runs on a token, and close() takes one token back for the lent slot.
        if self.shared:
            os.write(self.write_fd, b"+")

    def _open_jobserver(self, flags):
        match = re.search(r"--jobserver-auth=(\S+)", flags)
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                path = auth[len("fifo:"):]
                self.read_fd = os.open(path, os.O_RDONLY | os.O_NONBLOCK)
                self.write_fd = os.open(path, os.O_WRONLY)
            else:
                read_fd, write_fd = (int(part) for part in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                os.set_blocking(read_fd, False)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            self.read_fd = self.write_fd = None

    @property
    def shared(self):
        return self.read_fd is not None

    def describe(self):
        return "the job slots of make" if self.shared else f"{self.fallback} job slots"

    def _take_token(self):
        while True:
            ready, _, _ = select.select([self.read_fd], [], [], 1.0)
            if not ready:
                continue
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def acquire(self):
        if self.shared:
            token = self._take_token()
            with self.lock:
                self.tokens.append(token)
                self.running += 1
            return
        while True:
            with self.lock:
                if self.running < self.fallback:
                    self.running += 1
                    return
            select.select([], [], [], 0.2)

    def release(self):
        with self.lock:
            self.running -= 1
            if self.shared:
                os.write(self.write_fd, self.tokens.pop())

    def close(self):
        if self.shared:
            self._take_token()
            self.read_fd = self.write_fd = None
