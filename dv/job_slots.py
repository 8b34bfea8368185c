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
        self.free = 1
        self.lock = threading.Lock()
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fd = os.open(match.group(1), os.O_RDWR)
            except OSError:
                self.fd = None

    @contextlib.contextmanager
    def slot(self):
        # The recipe's own slot comes from make with the recipe, so the
        # first job takes it and only further jobs read a token.
        token = None
        with self.lock:
            own = self.free > 0
            if own:
                self.free -= 1
        if not own and self.fd is not None:
            token = os.read(self.fd, 1)
        try:
            yield
        finally:
            if token:
                os.write(self.fd, token)
            elif own:
                with self.lock:
                    self.free += 1
