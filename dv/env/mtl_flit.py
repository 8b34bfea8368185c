"""Olivares-MTL messages and flit payloads: constants, encoding and the checks of a sent flit."""

from olv_link import CheckError

PAYLOAD_W = 2464
SLOT_W = 104
NUM_SLOTS = 4
DATA_LO = 416
LANE_W = 512
NUM_LANES = 4
DATA_W = 2048
MASK_LO = 104
MASK_W = 256
WIRE_TAG_W = 11

SLOT_MASK = (1 << SLOT_W) - 1
LANE_MASK = (1 << LANE_W) - 1
DATA_MASK = (1 << DATA_W) - 1

VC_REQ = 0
VC_RSP = 1

# message types
T_EMPTY = 0
T_READ = 1
T_WRITE = 2
T_WRITE_MASKED = 3
T_ATOMIC = 4
T_READ_DATA = 8
T_WRITE_DONE = 9
T_ATOMIC_DONE = 10
REQUEST_TYPES = (T_READ, T_WRITE, T_WRITE_MASKED, T_ATOMIC)
RESPONSE_TYPES = (T_READ_DATA, T_WRITE_DONE, T_ATOMIC_DONE)
TYPE_NAME = {T_EMPTY: "EMPTY", T_READ: "READ", T_WRITE: "WRITE", T_WRITE_MASKED: "WRITE_MASKED",
             T_ATOMIC: "ATOMIC", T_READ_DATA: "READ_DATA", T_WRITE_DONE: "WRITE_DONE",
             T_ATOMIC_DONE: "ATOMIC_DONE"}

# local operations
OP_READ = 0
OP_WRITE = 1
OP_ATOMIC = 2
OP_NAME = {0: "READ", 1: "WRITE", 2: "ATOMIC", 3: "OP3"}

# atomic operations
AMO_ADD, AMO_SWAP, AMO_CAS, AMO_AND, AMO_OR, AMO_XOR, AMO_SMIN, AMO_SMAX, AMO_UMIN, AMO_UMAX = range(10)
AMO_NAME = ("ADD", "SWAP", "CAS", "AND", "OR", "XOR", "SMIN", "SMAX", "UMIN", "UMAX")

# statuses
OK = 0
BAD_REQUEST = 1
LINK_DOWN = 2
TIMEOUT = 3
LINK_RESET = 4
ADDRESS_ERROR = 5
MEMORY_ERROR = 6
STATUS_NAME = ("OK", "BAD_REQUEST", "LINK_DOWN", "TIMEOUT", "LINK_RESET", "ADDRESS_ERROR", "MEMORY_ERROR", "7")
WIRE_STATUSES = (OK, ADDRESS_ERROR, MEMORY_ERROR)

# response type of each request type
RESPONSE_OF = {T_READ: T_READ_DATA, T_WRITE: T_WRITE_DONE, T_WRITE_MASKED: T_WRITE_DONE, T_ATOMIC: T_ATOMIC_DONE}


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def lanes_of(first, count):
    return ((1 << count) - 1) << first


def lane_bits(data, lanes):
    """data with every lane outside the 4-bit lane mask cleared"""
    kept = 0
    for lane in range(NUM_LANES):
        if lanes >> lane & 1:
            kept |= data & (LANE_MASK << (LANE_W * lane))
    return kept


def byte_mask_of_lines(lanes):
    mask = 0
    for lane in range(NUM_LANES):
        if lanes >> lane & 1:
            mask |= ((1 << 64) - 1) << (64 * lane)
    return mask


def bits_of_bytes(mask):
    """a 2,048-bit mask with every byte selected by the 256-bit byte mask set"""
    bits = 0
    byte = 0
    while mask:
        if mask & 1:
            bits |= 0xFF << (8 * byte)
        mask >>= 1
        byte += 1
    return bits


