"""Transaction-level reference model of an Olivares-MTL pair: ordering contract, responses, counters."""

from collections import deque

from mtl_flit import (
    ADDRESS_ERROR,
    BAD_REQUEST,
    LANE_W,
    LINK_DOWN,
    LINK_RESET,
    MEMORY_ERROR,
    OK,
    OP_ATOMIC,
    OP_READ,
    OP_WRITE,
    REQUEST_TYPES,
    RESPONSE_OF,
    RESPONSE_TYPES,
    SLOT_MASK,
    SLOT_W,
    STATUS_NAME,
    T_ATOMIC,
    T_ATOMIC_DONE,
    T_READ,
    T_READ_DATA,
    T_WRITE,
    T_WRITE_MASKED,
    TIMEOUT,
    VC_REQ,
    VC_RSP,
    CheckError,
    bits_of_bytes,
    byte_mask_of_lines,
    decode_header,
    decode_sent,
    lane_bits,
    lanes_of,
)

# registers
REG_ID = 0x000
REG_CAP = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x010
REG_IRQ_STATUS = 0x014
REG_IRQ_ENABLE = 0x018
REG_APERTURE_BASE_LO = 0x020
REG_APERTURE_BASE_HI = 0x024
REG_APERTURE_LIMIT_LO = 0x028
REG_APERTURE_LIMIT_HI = 0x02C
REG_TIMEOUT = 0x030
REG_PACK_WAIT = 0x034
ID_VALUE = 0x4D540001

COUNTERS = ("BAD_REQUEST", "LINK_DOWN", "TIMEOUT", "LATE_RESPONSE", "BAD_RESPONSE", "ADDRESS_ERROR",
            "MEMORY_ERROR", "MALFORMED", "FLUSH", "REQUEST", "RESPONSE", "COMPLETION")
REG_COUNTER = {name: 0x080 + 4 * index for index, name in enumerate(COUNTERS)}
COUNTER_MAX = 0xFFFF

# reset values of the read-write registers, and the bits that hold
RW_REGISTERS = {
    REG_CTRL: (0, 0x3),
    REG_IRQ_ENABLE: (0, 0xF),
    REG_APERTURE_BASE_LO: (0, 0xFFFFFFFF),
    REG_APERTURE_BASE_HI: (0, 0x1FFFF),
    REG_APERTURE_LIMIT_LO: (0, 0xFFFFFFFF),
    REG_APERTURE_LIMIT_HI: (0, 0x1FFFF),
    REG_TIMEOUT: (1024 | 7 << 16, 0x7FFFF),
    REG_PACK_WAIT: (4, 0xF),
}

# registers that decide ADDRESS_ERROR
APERTURE_REGISTERS = (REG_CTRL, REG_APERTURE_BASE_LO, REG_APERTURE_BASE_HI, REG_APERTURE_LIMIT_LO,
                      REG_APERTURE_LIMIT_HI)

IRQ_TIMEOUT = 0
IRQ_BAD_RESPONSE = 1
IRQ_MALFORMED = 2
IRQ_FLUSH = 3

TYPE_OF_KIND = {"READ": T_READ, "WRITE": T_WRITE, "WRITE_MASKED": T_WRITE_MASKED, "ATOMIC": T_ATOMIC}


def bad_request(request):
    """The local checks of a request presented on s_req."""
    if request.op == 3:
        return True
    if request.op in (OP_READ, OP_WRITE):
        first = request.addr >> 6 & 3
        if request.addr & 63 or not 1 <= request.lines <= 4 or first + request.lines > 4:
            return True
        if request.op == OP_WRITE and request.mask & ~byte_mask_of_lines(lanes_of(first, request.lines)):
            return True
        return False
    return request.amo_op > 9 or bool(request.addr & ((4 << request.amo_size) - 1))


def atomic_mask(request):
    size = 4 << request.amo_size
    return ((1 << size) - 1) << (request.addr & 0xFF)


def operands(data, lane, size):
    value = data >> (LANE_W * lane)
    top = (1 << (8 * size)) - 1
    return value & top, value >> 64 & top


