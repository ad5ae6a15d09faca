# ============================================================================
# jobserver.py : job slots shared with make's jobserver
# ============================================================================
"""Job slots for the Python runners of the test flow.

Under ``make -jN`` every runner takes its slots from make's jobserver, so the
whole flow keeps to N jobs however many runners it starts side by side. Run
outside make, a runner has a fixed number of slots of its own.
"""

import concurrent.futures
import os
import re
import select
import threading
import time

POLL_S = 0.2


class JobSlots:
    """Slots of make's jobserver, or a fixed count without one.

    The runner holds one slot from make for as long as it runs. Every further
    slot is a byte read from the jobserver and written back when its job ends.
    """

    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.read_fd = self.write_fd = None
        self.own_free = True
        self.lock = threading.Lock()
        self.local = threading.Semaphore(self.jobs - 1)
        self.held = threading.local()

        flags = os.environ.get("MAKEFLAGS", "")
        auth = re.search(r"--jobserver-(?:auth|fds)=(\S+)", flags)
        if not auth:
            return
        try:
            if auth.group(1).startswith("fifo:"):
                fd = os.open(auth.group(1)[5:], os.O_RDWR | os.O_NONBLOCK)
                self.read_fd = self.write_fd = fd
            else:
                read_fd, write_fd = (int(f) for f in auth.group(1).split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            # A recipe without '+' does not get the jobserver's pipe
            self.read_fd = self.write_fd = None

    @property
    def shared(self):
        return self.read_fd is not None

    def _try_one(self, wait):
        """One slot, or None when none comes within wait seconds."""
        with self.lock:
            if self.own_free:
                self.own_free = False
                return "own"
        if not self.shared:
            return "local" if self.local.acquire(timeout=wait) else None
        ready, _, _ = select.select([self.read_fd], [], [], wait)
        if not ready:
            return None
        try:
            token = os.read(self.read_fd, 1)
        except (BlockingIOError, InterruptedError):
            return None
        return token or None

    def _give_one(self, token):
        if token == "own":
            with self.lock:
                self.own_free = True
        elif token == "local":
            self.local.release()
        else:
            os.write(self.write_fd, token)

    def acquire(self, count=1):
        """One slot, waiting for it, and up to count - 1 more that are free at
        once. A wide job never holds slots idle while it waits for more."""
        tokens = []
        while not tokens:
            # The runner's own slot can come free while the jobserver is
            # empty, so the wait polls both
            token = self._try_one(POLL_S)
            if token is not None:
                tokens.append(token)
        while len(tokens) < min(count, self.jobs):
            token = self._try_one(0)
            if token is None:
                break
            tokens.append(token)
        return tokens

    def release(self, tokens):
        for token in tokens:
            self._give_one(token)

    def granted(self):
        """Slots held by the job of the calling thread."""
        return getattr(self.held, "count", 1)

    def run(self, work, items, width=lambda item: 1, ready=lambda item: True):
        """Run work(item) for every item, each with up to width(item) slots.
        Items start in the order given, an item only once ready(item) holds.
        Yields (item, result) as each job ends."""
        def guarded(item, tokens):
            self.held.count = len(tokens)
            try:
                return work(item)
            finally:
                self.release(tokens)

        pending = list(range(len(items)))
        futures = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(pending))) as pool:
            while pending or futures:
                for future in [f for f in futures if f.done()]:
                    yield items[futures.pop(future)], future.result()
                if not pending:
                    if futures:
                        concurrent.futures.wait(futures, timeout=POLL_S,
                                                return_when=concurrent.futures.FIRST_COMPLETED)
                    continue
                index = next((i for i in pending if ready(items[i])), None)
                if index is None:
                    time.sleep(POLL_S)
                    continue
                token = self._try_one(POLL_S)
                if token is None:
                    continue
                tokens = [token]
                while len(tokens) < min(width(items[index]), self.jobs):
                    token = self._try_one(0)
                    if token is None:
                        break
                    tokens.append(token)
                pending.remove(index)
                futures[pool.submit(guarded, items[index], tokens)] = index
