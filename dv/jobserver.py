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
        self.wide_lock = threading.Lock()
        self.local = threading.Semaphore(self.jobs - 1)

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

    def _take_one(self):
        # The runner's own slot can come free while a thread waits for the
        # jobserver, so the wait polls both
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            if not self.shared:
                if self.local.acquire(timeout=POLL_S):
                    return b"local"
                continue
            ready, _, _ = select.select([self.read_fd], [], [], POLL_S)
            if not ready:
                continue
            try:
                token = os.read(self.read_fd, 1)
            except (BlockingIOError, InterruptedError):
                continue
            if token:
                return token

    def _give_one(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif self.shared:
            os.write(self.write_fd, token)
        else:
            self.local.release()

    def acquire(self, count=1):
        """Take count slots. Wide requests queue one at a time, so two of them
        never hold part of the slots each while both wait for the rest."""
        count = max(1, min(count, self.jobs))
        if count == 1:
            return [self._take_one()]
        with self.wide_lock:
            return [self._take_one() for _ in range(count)]

    def release(self, tokens):
        for token in tokens:
            self._give_one(token)

    def run(self, work, items, width=lambda item: 1):
        """Run work(item) for every item, in the order given, each holding
        width(item) slots; yields (item, result) as each job ends."""
        def guarded(item):
            tokens = self.acquire(width(item))
            try:
                return work(item)
            finally:
                self.release(tokens)

        with concurrent.futures.ThreadPoolExecutor(max_workers=self.jobs) as pool:
            futures = {pool.submit(guarded, item): item for item in items}
            for future in concurrent.futures.as_completed(futures):
                yield futures[future], future.result()
