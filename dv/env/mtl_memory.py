"""Memory model of one port: takes the completer's requests, answers them out of order, performs atomics."""

import random

from mtl_flit import (
    AMO_ADD,
    AMO_AND,
    AMO_CAS,
    AMO_OR,
    AMO_SMAX,
    AMO_SMIN,
    AMO_SWAP,
    AMO_UMAX,
    AMO_UMIN,
    AMO_XOR,
    DATA_W,
    LANE_W,
    OP_ATOMIC,
    OP_READ,
    OP_WRITE,
    CheckError,
    byte_mask_of_lines,
    lane_bits,
)


def atomic_result(op, size, old, a, b):
    """New value of an atomic of size bytes (4 or 8); operands are cut to the size."""
    bits = 8 * size
    top = (1 << bits) - 1
    old &= top
    a &= top
    b &= top

    def signed(value):
        return value - (1 << bits) if value >> (bits - 1) else value

    if op == AMO_ADD:
        return (old + a) & top
    if op == AMO_SWAP:
        return a
    if op == AMO_CAS:
        return a if old == b else old
    if op == AMO_AND:
        return old & a
    if op == AMO_OR:
        return old | a
    if op == AMO_XOR:
        return old ^ a
    if op == AMO_SMIN:
        return a if signed(a) < signed(old) else old
    if op == AMO_SMAX:
        return a if signed(a) > signed(old) else old
    if op == AMO_UMIN:
        return min(old, a)
    if op == AMO_UMAX:
        return max(old, a)
    raise CheckError("atomic operation %d reached memory" % op)


def atomic_target(mask):
    """First byte and size of an atomic's byte mask, or None when it is not 4 or 8 aligned bytes."""
    if not mask:
        return None
    low = (mask & -mask).bit_length() - 1
    size = bin(mask).count("1")
    if size not in (4, 8) or mask != ((1 << size) - 1) << low or low % size:
        return None
    return low, size


class Access:
    """One request taken on m_mem_req, with what the memory did and answered."""

    __slots__ = ("tag", "op", "block", "lines", "mask", "data", "amo_op", "amo_size", "taken", "due",
                 "performed", "answered", "retired", "error", "response", "old", "request", "orphan",
                 "presented")

    def __init__(self, tag, op, block, lines, mask, data, amo_op, amo_size, taken, due):
        self.tag = tag
        self.op = op
        self.block = block
        self.lines = lines
        self.mask = mask
        self.data = data
        self.amo_op = amo_op
        self.amo_size = amo_size
        self.taken = taken
        self.due = due
        self.performed = None
        self.answered = None
        self.retired = None
        self.error = 0
        self.response = 0
        self.old = None
        self.request = None
        self.orphan = False
        self.presented = None

    def __repr__(self):
        return "%s tag %d block 0x%x lines 0x%x taken %d" % (("READ", "WRITE", "ATOMIC", "?")[self.op], self.tag,
                                                          self.block, self.lines, self.taken)


