"""Cycle model of the Olivares-MTL completer with its hazard table."""

from mtl_flit import (ADDRESS_ERROR, MEMORY_ERROR, OK, OP_ATOMIC, OP_READ, OP_WRITE, T_ATOMIC, T_ATOMIC_DONE, T_READ,
                      T_READ_DATA, T_WRITE, T_WRITE_DONE, T_WRITE_MASKED, Message, byte_mask_of_lines, lanes_of)

MATCH_MASK = (1 << 12) - 1
OLD_MASK = (1 << 64) - 1


class Request:
    """One request message as the receive unit presents it."""

    def __init__(self, serial, kind, tag, block=0, first=0, count=1, addr=0, ordered=0, amo_op=0, amo_size=0,
                 data=0, mask=0):
        self.serial = serial
        self.kind = kind
        self.tag = tag
        self.ordered = ordered
        self.first = first
        self.count = count
        self.addr = addr
        self.amo_op = amo_op
        self.amo_size = amo_size
        self.data = data
        self.mask = mask
        if kind == T_ATOMIC:
            self.block = addr >> 8
            self.lines = 1 << ((addr >> 6) & 3)
        else:
            self.block = block
            self.lines = lanes_of(first, count) & 0xF

    def __repr__(self):
        return "#%d %r" % (self.serial, self.message())

    def message(self):
        message = Message(self.kind, self.tag)
        message.ordered = self.ordered
        message.block = self.block
        message.first = self.first
        message.count = self.count
        message.addr = self.addr
        message.amo_op = self.amo_op
        message.amo_size = self.amo_size
        return message

    @property
    def header(self):
        return self.message().encode_header()

    @property
    def write(self):
        return self.kind != T_READ

    @property
    def match(self):
        return self.block & MATCH_MASK

    @property
    def op(self):
        return {T_READ: OP_READ, T_WRITE: OP_WRITE, T_WRITE_MASKED: OP_WRITE, T_ATOMIC: OP_ATOMIC}[self.kind]

    def memory_mask(self):
        """Bytes the memory request touches, per the memory port table."""
        if self.kind == T_ATOMIC:
            size = 4 << self.amo_size
            return ((1 << size) - 1) << (self.addr & 0xFF)
        mask = byte_mask_of_lines(self.lines)
        if self.kind == T_WRITE_MASKED:
            mask &= self.mask
        return mask

    def response(self, status, old=0):
        """The header and lanes of its response message."""
        kind = {T_READ: T_READ_DATA, T_WRITE: T_WRITE_DONE, T_WRITE_MASKED: T_WRITE_DONE,
                T_ATOMIC: T_ATOMIC_DONE}[self.kind]
        message = Message(kind, self.tag)
        message.status = status
        lanes = 0
        if kind == T_READ_DATA:
            message.first = self.first
            message.count = self.count
            if status == OK:
                lanes = self.lines
        elif kind == T_ATOMIC_DONE and status == OK:
            message.old = old & OLD_MASK
        return message.encode_header(), lanes


def conflicts(first, second):
    return first.match == second.match and (first.lines & second.lines) != 0 and (first.write or second.write)


class Entry:
    __slots__ = ("request", "orphan")

    def __init__(self, request, orphan):
        self.request = request
        self.orphan = orphan


class Stage:
    __slots__ = ("request", "blockers", "inside", "orphan")

    def __init__(self, request, blockers, inside):
        self.request = request
        self.blockers = blockers
        self.inside = inside
        self.orphan = False


class Inputs:
    """What the environment drives in one cycle. rsp is (tag, error, data) or None."""

    __slots__ = ("head", "mem_ready", "rsp", "msg_ready", "mem_idle", "flush", "enable", "base", "limit")

    def __init__(self, head=None, mem_ready=1, rsp=None, msg_ready=1, mem_idle=1, flush=0, enable=1, base=0,
                 limit=(1 << 49) - 1):
        self.head = head
        self.mem_ready = mem_ready
        self.rsp = rsp
        self.msg_ready = msg_ready
        self.mem_idle = mem_idle
        self.flush = flush
        self.enable = enable
        self.base = base
        self.limit = limit


class Outputs:
    __slots__ = ("req_ready", "mem_valid", "mem_tag", "mem_request", "issue", "rsp_ready", "rsp_live", "rsp_drop",
                 "msg_valid", "msg_header", "msg_lanes", "msg_from_memory", "msg_request", "msg_status",
                 "ev_address_error", "ev_memory_error", "ev_completion", "busy", "mem_ready", "load", "both_waiting")


