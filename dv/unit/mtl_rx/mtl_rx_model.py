"""Flit payload fields and the receive rules of Olivares-MTL, written from the interface specification."""

SLOT_W = 104
NUM_SLOTS = 4
LANE_W = 512
NUM_LANES = 4
DATA_LO = 416
DATA_W = 2048
MASK_LO = 104
MASK_W = 256
PAYLOAD_W = 2464

EMPTY = 0
READ = 1
WRITE = 2
WRITE_MASKED = 3
ATOMIC = 4
READ_DATA = 8
WRITE_DONE = 9
ATOMIC_DONE = 10
REQUESTS = (READ, WRITE, WRITE_MASKED, ATOMIC)
RESPONSES = (READ_DATA, WRITE_DONE, ATOMIC_DONE)

OK = 0
ADDRESS_ERROR = 5
MEMORY_ERROR = 6
WIRE_STATUSES = (OK, ADDRESS_ERROR, MEMORY_ERROR)
LAST_AMO = 9


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def put(value, high, low, field):
    width = high - low + 1
    assert 0 <= field < (1 << width), "field %d does not fit bits %d:%d" % (field, high, low)
    return value | (field << low)


# header builders, one per message type
def request_header(kind, tag, line_addr, count, ordered=0):
    header = put(0, 3, 0, kind)
    header = put(header, 14, 4, tag)
    header = put(header, 15, 15, ordered)
    header = put(header, 66, 16, line_addr)
    return put(header, 68, 67, count - 1)


def atomic_header(tag, addr, op, size, ordered=0):
    header = put(0, 3, 0, ATOMIC)
    header = put(header, 14, 4, tag)
    header = put(header, 15, 15, ordered)
    header = put(header, 72, 16, addr)
    header = put(header, 76, 73, op)
    return put(header, 77, 77, size)


def read_data_header(tag, status, first, count):
    header = put(0, 3, 0, READ_DATA)
    header = put(header, 14, 4, tag)
    header = put(header, 17, 15, status)
    header = put(header, 19, 18, first)
    return put(header, 21, 20, count - 1)


def done_header(kind, tag, status, old_value=0):
    header = put(0, 3, 0, kind)
    header = put(header, 14, 4, tag)
    header = put(header, 17, 15, status)
    if kind == ATOMIC_DONE:
        header = put(header, 81, 18, old_value)
    return header


def payload(slots, data=0, mask=None):
    """Slots is a list of up to four headers, the rest EMPTY. A mask goes
    into bits 359:104, in place of slots 1 to 3."""
    word = 0
    for index, header in enumerate(slots):
        word |= header << (SLOT_W * index)
    if mask is not None:
        word &= ~(((1 << MASK_W) - 1) << MASK_LO)
        word |= mask << MASK_LO
    return word | (data << DATA_LO)


def slot_of(word, index):
    return bits(word, SLOT_W * index + SLOT_W - 1, SLOT_W * index)


def data_of(word):
    return bits(word, DATA_LO + DATA_W - 1, DATA_LO)


def mask_of(word):
    return bits(word, MASK_LO + MASK_W - 1, MASK_LO)


def lines(first, count):
    return set(range(first, first + count))


def lanes_of(header):
    """Lanes a message carries, from the message table."""
    kind = bits(header, 3, 0)
    if kind in (WRITE, WRITE_MASKED):
        return lines(bits(header, 17, 16), bits(header, 68, 67) + 1)
    if kind == ATOMIC:
        # target line: byte address bits 7:6
        return {bits(header, 72, 16) >> 6 & 3}
    if kind == READ_DATA and bits(header, 17, 15) == OK:
        return lines(bits(header, 19, 18), bits(header, 21, 20) + 1)
    return set()


def format_faults(header, vc, num_tags):
    """Faults of one message by its own fields, as a list of words."""
    kind = bits(header, 3, 0)
    faults = []
    if kind not in REQUESTS + RESPONSES:
        faults.append("unknown type")
    elif vc == 0 and kind in RESPONSES:
        faults.append("response on VC 0")
    elif vc == 1 and kind in REQUESTS:
        faults.append("request on VC 1")
    if kind in (READ, WRITE, WRITE_MASKED) and bits(header, 17, 16) + bits(header, 68, 67) + 1 > 4:
        faults.append("lines past the block")
    if kind == ATOMIC:
        addr = bits(header, 72, 16)
        if bits(header, 76, 73) > LAST_AMO:
            faults.append("atomic operation")
        if addr % (8 if bits(header, 77, 77) else 4):
            faults.append("atomic alignment")
    if kind in RESPONSES:
        if bits(header, 14, 4) >= num_tags:
            faults.append("tag")
        if bits(header, 17, 15) not in WIRE_STATUSES:
            faults.append("status")
        if kind == READ_DATA and bits(header, 19, 18) + bits(header, 21, 20) + 1 > 4:
            faults.append("lines past the block")
    return faults


def messages(word, vc, num_tags):
    """The messages of a flit in the order they leave: (slot, faults).

    Slot 0 always leaves, as a malformed message when it is EMPTY. A
    WRITE_MASKED in slot 0 owns the flit. Otherwise every later slot that is
    not EMPTY is a message. Lanes are claimed by well-formed messages only.
    """
    kinds = [bits(slot_of(word, index), 3, 0) for index in range(NUM_SLOTS)]
    if kinds[0] == WRITE_MASKED:
        order = [0]
    else:
        order = [0] + [index for index in range(1, NUM_SLOTS) if kinds[index] != EMPTY]
    claimed = set()
    result = []
    for index in order:
        header = slot_of(word, index)
        faults = format_faults(header, vc, num_tags)
        if kinds[index] == EMPTY:
            faults.append("empty slot 0")
        if EMPTY in kinds[:index]:
            faults.append("after an empty slot")
        if kinds[index] == WRITE_MASKED and index != 0:
            faults.append("masked write past slot 0")
        lanes = lanes_of(header)
        if lanes & claimed:
            faults.append("lanes overlap")
        if not faults:
            claimed |= lanes
        result.append((index, faults))
    return result


class RxModel:
    """Cycle model of the two flit registers. Outputs are read before
    step(), which applies one clock edge."""

    def __init__(self, num_tags):
        self.num_tags = num_tags
        self.reset()

    def reset(self):
        self.flit = [None, None]
        self.left = [[], []]

    def head(self, vc):
        return self.left[vc][0] if self.left[vc] else None

    def valid(self, vc, flush):
        head = self.head(vc)
        return head is not None and not head[1] and not flush

    def malformed(self, vc, flush):
        head = self.head(vc)
        return head is not None and bool(head[1]) and not flush

    def ready(self, vc, consumer_ready):
        """Empty, or the last message leaves in this cycle."""
        if not self.left[vc]:
            return True
        if len(self.left[vc]) > 1:
            return False
        return bool(self.left[vc][0][1]) or bool(consumer_ready)

    def step(self, consumer_ready, flush, transfer):
        """transfer is None or (vc, payload)."""
        for vc in range(2):
            if flush:
                self.left[vc] = []
            elif self.left[vc] and (self.left[vc][0][1] or consumer_ready[vc]):
                self.left[vc].pop(0)
        if transfer is not None:
            vc, word = transfer
            self.flit[vc] = word
            self.left[vc] = messages(word, vc, self.num_tags)
