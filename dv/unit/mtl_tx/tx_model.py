"""Cycle model of the transmit packer, written from the packer rules of the specification."""

SLOT_W = 104
NUM_SLOTS = 4
LANE_W = 512
LANES = 4
MASK_W = 256
LANE_MASK = (1 << LANE_W) - 1
SLOT_MASK = (1 << SLOT_W) - 1


class Message:
    """One message offered by a producer. lanes is a 4-bit set of lines."""

    __slots__ = ("vc", "header", "lanes", "masked", "mask", "data", "serial")

    def __init__(self, vc, header, lanes=0, masked=False, mask=0, data=0, serial=0):
        self.vc = vc
        self.header = header
        self.lanes = lanes
        self.masked = masked
        self.mask = mask
        self.data = data
        self.serial = serial

    @property
    def needs_field(self):
        return self.lanes != 0 or self.masked

    def lane(self, index):
        return (self.data >> (index * LANE_W)) & LANE_MASK


class Inputs:
    """What the packer sees in one cycle."""

    __slots__ = ("req", "cpl", "ready", "credit", "credit_two", "flush", "pack_wait")

    def __init__(self, req, cpl, ready, credit, credit_two, flush, pack_wait):
        self.req = req
        self.cpl = cpl
        self.ready = ready
        self.credit = credit
        self.credit_two = credit_two
        self.flush = flush
        self.pack_wait = pack_wait


class Outputs:
    __slots__ = ("eligible", "vc", "valid", "ready", "messages", "field_lanes", "lanes", "kind")

    def __init__(self):
        self.eligible = False
        self.vc = None
        self.valid = False
        self.ready = [False, False]
        self.messages = []
        self.field_lanes = {}
        self.lanes = 0
        self.kind = None


class TxModel:
    """Open flits as lists of messages, the owner of the data field, the
    cycle in which each open flit got its first message and the cycle in
    which it first yielded. outputs() answers for the cycle before the edge
    and step() applies it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.cycle = 0
        self.clear()
        # VC that took the free data field last; VC 1 after reset, so VC 0
        # wins the first tie
        self.last_claim = 1

    def clear(self):
        self.flits = [[], []]
        self.owner = None
        self.used = 0
        self.field = {}
        self.opened = [None, None]
        self.yielded = [None, None]

    # send policy
    def flit_state(self, vc, credit):
        eligible = bool(self.flits[vc]) and bool(credit[vc])
        go_now = eligible and (self.owner == vc or len(self.flits[vc]) == NUM_SLOTS)
        return eligible, go_now, eligible and not go_now

    def expired(self, vc, pack_wait):
        waited = 0 if self.yielded[vc] is None else self.cycle - self.yielded[vc]
        return waited >= pack_wait

    def older(self):
        """VC whose open flit got its first message first, VC 1 on a tie."""
        return 0 if self.opened[0] < self.opened[1] else 1

    def choose(self, inputs):
        states = [self.flit_state(vc, inputs.credit) for vc in range(2)]
        go_now = [state[1] for state in states]
        part = [state[2] for state in states]
        expired = [self.expired(vc, inputs.pack_wait) for vc in range(2)]
        if go_now[0] and go_now[1]:
            return self.older(), "older go-now"
        for vc in range(2):
            other = 1 - vc
            if go_now[vc] and not part[other]:
                return vc, "go-now"
            if go_now[vc] and part[other]:
                if expired[other]:
                    return other, "expired"
                return vc, "yield"
        if part[0] and part[1]:
            return self.older(), "older part"
        for vc in range(2):
            if part[vc]:
                return vc, "alone"
        return None, None

    # joins
    def can_join(self, message, gone, inputs):
        vc = message.vc
        count = 0 if gone[vc] else len(self.flits[vc])
        if message.masked:
            if count != 0:
                return False, False
        elif count >= NUM_SLOTS:
            return False, False
        if not message.needs_field:
            return True, False
        holder = self.owner if self.owner is not None and not gone[self.owner] else None
        if holder == vc and not message.masked and not (message.lanes & self.used):
            return True, False
        credit = inputs.credit_two[vc] if gone[vc] else inputs.credit[vc]
        if holder is None and credit:
            return True, True
        return False, False

    def outputs(self, inputs):
        out = Outputs()
        vc, kind = self.choose(inputs)
        out.eligible = vc is not None
        out.vc = vc
        out.kind = kind
        out.valid = out.eligible and bool(inputs.ready) and not inputs.flush
        if out.eligible:
            out.messages = list(self.flits[vc])
            if self.owner == vc:
                out.lanes = self.used
                out.field_lanes = dict(self.field)
        if inputs.flush:
            return out
        gone = [out.valid and vc == index for index in range(2)]
        offers = [inputs.req, inputs.cpl]
        joins = [self.can_join(message, gone, inputs) if message is not None else (False, False) for message in offers]
        for index in range(2):
            ok, claim = joins[index]
            other_ok, other_claim = joins[1 - index]
            if ok and claim and other_ok and other_claim and self.last_claim == index:
                ok = False
            out.ready[index] = ok
        return out

    def step(self, inputs, out):
        """Applies the edge. Returns the messages sent, or None."""
        sent = None
        if inputs.flush:
            self.clear()
            self.cycle += 1
            return None
        # yield time starts in the first cycle a flit is passed over
        for vc in range(2):
            other = 1 - vc
            if out.kind == "yield" and out.vc == other and self.yielded[vc] is None and self.flits[vc]:
                self.yielded[vc] = self.cycle
        if out.valid:
            vc = out.vc
            sent = self.flits[vc]
            self.flits[vc] = []
            self.opened[vc] = None
            self.yielded[vc] = None
            if self.owner == vc:
                self.owner = None
                self.used = 0
                self.field = {}
        for message in (inputs.req, inputs.cpl):
            if message is None or not out.ready[message.vc]:
                continue
            vc = message.vc
            if not self.flits[vc]:
                self.opened[vc] = self.cycle
            self.flits[vc].append(message)
            if message.masked:
                # the mask fills slots 1 to 3, so the flit is full
                self.flits[vc].extend([None] * (NUM_SLOTS - 1))
            if message.needs_field:
                if self.owner is None:
                    self.last_claim = vc
                self.owner = vc
                self.used |= message.lanes
                for lane in range(LANES):
                    if message.lanes >> lane & 1:
                        self.field[lane] = message.lane(lane)
        self.cycle += 1
        return sent

    def expected_slots(self, messages):
        """The 416 header bits of a flit holding these messages."""
        word = 0
        if messages and messages[0].masked:
            return messages[0].header | (messages[0].mask << SLOT_W)
        for index, message in enumerate(messages):
            word |= message.header << (index * SLOT_W)
        return word