class CplModel:
    """The completer's issue stage, entry table and response path, one
    clock cycle per step.

    The head is checked a cycle ahead: when it enters the stage it takes
    its aperture result and the set of entries at memory that it conflicts
    with, including the request issuing in that cycle and leaving out an
    entry whose response is taken in that cycle. The entry handed out is
    chosen when the one before it is taken, or while none is free, and then
    stays: the lowest entry free before that cycle's response, or the entry
    freed in that cycle when no other is free.
    """

    def __init__(self, depth):
        self.depth = depth
        self.reset()

    def reset(self):
        self.entries = [None] * self.depth
        self.stage = None
        self.ordered_entry = None
        self.mem_seen = False
        self.error_turn = False
        self.pointer = 0

    def free_entry(self):
        return self.pointer

    def lowest_free(self, freed=None):
        for index, entry in enumerate(self.entries):
            if entry is None and index != freed:
                return index
        return freed

    def at_memory(self):
        return sum(entry is not None for entry in self.entries)

    def outputs(self, inputs):
        out = Outputs()
        stage = self.stage
        free = self.free_entry()
        fence = self.ordered_entry is None and not (stage is not None and stage.request.ordered and self.at_memory())
        out.mem_valid = bool(stage is not None and stage.inside and not stage.blockers and fence and free is not None
                             and self.mem_seen)
        out.mem_tag = free if out.mem_valid else None
        out.mem_request = stage.request if out.mem_valid else None
        out.issue = out.mem_valid and bool(inputs.mem_ready)

        # memory response
        out.rsp_live = False
        out.rsp_drop = False
        memory_message = False
        if inputs.rsp is not None:
            tag = inputs.rsp[0]
            entry = self.entries[tag] if tag < self.depth else None
            out.rsp_live = entry is not None
            out.rsp_drop = entry is None or entry.orphan or not self.mem_seen or bool(inputs.flush)
            memory_message = not out.rsp_drop
        error_message = stage is not None and not stage.inside and not inputs.flush
        if memory_message and error_message:
            pick_error = self.error_turn
        else:
            pick_error = error_message
        out.msg_valid = memory_message or error_message
        out.msg_from_memory = out.msg_valid and not pick_error
        out.msg_header = None
        out.msg_lanes = 0
        out.msg_request = None
        out.msg_status = None
        if out.msg_from_memory:
            request = self.entries[inputs.rsp[0]].request
            out.msg_status = MEMORY_ERROR if inputs.rsp[1] else OK
            out.msg_header, out.msg_lanes = request.response(out.msg_status, inputs.rsp[2])
            out.msg_request = request
        elif out.msg_valid:
            out.msg_status = ADDRESS_ERROR
            out.msg_header, out.msg_lanes = stage.request.response(ADDRESS_ERROR)
            out.msg_request = stage.request
        taken = out.msg_valid and bool(inputs.msg_ready)
        out.rsp_ready = inputs.rsp is not None and (out.rsp_drop or (out.msg_from_memory and taken))
        error_taken = error_message and pick_error and taken
        out.req_ready = stage is None or out.issue
        out.load = inputs.head is not None and out.req_ready
        out.ev_completion = taken
        out.ev_address_error = error_taken
        out.ev_memory_error = out.msg_from_memory and taken and bool(inputs.rsp[1])
        out.busy = self.at_memory() > 0
        out.mem_ready = self.mem_seen
        out.both_waiting = memory_message and error_message
        self._pick_error = pick_error
        self._error_taken = error_taken
        return out

    def step(self, inputs, out):
        stage = self.stage
        retired = None
        if out.rsp_ready and out.rsp_live:
            retired = inputs.rsp[0]
            self.entries[retired] = None
            if self.ordered_entry == retired:
                self.ordered_entry = None
            if stage is not None:
                stage.blockers.discard(retired)

        # the head's conflicts, taken before the issue below
        if out.load:
            head = inputs.head
            blockers = {index for index, entry in enumerate(self.entries)
                        if entry is not None and conflicts(entry.request, head)}
            if out.issue and conflicts(stage.request, head):
                blockers.add(out.mem_tag)
            inside = bool(inputs.enable) and inputs.base <= head.block <= inputs.limit

        if out.issue:
            self.entries[out.mem_tag] = Entry(stage.request, stage.orphan or bool(inputs.flush))
            if stage.request.ordered:
                self.ordered_entry = out.mem_tag
        if inputs.flush:
            for entry in self.entries:
                if entry is not None:
                    entry.orphan = True

        if out.load:
            self.stage = Stage(inputs.head, blockers, inside)
        elif out.issue or self._error_taken:
            self.stage = None
        elif inputs.flush and stage is not None:
            if out.mem_valid:
                stage.orphan = True
            else:
                self.stage = None

        # after a message of one kind the other kind goes first
        if out.ev_completion:
            self.error_turn = not self._pick_error
        self.mem_seen = self.mem_seen or bool(inputs.mem_idle)

        # the entry handed out moves only when taken, or when none was free
        if out.issue or self.pointer is None:
            self.pointer = self.lowest_free(retired)

