"""Job slots shared with a parallel make."""

import os
import re
import threading


class JobSlots:
    """The runner's own make slot plus tokens from make's job server.

    Outside a parallel make, take and give do nothing and the runner's job count holds.
    """

    def __init__(self):
        self.fifo = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and os.path.exists(match.group(1)):
            self.fifo = os.open(match.group(1), os.O_RDWR)
        self.own_free = True
        self.lock = threading.Lock()

    def take(self):
        """Take the own slot if it is free, else wait for a token."""
        if self.fifo is None:
            return None
        with self.lock:
            if self.own_free:
                self.own_free = False
                return b""
        return os.read(self.fifo, 1)

    def give(self, token):
        if self.fifo is None:
            return
        if token == b"":
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fifo, token)