class Config:
    """Register values of one port as the design uses them: a write counts from the next cycle."""

    def __init__(self):
        self.values = {address: reset for address, (reset, _) in RW_REGISTERS.items()}
        self.pending = []
        self.changed = 0

    def write(self, address, value, cycle):
        if address in RW_REGISTERS:
            self.pending.append((cycle + 1, address, value & RW_REGISTERS[address][1]))

    def update(self, cycle):
        if self.pending:
            due = [entry for entry in self.pending if entry[0] <= cycle]
            self.pending = [entry for entry in self.pending if entry[0] > cycle]
            for _, address, value in due:
                if address in APERTURE_REGISTERS and self.values[address] != value:
                    self.changed = cycle
                self.values[address] = value

    @property
    def req_enable(self):
        return self.values[REG_CTRL] & 1

    @property
    def cpl_enable(self):
        return self.values[REG_CTRL] >> 1 & 1

    @property
    def base(self):
        return self.values[REG_APERTURE_BASE_HI] << 32 | self.values[REG_APERTURE_BASE_LO]

    @property
    def limit(self):
        return self.values[REG_APERTURE_LIMIT_HI] << 32 | self.values[REG_APERTURE_LIMIT_LO]

    @property
    def tick(self):
        return (self.values[REG_TIMEOUT] & 0xFFFF) or 1

    @property
    def ticks(self):
        return (self.values[REG_TIMEOUT] >> 16 & 7) or 1

    def admits(self, block):
        return bool(self.cpl_enable) and self.base <= block <= self.limit


class PortModel:
    """What the model knows of one port, as requester and as completer."""

    def __init__(self, name):
        self.name = name
        self.peer = None
        self.config = Config()
        self.pending = {}
        self.unsent = deque()
        self.tags = {}
        self.stale_tags = {}
        self.to_memory = deque()
        self.awaiting = {}
        self.counts = dict.fromkeys(COUNTERS, 0)
        self.irq_events = 0
        self.exact = set(COUNTERS)
        self.flush_cycles = []
        self.resets = 0
        self.reset_cycle = None
        self.idle_seen = False
        self.done = []
        self.sent_total = 0
        self.statuses = dict.fromkeys(STATUS_NAME, 0)
        self.orphans_retired = 0
        self.free_since = {}
        self.free_default = -1 << 30
        self.untracked = []

    def count(self, name, irq=None):
        self.counts[name] = min(self.counts[name] + 1, COUNTER_MAX)
        if irq is not None:
            self.irq_events |= 1 << irq


