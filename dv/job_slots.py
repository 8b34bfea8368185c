"""Job slots taken from make's jobserver, so that the runners that one
make -jN starts side by side keep to N jobs between them."""

import contextlib
import os
import re
import threading


class JobSlots:
    """Outside a make -jN, or when the jobserver can't be opened, every
    slot is granted at once and the runner's own pool size is the limit."""

    def __init__(self):
        self.fd = None
        # the slot that make gave with the recipe, taken without a token
        self.free = 1
        self.ready = threading.Condition()
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fd = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fd = None

    def take(self):
        """The recipe's own slot, a token, or None for no jobserver."""
        with self.ready:
            while True:
                if self.free:
                    self.free -= 1
                    return b""
                if self.fd is None:
                    return None
                try:
                    token = os.read(self.fd, 1)
                except BlockingIOError:
                    token = b""
                if token:
                    return token
                # A waiting job must also see its own slot come back, so it
                # polls the jobserver rather than blocking on it.
                self.ready.wait(0.2)

    def give(self, token):
        with self.ready:
            if token:
                os.write(self.fd, token)
            elif token is not None:
                self.free += 1
            self.ready.notify()

    @contextlib.contextmanager
    def slot(self):
        token = self.take()
        try:
            yield
        finally:
            self.give(token)