class Message:
    """One header with the data lanes it carries, decoded or to be encoded."""

    __slots__ = ("type", "tag", "ordered", "block", "first", "count", "addr", "amo_op", "amo_size", "status",
                 "old", "lanes", "data", "mask", "header")

    def __init__(self, kind, tag=0):
        self.type = kind
        self.tag = tag
        self.ordered = 0
        self.block = 0
        self.first = 0
        self.count = 1
        self.addr = 0
        self.amo_op = 0
        self.amo_size = 0
        self.status = OK
        self.old = 0
        self.lanes = 0
        self.data = 0
        self.mask = 0
        self.header = 0

    @property
    def name(self):
        return TYPE_NAME.get(self.type, "type %d" % self.type)

    def __repr__(self):
        text = "%s tag %d" % (self.name, self.tag)
        if self.type in (T_READ, T_WRITE, T_WRITE_MASKED):
            text += " block 0x%x lines %d+%d%s" % (self.block, self.first, self.count, " ordered" * self.ordered)
        elif self.type == T_ATOMIC:
            text += " addr 0x%x %s/%d%s" % (self.addr, AMO_NAME[self.amo_op] if self.amo_op < 10 else self.amo_op,
                                             32 << self.amo_size, " ordered" * self.ordered)
        elif self.type in RESPONSE_TYPES:
            text += " %s" % STATUS_NAME[self.status]
        return text

    def encode_header(self):
        header = self.type | self.tag << 4
        if self.type in (T_READ, T_WRITE, T_WRITE_MASKED):
            header |= self.ordered << 15 | (self.block << 2 | self.first) << 16 | (self.count - 1) << 67
        elif self.type == T_ATOMIC:
            header |= self.ordered << 15 | self.addr << 16 | self.amo_op << 73 | self.amo_size << 77
        elif self.type == T_READ_DATA:
            header |= self.status << 15 | self.first << 18 | (self.count - 1) << 20
        elif self.type == T_WRITE_DONE:
            header |= self.status << 15
        elif self.type == T_ATOMIC_DONE:
            header |= self.status << 15 | self.old << 18
        return header


def decode_header(header):
    kind = header & 0xF
    message = Message(kind, field(header, 14, 4))
    message.header = header
    if kind in (T_READ, T_WRITE, T_WRITE_MASKED):
        line_address = field(header, 66, 16)
        message.ordered = field(header, 15, 15)
        message.block = line_address >> 2
        message.first = line_address & 3
        message.count = field(header, 68, 67) + 1
        if kind != T_READ:
            message.lanes = lanes_of(message.first, message.count) & 0xF
    elif kind == T_ATOMIC:
        message.ordered = field(header, 15, 15)
        message.addr = field(header, 72, 16)
        message.block = message.addr >> 8
        message.first = field(message.addr, 7, 6)
        message.amo_op = field(header, 76, 73)
        message.amo_size = field(header, 77, 77)
        message.lanes = 1 << message.first
    elif kind in RESPONSE_TYPES:
        message.status = field(header, 17, 15)
        if kind == T_READ_DATA:
            message.first = field(header, 19, 18)
            message.count = field(header, 21, 20) + 1
            if message.status == OK:
                message.lanes = lanes_of(message.first, message.count) & 0xF
        elif kind == T_ATOMIC_DONE:
            message.old = field(header, 81, 18)
    return message


# highest header bit that each type may set
HEADER_TOP = {T_READ: 68, T_WRITE: 68, T_WRITE_MASKED: 68, T_ATOMIC: 77, T_READ_DATA: 21, T_WRITE_DONE: 17,
              T_ATOMIC_DONE: 81}


def decode_sent(payload, vc):
    """The messages of a flit that a port sent, checked against every rule of the flit format.

    Raises CheckError on the first rule broken. Each message gets the data
    of its own lanes.
    """
    data = payload >> DATA_LO
    headers = [(payload >> (SLOT_W * slot)) & SLOT_MASK for slot in range(NUM_SLOTS)]
    messages = []
    used_lanes = 0
    if headers[0] & 0xF == T_WRITE_MASKED:
        if vc != VC_REQ:
            raise CheckError("WRITE_MASKED on VC %d" % vc)
        if payload >> (MASK_LO + MASK_W) & ((1 << (DATA_LO - MASK_LO - MASK_W)) - 1):
            raise CheckError("WRITE_MASKED with the spare bits of slot 3 set")
        headers = headers[:1]
    for slot, header in enumerate(headers):
        kind = header & 0xF
        if kind == T_EMPTY:
            if header:
                raise CheckError("EMPTY slot %d with bits set: 0x%x" % (slot, header))
            if slot == 0:
                raise CheckError("flit with slot 0 EMPTY")
            continue
        if any(headers[earlier] & 0xF == T_EMPTY for earlier in range(slot)):
            raise CheckError("message in slot %d after an EMPTY slot" % slot)
        if kind not in HEADER_TOP:
            raise CheckError("unknown type %d in slot %d" % (kind, slot))
        if (kind in REQUEST_TYPES) != (vc == VC_REQ):
            raise CheckError("%s on VC %d" % (TYPE_NAME[kind], vc))
        if kind == T_WRITE_MASKED and slot:
            raise CheckError("WRITE_MASKED in slot %d" % slot)
        if header >> (HEADER_TOP[kind] + 1):
            raise CheckError("%s with bits above %d set: 0x%x" % (TYPE_NAME[kind], HEADER_TOP[kind], header))
        message = decode_header(header)
        if slot == 0 and kind == T_WRITE_MASKED:
            message.mask = field(payload, MASK_LO + MASK_W - 1, MASK_LO)
        if kind in REQUEST_TYPES or kind == T_READ_DATA:
            if message.first + message.count > NUM_LANES:
                raise CheckError("%r runs past its block" % message)
        if kind in RESPONSE_TYPES and message.status not in WIRE_STATUSES:
            raise CheckError("%r with a status that is not sent" % message)
        if kind == T_ATOMIC:
            if message.amo_op > AMO_UMAX:
                raise CheckError("%r with an unknown operation" % message)
            if message.addr & ((4 << message.amo_size) - 1):
                raise CheckError("%r not aligned to its size" % message)
        if message.lanes & used_lanes:
            raise CheckError("%r shares a lane with an earlier message" % message)
        used_lanes |= message.lanes
        message.data = lane_bits(data, message.lanes)
        messages.append(message)
    return messages


