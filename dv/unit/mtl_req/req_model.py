"""Requester reference: request checks, message headers and per-tag outcomes, from the interface specification."""

# operations, message types and statuses
OP_READ, OP_WRITE, OP_ATOMIC = 0, 1, 2
T_READ, T_WRITE, T_WRITE_MASKED, T_ATOMIC = 1, 2, 3, 4
T_READ_DATA, T_WRITE_DONE, T_ATOMIC_DONE = 8, 9, 10
OK, BAD_REQUEST, LINK_DOWN, TIMEOUT, LINK_RESET, ADDRESS_ERROR, MEMORY_ERROR = range(7)
LINK_STATUSES = (OK, ADDRESS_ERROR, MEMORY_ERROR)
STATUS_NAMES = ["OK", "BAD_REQUEST", "LINK_DOWN", "TIMEOUT", "LINK_RESET", "ADDRESS_ERROR", "MEMORY_ERROR"]

ANSWER_TYPE = {OP_READ: T_READ_DATA, OP_WRITE: T_WRITE_DONE, OP_ATOMIC: T_ATOMIC_DONE}

LINE_BYTES = 64
LANES = 4
MASK_W = 256
DATA_W = 2048

FREE, OUTSTANDING, QUARANTINED = "FREE", "OUTSTANDING", "QUARANTINED"


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def line_span(addr, lines):
    first = (addr >> 6) & 3
    return first, [lane for lane in range(LANES) if first <= lane < first + lines]


def lane_bytes(lanes):
    mask = 0
    for lane in lanes:
        mask |= ((1 << LINE_BYTES) - 1) << (LINE_BYTES * lane)
    return mask


class Request:
    """One request presented at s_req."""

    def __init__(self, op, ident, addr, lines, ordered, mask, data, amo_op, amo_size):
        self.op = op
        self.ident = ident
        self.addr = addr
        self.lines = lines
        self.ordered = ordered
        self.mask = mask
        self.data = data
        self.amo_op = amo_op
        self.amo_size = amo_size
        # filled in by the bench
        self.presented = None
        self.accepted = None
        self.expect = None
        self.tag = None

    def bad(self):
        if self.op == 3:
            return True
        if self.op in (OP_READ, OP_WRITE):
            first = (self.addr >> 6) & 3
            if self.addr & 0x3F or self.lines == 0 or self.lines > 4 or first + self.lines > 4:
                return True
            if self.op == OP_WRITE:
                _, lanes = line_span(self.addr, self.lines)
                if self.mask & ~lane_bytes(lanes):
                    return True
            return False
        align = 7 if self.amo_size else 3
        return self.amo_op > 9 or bool(self.addr & align)

    def masked(self):
        if self.op != OP_WRITE:
            return False
        _, lanes = line_span(self.addr, self.lines)
        full = lane_bytes(lanes)
        return self.mask & full != full

    def lanes(self):
        if self.op == OP_READ:
            return 0
        first, lanes = line_span(self.addr, self.lines)
        if self.op == OP_ATOMIC:
            return 1 << first
        return sum(1 << lane for lane in lanes)

    def header(self, tag):
        if self.op == OP_READ:
            kind = T_READ
        elif self.op == OP_ATOMIC:
            kind = T_ATOMIC
        else:
            kind = T_WRITE_MASKED if self.masked() else T_WRITE
        word = kind | (tag << 4) | (self.ordered << 15)
        if self.op == OP_ATOMIC:
            word |= self.addr << 16
            word |= self.amo_op << 73
            word |= self.amo_size << 77
        else:
            word |= (self.addr >> 6) << 16
            word |= (self.lines - 1) << 67
        return word


def response_header(kind, tag, status, first_line=0, count=1, old_value=0):
    word = kind | (tag << 4) | (status << 15)
    if kind == T_READ_DATA:
        word |= first_line << 18
        word |= (count - 1) << 20
    elif kind == T_ATOMIC_DONE:
        word |= old_value << 18
    return word


class TagTable:
    """Tag states as the specification gives them, updated by the bench at
    the cycle each change takes effect."""

    def __init__(self, num_tags):
        self.num_tags = num_tags
        self.clear()

    def clear(self):
        self.state = [FREE] * self.num_tags
        self.reset_pending = [False] * self.num_tags
        self.request = [None] * self.num_tags

    def lowest_free(self):
        for tag in range(self.num_tags):
            if self.state[tag] == FREE:
                return tag
        return None

    def busy(self):
        return any(state != FREE for state in self.state)

    def pending_resets(self):
        return [tag for tag in range(self.num_tags) if self.reset_pending[tag]]

    def take(self, tag, request):
        assert self.state[tag] == FREE
        self.state[tag] = OUTSTANDING
        self.reset_pending[tag] = False
        self.request[tag] = request

    def free(self, tag):
        self.state[tag] = FREE
        self.reset_pending[tag] = False
        self.request[tag] = None

    def outcome(self, tag, kind):
        """What a link response of this type does to the tag: deliver, late or bad."""
        if self.reset_pending[tag] or self.state[tag] == FREE:
            return "bad"
        if self.state[tag] == QUARANTINED:
            return "late"
        if ANSWER_TYPE[self.request[tag].op] != kind:
            return "bad"
        return "deliver"

    def flush(self):
        for tag in range(self.num_tags):
            if self.state[tag] == OUTSTANDING:
                self.reset_pending[tag] = True
            elif self.state[tag] == QUARANTINED:
                self.free(tag)
