"""Local agents of one port: random requests on s_req over a few hot blocks, and response stalls on m_rsp."""

from collections import deque

from mtl_flit import (
    DATA_W,
    LANE_W,
    OP_ATOMIC,
    OP_READ,
    OP_WRITE,
    byte_mask_of_lines,
    lanes_of,
)


class Request:
    """One request presented on s_req, and everything the model learns about it."""

    __slots__ = ("port", "number", "id", "op", "addr", "lines", "ordered", "mask", "data", "amo_op", "amo_size",
                 "presented", "accepted", "local", "may_time_out", "sent", "epoch", "tag", "message", "access",
                 "completion", "arrived", "appeared", "status", "done", "timed_out", "reset_due", "lost",
                 "address_error", "skipped", "late", "wanted", "delivered")

    def __init__(self, port, number):
        self.port = port
        self.number = number
        self.id = 0
        self.op = OP_READ
        self.addr = 0
        self.lines = 1
        self.ordered = 0
        self.mask = 0
        self.data = 0
        self.amo_op = 0
        self.amo_size = 0
        self.presented = None
        self.accepted = None
        self.local = None
        self.may_time_out = False
        self.sent = None
        self.epoch = None
        self.tag = None
        self.message = None
        self.access = None
        self.completion = None
        self.arrived = None
        self.appeared = None
        self.status = None
        self.done = None
        self.timed_out = False
        self.reset_due = None
        self.lost = False
        self.address_error = None
        self.skipped = False
        self.late = False
        self.wanted = ""
        self.delivered = None

    @property
    def block(self):
        return self.addr >> 8

    @property
    def first(self):
        return self.addr >> 6 & 3

    @property
    def lanes(self):
        """Lines of the block that a good request touches."""
        if self.op == OP_ATOMIC:
            return 1 << self.first
        return lanes_of(self.first, self.lines) & 0xF

    @property
    def kind(self):
        if self.op == OP_READ:
            return "READ"
        if self.op == OP_ATOMIC:
            return "ATOMIC"
        if self.op == OP_WRITE:
            return "WRITE" if self.mask == byte_mask_of_lines(self.lanes) else "WRITE_MASKED"
        return "OP3"

    def __repr__(self):
        text = "%s#%d id %d %s addr 0x%x" % (self.port, self.number, self.id, self.kind, self.addr)
        if self.op in (OP_READ, OP_WRITE):
            text += " lines %d" % self.lines
        elif self.op == OP_ATOMIC:
            text += " op %d size %d" % (self.amo_op, 32 << self.amo_size)
        if self.ordered:
            text += " ordered"
        if self.accepted is not None:
            text += " accepted %d" % self.accepted
        return text


class Layout:
    """Blocks of the peer's memory that one port's agents aim at.

    A few hot blocks make conflicts frequent. One of them equals another on
    block address bits 11:0, so the completer's conservative match orders
    them too. The aperture holds the hot blocks, and two blocks just
    outside it draw ADDRESS_ERROR.
    """

    def __init__(self, rng):
        self.base = (rng.getrandbits(49) & ~0x3FFF) | 0x100
        self.limit = self.base + 0x1003
        self.hot = [self.base, self.base + 1, self.base + 2, self.base + 0x1000, self.base + 0x1003]
        self.outside = [self.base - 1, self.limit + 1]
        self.outside_rate = 0.02
        # hot words for atomics: (byte address, size in bytes)
        line = self.base << 8 | 1 << 6
        self.words = [(line, 8), (line + 8, 4), (line + 12, 4), (line + 8, 8), ((self.base + 0x1000) << 8 | 0x80, 8)]

    def pick_block(self, rng):
        if self.outside_rate and rng.random() < self.outside_rate:
            return rng.choice(self.outside)
        return rng.choice(self.hot)


