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

    def __init__(self, fallback, keep_own=False):
        self.fallback = max(1, fallback)
        self.lock = threading.Lock()
        self.running = 0
        self.tokens = []
        self.kept = []
        self.read_fd = self.write_fd = None
        self.flags = os.environ.get("MAKEFLAGS", "")
        self._open_jobserver(self.flags)

        # Lend the slot that make gave this script to the pool, because the script itself only waits.
        # Every child then runs on a token, and close() takes one token back for the lent slot. A script
        # with work to start at once keeps its slot for that work instead.
        if self.shared:
            if keep_own:
                self.kept.append(b"+")
            else:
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

    @property
    def total(self):
        """Slots of the whole make command, or the fixed count"""
        match = re.search(r"(?:^|\s)-j(\d+)", self.flags)
        return int(match.group(1)) if self.shared and match else self.fallback

    def describe(self):
        return f"the {self.total} job slots of make" if self.shared else f"{self.fallback} job slots"

    def _take_token(self):
        # Poll briefly, so that a slot kept by release() is seen soon too
        while True:
            with self.lock:
                if self.kept:
                    return self.kept.pop()
            ready, _, _ = select.select([self.read_fd], [], [], 0.2)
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

    def release(self, keep=False):
        """Give a slot back, or with keep hold it for the next acquire()"""
        with self.lock:
            self.running -= 1
            if self.shared:
                token = self.tokens.pop()
                if keep:
                    self.kept.append(token)
                else:
                    os.write(self.write_fd, token)

    def flush(self):
        """Give back the slots that release() kept"""
        with self.lock:
            while self.kept:
                os.write(self.write_fd, self.kept.pop())

    def close(self):
        if self.shared:
            with self.lock:
                own = self.kept.pop() if self.kept else None
            if own is None:
                self._take_token()
            self.flush()
            self.read_fd = self.write_fd = None


class Lent:
    """Jobserver of one child make, holding the slots lent to it.

    The child make gets the slot it was started in plus every token put into this pipe, and no other
    process can take them. The lender keeps count and returns as many slots to the shared pool once the
    child has ended.
    """

    def __init__(self, flags):
        self.read_fd, self.write_fd = os.pipe()
        self.count = 0
        other = re.sub(r"(?:^|\s)(?:-j\d*|--jobserver-(?:auth|fds)=\S+)", "", flags).strip()
        self.flags = f"{other} -j --jobserver-auth={self.read_fd},{self.write_fd}".strip()

    @property
    def fds(self):
        return self.read_fd, self.write_fd

    def lend(self):
        os.write(self.write_fd, b"+")
        self.count += 1

    def close(self):
        os.close(self.read_fd)
        os.close(self.write_fd)