class Memory:
    """Answers after a random latency, in any order, and performs every operation when it answers.

    mem_idle is raised only in a cycle where nothing is outstanding and
    m_mem_req_ready is low, so it never needs the request valid of the
    same cycle. A side agent, standing for the other ports of the die,
    performs atomics on the hot words directly.
    """

    def __init__(self, name, rng):
        self.name = name
        self.rng = rng
        self.content_seed = rng.getrandbits(32)
        self.blocks = {}
        self.outstanding = {}
        self.presented = None
        self.latency = (1, 12)
        self.long_latency = (40, 120)
        self.long_rate = 0.03
        self.ready_probability = 0.8
        self.error_rate = 0.02
        self.idle_probability = 0.5
        self.never_idle = False
        self.side_rate = 0.0
        self.side_words = []
        self.side_atomics = 0
        self.side_log = []
        self.listeners = []
        self.taken_total = 0
        self.errors_answered = 0
        self.last_taken = None
        self.held = None
        self.ready = 0
        self.idle = 0
        self.answer_order = "random"

    # contents

    def block(self, address):
        contents = self.blocks.get(address)
        if contents is None:
            seeded = random.Random(self.content_seed * 1000003 + address)
            contents = bytearray(seeded.getrandbits(2048).to_bytes(256, "little"))
            self.blocks[address] = contents
        return contents

    def read_value(self, address, size):
        contents = self.block(address >> 8)
        offset = address & 0xFF
        return int.from_bytes(contents[offset:offset + size], "little")

    def write_value(self, address, size, value):
        contents = self.block(address >> 8)
        offset = address & 0xFF
        contents[offset:offset + size] = value.to_bytes(size, "little")

    def snapshot(self, address):
        return int.from_bytes(self.block(address), "little")

    # one cycle

    def drive(self, cycle):
        """Values of the memory's outputs for this cycle."""
        if self.side_rate and self.side_words and self.rng.random() < self.side_rate:
            address, size = self.rng.choice(self.side_words)
            old = self.read_value(address, size)
            self.write_value(address, size, atomic_result(AMO_ADD, size, old, 1, 0))
            self.side_atomics += 1
            self.side_log.append((address, size, old))

        if self.presented is None:
            due = [access for access in self.outstanding.values() if access.due <= cycle and access.answered is None]
            if due:
                if self.answer_order == "oldest":
                    access = min(due, key=lambda entry: entry.taken)
                else:
                    access = self.rng.choice(due)
                self._perform(access, cycle)
                self.presented = access

        busy = bool(self.outstanding)
        self.ready = int(self.rng.random() < self.ready_probability)
        self.idle = 0
        if not busy and not self.never_idle and self.rng.random() < self.idle_probability:
            self.ready = 0
            self.idle = 1
        return self.ready, self.presented, self.idle

    def _perform(self, access, cycle):
        access.answered = cycle
        access.performed = cycle
        if self.rng.random() < self.error_rate:
            access.error = 1
            access.response = self.rng.getrandbits(DATA_W)
            self.errors_answered += 1
            return
        contents = self.block(access.block)
        if access.op == OP_READ:
            block = int.from_bytes(contents, "little")
            others = 0xF & ~access.lines
            access.response = lane_bits(block, access.lines) | lane_bits(self.rng.getrandbits(DATA_W), others)
        elif access.op == OP_WRITE:
            for byte in range(256):
                if access.mask >> byte & 1:
                    contents[byte] = access.data >> (8 * byte) & 0xFF
            access.response = self.rng.getrandbits(DATA_W)
        else:
            low, size = atomic_target(access.mask)
            lane = access.data >> (LANE_W * (low // 64))
            operand_a = lane & ((1 << 64) - 1)
            operand_b = lane >> 64 & ((1 << 64) - 1)
            old = int.from_bytes(contents[low:low + size], "little")
            new = atomic_result(access.amo_op, size, old, operand_a, operand_b)
            contents[low:low + size] = new.to_bytes(size, "little")
            access.old = old
            access.response = old | self.rng.getrandbits(DATA_W - 64) << 64

    def take(self, cycle, tag, op, block, lines, mask, data, amo_op, amo_size):
        """A request taken on m_mem_req in this cycle."""
        if tag in self.outstanding:
            raise CheckError("memory %s: request with tag %d, which is at memory since cycle %d"
                             % (self.name, tag, self.outstanding[tag].taken))
        self.check_fields(op, lines, mask, amo_op, amo_size)
        low, high = self.long_latency if self.rng.random() < self.long_rate else self.latency
        access = Access(tag, op, block, lines, mask, data, amo_op, amo_size, cycle, cycle + self.rng.randint(low, high))
        self.outstanding[tag] = access
        self.taken_total += 1
        self.last_taken = cycle
        return access

    def check_fields(self, op, lines, mask, amo_op, amo_size):
        if op not in (OP_READ, OP_WRITE, OP_ATOMIC):
            raise CheckError("memory %s: request with operation %d" % (self.name, op))
        if op != OP_ATOMIC and (amo_op or amo_size):
            raise CheckError("memory %s: %s with atomic operation %d and size %d"
                             % (self.name, ("READ", "WRITE")[op], amo_op, amo_size))
        if not lines:
            raise CheckError("memory %s: request with no line" % self.name)
        line_bytes = byte_mask_of_lines(lines)
        if op == OP_READ and mask != line_bytes:
            raise CheckError("memory %s: READ of lines 0x%x with mask 0x%x" % (self.name, lines, mask))
        if op == OP_WRITE and mask & ~line_bytes:
            raise CheckError("memory %s: WRITE of lines 0x%x with mask bits outside them: 0x%x"
                             % (self.name, lines, mask))
        if op == OP_ATOMIC:
            target = atomic_target(mask)
            if target is None or target[1] != 4 << amo_size or lines != 1 << (target[0] // 64):
                raise CheckError("memory %s: ATOMIC of size %d with lines 0x%x and mask 0x%x"
                                 % (self.name, 4 << amo_size, lines, mask))

    def retire(self, cycle):
        """The presented response was taken in this cycle."""
        access = self.presented
        access.retired = cycle
        del self.outstanding[access.tag]
        self.presented = None
        return access

    def quiet(self):
        return not self.outstanding
