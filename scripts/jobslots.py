"""Job slots shared with a parallel make, so that steps run side by side stay within its -j."""

import os
import re
import stat
import threading
import time
from contextlib import contextmanager


class Slots:
    """The slot of the calling job, and further slots from the make's jobserver when it has one.

    The own slot is tried first, so one thread always makes progress and a job never waits for
    the slots that the other jobs hold. Without a jobserver, at most `alone` threads run at once.
    """

    def __init__(self, alone=1):
        self.own = threading.Lock()
        self.fifo = None
        self.alone = threading.BoundedSemaphore(max(1, alone))
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and os.path.exists(match.group(1)) and stat.S_ISFIFO(os.stat(match.group(1)).st_mode):
            self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)

    @contextmanager
    def slot(self):
        if self.fifo is None:
            with self.alone:
                yield
        else:
            # Neither wait may block alone: a thread blocked on the fifo would never see the own
            # slot come free, and the jobs of a make can hold every token between them.
            while True:
                if self.own.acquire(blocking=False):
                    try:
                        yield
                    finally:
                        self.own.release()
                    return
                try:
                    token = os.read(self.fifo, 1)
                except BlockingIOError:
                    token = b""
                if token:
                    break
                time.sleep(0.05)
            try:
                yield
            finally:
                os.write(self.fifo, token)