class Model:
    """Checks one pair from what the bench saw at both ports' boundaries.

    Every request presented is followed from s_req through its message on
    the link, the peer's memory and its response message to m_rsp. The
    ordering contract is judged at each memory when a request is taken,
    against the requests of the same port still at that memory.
    """

    def __init__(self, bench, num_tags, id_w, cpl_depth):
        self.bench = bench
        self.num_tags = num_tags
        self.id_w = id_w
        self.cpl_depth = cpl_depth
        self.a = PortModel("A")
        self.b = PortModel("B")
        self.a.peer = self.b
        self.b.peer = self.a
        self.ports = {"A": self.a, "B": self.b}
        self.injected = {}
        self.carried = {}
        self.errors = []
        self.rsp_slack = 4 * num_tags + 400
        self.orders_checked = 0
        self.edge_timeouts = 0
        self.lost_requests = 0

    def port(self, name):
        return self.ports[name]

    def fail(self, text):
        self.errors.append(text)

    def note(self, text):
        if self.bench.trace:
            self.bench.log.info("model: %s", text)

    @property
    def epoch(self):
        return self.bench.link.epoch

    # local requests

    def accept(self, name, request, cycle, tl_up):
        port = self.port(name)
        config = port.config
        port.pending[request.id] = request
        waited = cycle - request.presented
        request.may_time_out = waited >= (config.ticks - 1) * config.tick
        if bad_request(request):
            request.local = BAD_REQUEST
            port.count("BAD_REQUEST")
        elif not tl_up or not config.req_enable:
            request.local = LINK_DOWN
            port.count("LINK_DOWN")
        else:
            port.unsent.append(request)

    # flits sent by a port

    def tx_payload(self, name, vc, payload, cycle):
        port = self.port(name)
        try:
            messages = decode_sent(payload, vc)
        except CheckError as error:
            self.fail("port %s: flit on VC %d breaks the format: %s" % (name, vc, error))
            return []
        carried = []
        for message in messages:
            if message.type in REQUEST_TYPES:
                request = self._request_message(port, message, cycle)
                if request is not None:
                    carried.append(request)
            else:
                self._completion_message(port, message, cycle)
        if carried:
            self.carried.setdefault((name, payload), []).extend(carried)
        return messages

    def _request_message(self, port, message, cycle):
        port.count("REQUEST")
        while port.unsent:
            request = port.unsent[0]
            if self._same_request(request, message) and self._message_fields(request, message) is None:
                break
            if request.may_time_out and request.status in (None, TIMEOUT):
                # answered with TIMEOUT at s_req, which its response will show
                port.unsent.popleft()
                request.local = TIMEOUT
                continue
            self.fail("port %s: sent %r where %r was next in order" % (port.name, message, request))
            port.unsent.popleft()
            return
        else:
            self.fail("port %s: sent %r with no request accepted for it" % (port.name, message))
            return
        port.unsent.popleft()
        if request.status is not None and request.status != TIMEOUT:
            self.fail("port %s: %r sent after its response %s" % (port.name, request, STATUS_NAME[request.status]))
        problem = self._message_fields(request, message)
        if problem:
            self.fail("port %s: message %r for %r: %s" % (port.name, message, request, problem))
        if message.tag >= self.num_tags:
            self.fail("port %s: %r with tag %d, above NUM_TAGS" % (port.name, message, message.tag))
        holder = port.tags.get(message.tag)
        if holder is not None:
            self.fail("port %s: tag %d of %r taken again by %r" % (port.name, message.tag, holder, request))
        lower = self._lower_free_tag(port, message.tag, request.accepted)
        if lower is not None:
            self.fail("port %s: %r took tag %d while tag %d was free" % (port.name, request, message.tag, lower))
        port.tags[message.tag] = request
        port.free_since[message.tag] = None
        request.tag = message.tag
        request.message = message
        request.sent = cycle
        request.epoch = self.epoch
        port.sent_total += 1
        request.address_error = not port.peer.config.admits(request.block)
        port.to_memory.append(request)
        return request

    def _free_tag(self, port, tag, since):
        """The tag is FREE at the latest from cycle since, as far as the ports show.

        A late response frees its tag when it leaves the receive register,
        which may wait behind the flit's earlier messages for as long as
        m_rsp stalls, so its since is None and the tag is not judged until
        it is taken again.
        """
        port.tags.pop(tag, None)
        port.free_since[tag] = since

    def _lower_free_tag(self, port, tag, accepted):
        """A tag below tag that was FREE for two cycles before the request was accepted, if any.

        Requests that a flush took from the packer hold tags that no flit
        showed until their LINK_RESET is shown, so no tag is judged free for
        a request accepted while one of those was still held.
        """
        port.untracked = [request for request in port.untracked
                          if request.appeared is None or request.appeared > accepted - 3]
        if port.untracked:
            return None
        for lower in range(tag):
            since = port.free_since.get(lower, port.free_default)
            if since is not None and since <= accepted - 2 and lower not in port.tags:
                return lower
        return None

    def _same_request(self, request, message):
        kind = TYPE_OF_KIND.get(request.kind)
        if message.type != kind or message.ordered != request.ordered:
            return False
        if kind == T_ATOMIC:
            return message.addr == request.addr
        return message.block == request.block and message.first == request.first and message.count == request.lines

    def _message_fields(self, request, message):
        if message.type == T_ATOMIC:
            if (message.amo_op, message.amo_size) != (request.amo_op, request.amo_size):
                return "operation %d/%d, request %d/%d" % (message.amo_op, message.amo_size, request.amo_op,
                                                          request.amo_size)
            size = 4 << request.amo_size
            if operands(message.data, request.first, size) != operands(request.data, request.first, size):
                return "operands differ"
        elif message.type == T_WRITE:
            if message.data != lane_bits(request.data, request.lanes):
                return "data differs"
        elif message.type == T_WRITE_MASKED:
            if message.mask != request.mask:
                return "mask 0x%x, request 0x%x" % (message.mask, request.mask)
            bits = bits_of_bytes(request.mask)
            if message.data & bits != request.data & bits:
                return "data differs under the mask"
        return None

    def _completion_message(self, port, message, cycle):
        """A response message sent by port's completer for a request of its peer."""
        port.count("COMPLETION")
        requester = port.peer
        request = requester.tags.get(message.tag)
        stale = False
        if request is None:
            request = requester.stale_tags.get(message.tag)
            stale = True
        elif request.completion is not None:
            if hasattr(request.completion[0], "header"):
                self.fail("port %s: second response %r for %r" % (port.name, message, request))
                return
            # its requester was flushed meanwhile, so the link drops this one
            stale = True
        if request is None:
            self.fail("port %s: %r for tag %d, which no request holds" % (port.name, message, message.tag))
            return
        if message.type != RESPONSE_OF[TYPE_OF_KIND[request.kind]]:
            self.fail("port %s: %r answers %r" % (port.name, message, request))
            return
        if message.status == ADDRESS_ERROR:
            port.count("ADDRESS_ERROR")
        since = [flushed for flushed in port.flush_cycles if request.sent < flushed <= cycle]
        if since or port.reset_cycle is not None and request.sent < port.reset_cycle:
            self.fail("port %s: %r sent for %r, which was sent before this port's flush or reset"
                      % (port.name, message, request))
            return
        if stale:
            return
        request.completion = (message, cycle)
        if message.status == ADDRESS_ERROR:
            if request.access is not None:
                self.fail("port %s: ADDRESS_ERROR for %r, which reached memory" % (port.name, request))
            elif not request.address_error and not self._aperture_moved(port, request):
                self.fail("port %s: ADDRESS_ERROR for %r inside the aperture" % (port.name, request))
            if request in requester.to_memory:
                # it is answered in its place in the order
                while requester.to_memory:
                    ahead = requester.to_memory.popleft()
                    if ahead is request:
                        break
                    if not ahead.lost and not ahead.skipped:
                        self.fail("port %s: ADDRESS_ERROR for %r before %r went to memory"
                                  % (port.name, request, ahead))
            return
        access = request.access
        if access is None or access.retired is None:
            self.fail("port %s: %r for %r before the memory answered it" % (port.name, message, request))
            return
        if access.orphan:
            self.fail("port %s: %r for %r, whose entry was orphaned" % (port.name, message, request))
        expected = MEMORY_ERROR if access.error else OK
        if message.status != expected:
            self.fail("port %s: %r for %r, memory answered %s" % (port.name, message, request,
                                                                STATUS_NAME[expected]))
        elif message.status == OK and message.type == T_READ_DATA:
            if (message.first, message.count) != (request.first, request.lines):
                self.fail("port %s: %r carries lines %d+%d for %r" % (port.name, message, message.first,
                                                                     message.count, request))
            elif message.data != lane_bits(access.response, request.lanes):
                self.fail("port %s: %r data differs from the memory's for %r" % (port.name, message, request))
        elif message.status != OK and message.type == T_ATOMIC_DONE and message.old:
            self.fail("port %s: %r carries old value 0x%x with an error status" % (port.name, message, message.old))
        elif message.status == OK and message.type == T_ATOMIC_DONE:
            if message.old != access.old:
                self.fail("port %s: %r old value 0x%x, memory returned 0x%x for %r"
                          % (port.name, message, message.old, access.old, request))
        if cycle <= access.retired:
            self.fail("port %s: %r sent in the cycle its memory response was taken" % (port.name, message))

    # flits delivered to a port

    def rx_payload(self, name, vc, payload, cycle):
        port = self.port(name)
        if payload in self.injected:
            for _ in range(self.injected.pop(payload)):
                port.count("MALFORMED", IRQ_MALFORMED)
            return
        if vc != VC_RSP:
            for request in self.carried.pop((port.peer.name, payload), ()):
                request.delivered = cycle
            return
        for slot in range(4):
            header = payload >> (SLOT_W * slot) & SLOT_MASK
            if not header:
                break
            message = decode_header(header)
            if message.type not in RESPONSE_TYPES:
                break
            request = port.tags.get(message.tag)
            sent = request.completion if request is not None else None
            if sent is None or not hasattr(sent[0], "header") or sent[0].header != header:
                self.fail("port %s: received %r that no completion of its peer sent" % (name, message))
                continue
            request.arrived = (sent[0], cycle)
            if request.timed_out and not request.late:
                request.late = True
                port.count("LATE_RESPONSE")
                self.note("late response for %r arrives at %d" % (request, cycle))
                self._free_tag(port, message.tag, None)

    # the peer's memory

    def mem_issue(self, name, access, cycle, memory):
        """access was taken by the memory of port name, from its completer."""
        completer = self.port(name)
        requester = completer.peer
        if not completer.idle_seen:
            self.fail("memory %s: %r issued before mem_idle was seen high after reset" % (name, access))
        request = None
        while requester.to_memory:
            candidate = requester.to_memory[0]
            if self._may_skip(candidate):
                requester.to_memory.popleft()
                self.lost_requests += 1
                continue
            if self._access_matches(candidate, access):
                request = requester.to_memory.popleft()
                break
            if candidate.address_error or self._aperture_moved(completer, candidate) and not completer.config.admits(
                    candidate.block):
                candidate.skipped = True
                requester.to_memory.popleft()
                continue
            self.fail("memory %s: took %r where %r was next in order" % (name, access, candidate))
            return
        if request is None:
            self.fail("memory %s: took %r with no request of port %s left for it" % (name, access, requester.name))
            return
        if request.address_error and not self._aperture_moved(completer, request):
            self.fail("memory %s: %r took effect outside the aperture" % (name, request))
        request.access = access
        access.request = request

        # ordering against what is still at this memory
        for other in memory.outstanding.values():
            if other is access or other.request is None:
                continue
            earlier = other.request
            conflict = earlier.block == request.block and earlier.lanes & request.lanes and not (
                earlier.op == OP_READ and request.op == OP_READ)
            if conflict or earlier.ordered or request.ordered:
                why = "overlapping lines" if conflict else "an ordered request"
                self.fail("memory %s: %r reached memory in cycle %d while %r, accepted earlier, was still there "
                          "(%s, taken %d)" % (name, request, cycle, earlier, why, other.taken))
            self.orders_checked += 1

    def _aperture_moved(self, completer, request):
        """The completer's enable or aperture changed since the request was sent, so either answer is right."""
        return completer.config.changed >= request.sent

    def _access_matches(self, request, access):
        if access.block != request.block or access.lines != request.lanes:
            return False
        if request.op == OP_ATOMIC:
            size = 4 << request.amo_size
            return (access.op == OP_ATOMIC and access.mask == atomic_mask(request)
                    and (access.amo_op, access.amo_size) == (request.amo_op, request.amo_size)
                    and operands(access.data, request.first, size) == operands(request.data, request.first, size))
        if request.op == OP_READ:
            return access.op == OP_READ and access.mask == byte_mask_of_lines(request.lanes)
        bits = bits_of_bytes(request.mask)
        return access.op == OP_WRITE and access.mask == request.mask and access.data & bits == request.data & bits

    def lost_payload(self, sender, vc, payload):
        """The replay-layer model discarded a payload that sender had handed over."""
        if payload in self.injected:
            del self.injected[payload]
            return
        if vc == VC_REQ:
            for request in self.carried.pop((sender, payload), ()):
                request.lost = True

    def _may_skip(self, request):
        """A request known lost: the link dropped it, or its completer was flushed or reset after it arrived."""
        return request.lost

    def mem_retire(self, name, access, cycle):
        completer = self.port(name)
        if access.orphan:
            completer.orphans_retired += 1
        if access.error and not access.orphan:
            completer.count("MEMORY_ERROR")
        if access.error and access.orphan:
            completer.exact.discard("MEMORY_ERROR")

    # responses

    def rsp_appear(self, name, ident, status, data, cycle):
        """A response loaded into the response register is on m_rsp from this cycle."""
        port = self.port(name)
        request = port.pending.get(ident)
        if request is None:
            self.fail("port %s: response %s for ID %d, which no request holds" % (name, STATUS_NAME[status], ident))
            return None
        if request.status is not None:
            self.fail("port %s: second response %s for %r" % (name, STATUS_NAME[status], request))
            return request
        request.status = status
        request.appeared = cycle
        port.statuses[STATUS_NAME[status]] += 1
        config = port.config
        problem = None
        if request.local is not None and request.local != TIMEOUT:
            # a bad request stays BAD_REQUEST, and one refused for the link LINK_DOWN, however long it waited
            if status != request.local:
                problem = "expected %s" % STATUS_NAME[request.local]
        elif request.tag is None:
            # Not sent yet: a timeout at s_req, a completion timeout of a message still in the
            # packer (sent later with its tag quarantined), or a flush took it from the packer.
            age = cycle - request.accepted
            if status == TIMEOUT and (request.may_time_out or age > (config.ticks - 1) * config.tick):
                request.timed_out = True
                port.count("TIMEOUT", IRQ_TIMEOUT)
            elif status == LINK_RESET and request.reset_due is not None:
                pass
            elif request in port.unsent and status in (OK, ADDRESS_ERROR, MEMORY_ERROR):
                problem = "its message was never sent"
            else:
                problem = "request neither sent nor due a local answer"
        else:
            arrived = request.arrived
            # A response loaded in the cycle of the flush is shown in the next one, and the flush
            # frees its tag even when it is a TIMEOUT.
            edge = request.reset_due is not None and cycle == request.reset_due + 1 and status != LINK_RESET
            if request.reset_due is not None and not edge:
                if status != LINK_RESET:
                    problem = "a flush at cycle %d left it outstanding, expected LINK_RESET" % request.reset_due
            elif status == TIMEOUT:
                age = cycle - request.accepted
                if age <= (config.ticks - 1) * config.tick:
                    problem = "TIMEOUT after %d cycles, before %d ticks of %d" % (age, config.ticks - 1, config.tick)
                request.timed_out = True
                port.count("TIMEOUT", IRQ_TIMEOUT)
                if edge:
                    self.note("TIMEOUT for %r loaded in the cycle of the flush" % request)
                    self.edge_timeouts += 1
                    self._free_tag(port, request.tag, cycle + 1)
                elif arrived is not None:
                    # its response message lost the race and is dropped as late
                    request.late = True
                    port.count("LATE_RESPONSE")
                    self.note("response for %r arrived at %d, before its TIMEOUT" % (request, arrived[1]))
                    self._free_tag(port, request.tag, None)
            elif status == LINK_RESET:
                problem = "LINK_RESET with no flush since it was accepted"
            elif arrived is None:
                problem = "no response message arrived for it"
            elif status != arrived[0].status:
                problem = "its response message carried %s" % STATUS_NAME[arrived[0].status]
            else:
                port.count("RESPONSE")
                problem = self._response_data(request, status, data)
            if not request.timed_out and port.tags.get(request.tag) is request:
                self._free_tag(port, request.tag, cycle)
        if problem:
            self.fail("port %s: %s for %r at cycle %d: %s" % (name, STATUS_NAME[status], request, cycle, problem))
        return request

    def _response_data(self, request, status, data):
        if status != OK:
            return None
        message = request.arrived[0]
        if request.op == OP_READ:
            if lane_bits(data, request.lanes) != message.data:
                return "read data differs from what the peer sent"
            access = request.access
            if access is not None and lane_bits(data, request.lanes) != lane_bits(access.response, request.lanes):
                return "read data differs from the memory's"
        elif request.op == OP_ATOMIC:
            if data != message.old:
                return "m_rsp_data 0x%x..., old value 0x%x" % (data & ((1 << 64) - 1), message.old)
        return None

    def rsp_taken(self, name, ident, cycle):
        port = self.port(name)
        request = port.pending.pop(ident, None)
        if request is None:
            return
        request.done = cycle
        port.done.append(request)
        self.bench.agent_of(name).release_id(ident)

    # flushes and resets

    def flush_pulse(self, name, cycle, presented=None):
        """tl_flushed at port name; presented is the request left on its m_mem_req, if any."""
        port = self.port(name)

        # What the completer received is gone, except the request presented to memory.
        kept = presented is None
        for request in port.peer.to_memory:
            if request.delivered is None or request.lost:
                continue
            if not kept and not request.address_error and self._access_matches(request, presented):
                kept = True
                continue
            request.lost = True
        port.flush_cycles.append(cycle)
        port.count("FLUSH", IRQ_FLUSH)
        for counter in ("ADDRESS_ERROR", "MEMORY_ERROR", "MALFORMED", "LATE_RESPONSE", "COMPLETION", "REQUEST"):
            port.exact.discard(counter)
            port.peer.exact.discard(counter)
        for request in port.pending.values():
            if request.status is None and request.local is None and request.accepted < cycle:
                request.reset_due = cycle
        for request in list(port.unsent):
            request.reset_due = cycle
            port.untracked.append(request)
        port.unsent.clear()
        # Quarantined tags are freed and outstanding ones wait for their LINK_RESET. The peer may
        # still answer any of them before its own flush, which the link then drops.
        port.stale_tags.update(port.tags)
        for tag, request in list(port.tags.items()):
            if request.timed_out:
                self._free_tag(port, tag, cycle)
        for request in port.tags.values():
            if request.status is None:
                request.completion = request.completion or ("flushed", cycle)
        self._orphan(port)

    def _orphan(self, port):
        memory = self.bench.memory_of(port.name)
        for access in memory.outstanding.values():
            access.orphan = True

    def reset(self, name, cycle):
        port = self.port(name)
        port.resets += 1
        port.reset_cycle = cycle
        port.config = Config()
        port.counts = dict.fromkeys(COUNTERS, 0)
        port.irq_events = 0
        port.pending.clear()
        port.unsent.clear()
        port.stale_tags.update(port.tags)
        port.tags.clear()
        port.free_since = {}
        port.free_default = cycle
        port.untracked = []
        port.idle_seen = False
        # every request of the peer not yet at memory is gone with the reset or the flush it causes
        for request in port.peer.to_memory:
            request.lost = True
        port.exact = set(COUNTERS) - {"REQUEST", "COMPLETION", "ADDRESS_ERROR", "MEMORY_ERROR", "MALFORMED",
                                      "LATE_RESPONSE"}
        self._orphan(port)

    # registers

    def register_write(self, name, address, value, cycle):
        port = self.port(name)
        port.config.write(address, value, cycle)
        if address in REG_COUNTER.values():
            port.counts[COUNTERS[(address - 0x080) // 4]] = 0
        if address == REG_IRQ_STATUS:
            port.irq_events &= ~value

    def expected_cap(self):
        return (self.num_tags.bit_length() - 1) | self.id_w << 4 | self.cpl_depth << 9

    # end of test

    def sweep(self, cycle):
        """Requests whose response is overdue: with no answer long after every timeout would have ended it."""
        for port in self.ports.values():
            config = port.config
            bound = config.ticks * config.tick + self.rsp_slack
            for request in port.pending.values():
                if request.status is None and request.accepted is not None and cycle - request.accepted > bound:
                    self.fail("port %s: %r has had no response for %d cycles" % (port.name, request,
                                                                                 cycle - request.accepted))
                    request.status = -1

    def final_check(self):
        for port in self.ports.values():
            for request in port.pending.values():
                self.fail("port %s: %r never answered" % (port.name, request))
            for request in port.unsent:
                if not (request.status == TIMEOUT and request.may_time_out):
                    self.fail("port %s: %r accepted and never sent or answered" % (port.name, request))