def encode_payload(messages, data=0, mask=None):
    """A payload of up to four headers, the data field and, for a WRITE_MASKED, its mask."""
    payload = data << DATA_LO
    for slot, message in enumerate(messages):
        payload |= (message.encode_header() if isinstance(message, Message) else message) << (SLOT_W * slot)
    if mask is not None:
        payload |= mask << MASK_LO
    return payload


MALFORMED_KINDS = ("empty", "empty_then_slots", "unknown", "wrong_vc", "two_unknown", "past_block", "amo_op",
                   "amo_unaligned", "status", "rsp_past_block", "tag")


def malformed_kinds(vc, num_tags):
    """The malformed flits that can be made for a VC and a build."""
    kinds = ["empty", "empty_then_slots", "unknown", "wrong_vc", "two_unknown"]
    if vc == VC_REQ:
        kinds += ["past_block", "amo_op", "amo_unaligned"]
    else:
        kinds += ["status", "rsp_past_block"]
        if num_tags < 1 << WIRE_TAG_W:
            kinds.append("tag")
    return kinds


def malformed_payload(rng, vc, num_tags, kinds=None, kind=None):
    """A flit whose every message the receive unit must drop, the number of messages it counts, and its kind."""
    noise = rng.getrandbits(DATA_W) << DATA_LO
    if kind is None:
        kind = rng.choice([name for name in malformed_kinds(vc, num_tags) if kinds is None or name in kinds])
    tag = rng.randrange(min(num_tags, 1 << WIRE_TAG_W))
    if kind == "empty":
        return noise, 1, kind
    if kind == "empty_then_slots":
        # the EMPTY slot 0 counts once, and so does each message after it
        rest = 0
        filled = rng.randint(1, NUM_SLOTS - 1)
        for slot in range(1, filled + 1):
            rest |= (rng.getrandbits(SLOT_W) | 1) << (SLOT_W * slot)
        return noise | rest, 1 + filled, kind
    if kind in ("unknown", "two_unknown"):
        headers = [rng.choice((5, 6, 7, 11, 12, 13, 14, 15)) | tag << 4]
        if kind == "two_unknown":
            headers.append(rng.choice((5, 6, 7, 11, 12, 13, 14, 15)) | rng.getrandbits(11) << 4)
        return noise | encode_payload(headers), len(headers), kind
    if kind == "wrong_vc":
        message = Message(rng.choice(RESPONSE_TYPES if vc == VC_REQ else (T_READ, T_ATOMIC)), tag)
        return noise | encode_payload([message]), 1, kind
    if kind == "past_block":
        message = Message(T_READ, tag)
        message.first = rng.randint(1, 3)
        message.count = rng.randint(5 - message.first, 4)
        return noise | encode_payload([message]), 1, kind
    if kind in ("amo_op", "amo_unaligned"):
        message = Message(T_ATOMIC, tag)
        message.addr = rng.getrandbits(57) & ~7
        message.amo_size = 1
        message.amo_op = rng.randint(10, 15) if kind == "amo_op" else rng.randint(0, 9)
        if kind == "amo_unaligned":
            message.addr |= rng.randint(1, 7)
        return noise | encode_payload([message]), 1, kind
    if kind == "status":
        message = Message(rng.choice(RESPONSE_TYPES), tag)
        message.status = rng.choice((1, 2, 3, 4, 7))
        return noise | encode_payload([message]), 1, kind
    if kind == "rsp_past_block":
        message = Message(T_READ_DATA, tag)
        message.first = rng.randint(1, 3)
        message.count = rng.randint(5 - message.first, 4)
        return noise | encode_payload([message]), 1, kind
    message = Message(rng.choice(RESPONSE_TYPES), rng.randrange(num_tags, 1 << WIRE_TAG_W))
    return noise | encode_payload([message]), 1, kind