class Agent:
    """Presents one request at a time on s_req and holds it, unchanged, until it is accepted.

    IDs are unique among the requests outstanding, so each response names
    one request. The mix gives the weight of each kind of request.
    """

    MIX = {"read": 30, "write": 20, "masked": 14, "atomic": 22, "bad": 3}

    def __init__(self, name, rng, id_w, layout, peek=None):
        self.name = name
        self.rng = rng
        self.id_w = id_w
        self.layout = layout
        self.peek = peek
        ids = list(range(1 << id_w))
        rng.shuffle(ids)
        self.free_ids = deque(ids)
        self.rate = 0.0
        self.limit = None
        self.mix = dict(self.MIX)
        self.ordered_rate = 0.06
        self.current = None
        self.made = 0
        self.number = 0
        self.response_ready = 0.8
        self.stall = 0
        self.stall_rate = 0.01
        self.stall_length = (5, 40)
        self.maker = None
        self.queue = deque()

    def set_rate(self, rate, limit=None):
        self.rate = rate
        self.limit = limit

    def reset(self):
        """The port was reset with its agents' record of requests outstanding."""
        ids = list(range(1 << self.id_w))
        self.rng.shuffle(ids)
        self.free_ids = deque(ids)
        self.current = None
        self.queue.clear()

    def send(self, request):
        """Queues a request made with take_id False; it gets an ID when it is presented."""
        self.queue.append(request)

    def drive(self, cycle):
        if self.current is None and self.queue and self.free_ids:
            request = self.queue.popleft()
            request.id = self.free_ids.popleft()
            request.presented = cycle
            self.current = request
            self.made += 1
        if self.current is None and self.rate and self.free_ids and self.rng.random() < self.rate:
            if self.limit is None or self.made < self.limit:
                request = self.maker(self) if self.maker else self.make()
                if request is not None:
                    request.presented = cycle
                    self.current = request
                    self.made += 1
        return self.current

    def response_ready_now(self):
        if self.stall:
            self.stall -= 1
            return 0
        if self.stall_rate and self.rng.random() < self.stall_rate:
            self.stall = self.rng.randint(*self.stall_length)
            return 0
        return int(self.rng.random() < self.response_ready)

    def accepted(self, cycle):
        request = self.current
        request.accepted = cycle
        self.current = None
        return request

    def release_id(self, ident):
        self.free_ids.append(ident)

    # requests

    def new_request(self, take_id=True):
        request = Request(self.name, self.number)
        self.number += 1
        if take_id:
            request.id = self.free_ids.popleft()
        rng = self.rng
        # fields that the operation ignores carry noise
        request.lines = rng.randint(0, 7)
        request.mask = rng.getrandbits(256) if rng.random() < 0.3 else 0
        request.data = rng.getrandbits(DATA_W) if rng.random() < 0.3 else 0
        request.amo_op = rng.randint(0, 15)
        request.amo_size = rng.randint(0, 1)
        request.ordered = int(rng.random() < self.ordered_rate)
        return request

    def make(self, kind=None, block=None, take_id=True):
        rng = self.rng
        if kind is None:
            kinds = list(self.mix)
            kind = rng.choices(kinds, weights=[self.mix[name] for name in kinds])[0]
        request = self.new_request(take_id)
        request.wanted = kind
        if block is None:
            block = self.layout.pick_block(rng)
        if kind in ("read", "write", "masked"):
            first = rng.randint(0, 3)
            count = rng.randint(1, 4 - first)
            request.addr = block << 8 | first << 6
            request.lines = count
            line_bytes = byte_mask_of_lines(lanes_of(first, count))
            if kind == "read":
                request.op = OP_READ
            else:
                request.op = OP_WRITE
                request.data = rng.getrandbits(DATA_W)
                if kind == "write":
                    request.mask = line_bytes
                else:
                    style = rng.random()
                    if style < 0.4:
                        request.mask = rng.getrandbits(256) & line_bytes
                    elif style < 0.7:
                        request.mask = line_bytes & ~(1 << rng.choice([b for b in range(256) if line_bytes >> b & 1]))
                    else:
                        request.mask = line_bytes & (rng.getrandbits(256) & rng.getrandbits(256))
        elif kind == "atomic":
            self.make_atomic(request, block)
        else:
            self.make_bad(request, block)
        return request

    def make_atomic(self, request, block, operation=None, word=None):
        rng = self.rng
        request.op = OP_ATOMIC
        if word is None and rng.random() < 0.6:
            word = rng.choice(self.layout.words)
        if word is not None:
            request.addr, size = word
        else:
            size = rng.choice((4, 8))
            request.addr = block << 8 | rng.randrange(0, 256, size)
        request.amo_size = int(size == 8)
        request.amo_op = rng.randint(0, 9) if operation is None else operation
        lane = request.addr >> 6 & 3
        operand_a = rng.getrandbits(64)
        operand_b = rng.getrandbits(64)
        if request.amo_op == 2 and self.peek is not None and rng.random() < 0.5:
            # compare with what the memory holds now, so that some swaps happen
            operand_b = self.peek(request.addr, size)
        value = operand_a | operand_b << 64 | rng.getrandbits(LANE_W - 128) << 128
        request.data = (request.data & ~(((1 << LANE_W) - 1) << (LANE_W * lane))) | value << (LANE_W * lane)
        return request

    def make_bad(self, request, block):
        rng = self.rng
        flaw = rng.choice(("op3", "unaligned", "no_lines", "many_lines", "past_block", "mask", "amo_op",
                           "amo_unaligned"))
        request.wanted = "bad " + flaw
        first = rng.randint(0, 3)
        count = rng.randint(1, 4 - first)
        request.addr = block << 8 | first << 6
        request.lines = count
        request.op = rng.choice((OP_READ, OP_WRITE))
        line_bytes = byte_mask_of_lines(lanes_of(first, count))
        request.mask = line_bytes if request.op == OP_WRITE else request.mask
        if flaw == "op3":
            request.op = 3
        elif flaw == "unaligned":
            request.addr |= rng.randint(1, 63)
        elif flaw == "no_lines":
            request.lines = 0
        elif flaw == "many_lines":
            request.lines = rng.randint(5, 7)
        elif flaw == "past_block":
            request.addr = block << 8 | rng.randint(1, 3) << 6
            request.lines = rng.randint(5 - (request.addr >> 6 & 3), 4)
        elif flaw == "mask":
            request.op = OP_WRITE
            outside = [b for b in range(256) if not line_bytes >> b & 1]
            if not outside:
                first, count = 0, 3
                request.addr = block << 8
                request.lines = 3
                line_bytes = byte_mask_of_lines(lanes_of(0, 3))
                outside = list(range(192, 256))
            request.mask = line_bytes | 1 << rng.choice(outside)
        else:
            self.make_atomic(request, block)
            if flaw == "amo_op":
                request.amo_op = rng.randint(10, 15)
            else:
                size = 4 << request.amo_size
                request.addr = (request.addr & ~(size - 1)) | rng.randint(1, size - 1)
        return request
