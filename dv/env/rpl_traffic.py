"""Transaction-layer models of one Olivares-RPL port and the payload scoreboard."""

from collections import deque

from olv_link import CheckError  # noqa: F401, the one check failure of every bench
from rpl_flit import PAYLOAD_W

# payload layout: direction tag, VC, index within the VC, then filler
TAG_W = 8
INDEX_LO = 10
INDEX_W = 32
FILL_LO = 48
FILL_W = PAYLOAD_W - FILL_LO


def payload_fields(data):
    return data & 0xFF, (data >> 8) & 3, (data >> INDEX_LO) & ((1 << INDEX_W) - 1)


class Sender:
    """Presents payloads on s_tx and keeps each one until it is taken.

    With credit_aware set a new payload goes only to a VC whose tx_credit is
    high, otherwise to any VC of the allowed list, where it may wait.
    """

    def __init__(self, name, tag, num_vc, rng, scoreboard):
        self.name = name
        self.tag = tag
        self.num_vc = num_vc
        self.rng = rng
        self.scoreboard = scoreboard
        self.rate = 0.0
        self.limit = None
        self.vcs = list(range(num_vc))
        self.credit_aware = True
        self.next_index = [0] * 4
        self.valid = False
        self.vc = 0
        self.data = 0
        self.presented_at = None
        self.taken_total = 0
        self.taken_per_vc = [0] * 4
        self.last_data = None

    def set_rate(self, rate, limit=None, vcs=None, credit_aware=True):
        self.rate = rate
        self.limit = limit
        self.credit_aware = credit_aware
        if vcs is not None:
            self.vcs = list(vcs)

    def make(self, vc):
        index = self.next_index[vc]
        self.next_index[vc] += 1
        filler = self.rng.getrandbits(FILL_W)
        return self.tag | vc << 8 | index << INDEX_LO | filler << FILL_LO

    def drive(self, cycle, credit):
        """Chooses this cycle's payload; credit is tx_credit as seen now."""
        if self.valid:
            return
        if self.limit is not None and self.taken_total >= self.limit:
            return
        if not self.rate or self.rng.random() >= self.rate:
            return
        choices = [vc for vc in self.vcs if not self.credit_aware or credit >> vc & 1]
        if not choices:
            return
        self.vc = self.rng.choice(choices)
        self.data = self.make(self.vc)
        self.valid = True
        self.presented_at = cycle

    def taken(self, cycle):
        self.valid = False
        self.taken_total += 1
        self.taken_per_vc[self.vc] += 1
        self.last_data = self.data
        self.scoreboard.on_sent(self.vc, self.data, cycle)

    def reset(self):
        """The port went into reset: the presented payload was never taken."""
        if self.valid:
            self.next_index[self.vc] -= 1
        self.valid = False


class ReadyPattern:
    """When one VC's consumer raises its ready, from the cycle and the seed only.

    A raised ready is held by the Receiver until a payload of the VC
    transfers, so a pattern only chooses the cycles in which ready may rise.
    In "stretch" mode ready stays low after each transfer, flush or reset
    for 0 to N cycles, N drawn each time from stretch (a number or a tuple),
    then rises.
    """

    def __init__(self, rng, mode="always", probability=0.5, phase=0, period=2, stretch=60):
        self.rng = rng
        self.mode = mode
        self.probability = probability
        self.phase = phase
        self.period = period
        self.stretch = stretch
        self.rise_at = None

    def restart(self, cycle):
        if self.mode == "stretch":
            limits = self.stretch if isinstance(self.stretch, tuple) else (self.stretch,)
            self.rise_at = cycle + self.rng.randint(0, self.rng.choice(limits))

    def ready(self, cycle):
        if self.mode == "always":
            return 1
        if self.mode == "stalled":
            return 0
        if self.mode == "alternating":
            return int((cycle + self.phase) % self.period == 0)
        if self.mode == "stretch":
            if self.rise_at is None:
                self.restart(cycle)
            return int(cycle >= self.rise_at)
        return int(self.rng.random() < self.probability)


class Receiver:
    """Drives m_rx_ready per VC; never looks at m_rx_valid, m_rx_vc or m_rx_data.

    Once a VC's ready is high it stays high until a payload of that VC
    transfers, the layer reports a flush or the port is reset (the consumer
    rule). A VC set to "stalled" while its ready is high therefore takes one
    more payload first.
    """

    def __init__(self, name, num_vc, rng):
        self.name = name
        self.num_vc = num_vc
        self.rng = rng
        self.patterns = [ReadyPattern(rng) for _ in range(num_vc)]
        self.delivered_per_vc = [0] * num_vc
        self.held = [0] * num_vc
        self.raised_at = [None] * num_vc

    def set_all(self, mode, **options):
        for vc in range(self.num_vc):
            self.set(vc, mode, **options)

    def set(self, vc, mode, **options):
        self.patterns[vc] = ReadyPattern(self.rng, mode, **options)

    def randomize(self):
        for vc in range(self.num_vc):
            mode = self.rng.choice(("always", "random", "stretch", "stretch", "alternating"))
            self.set(vc, mode, probability=self.rng.uniform(0.2, 0.9), phase=self.rng.randint(0, 3),
                     period=self.rng.randint(2, 3), stretch=self.rng.choice(((4, 60), (0, 4, 4, 60))))

    def drive(self, cycle):
        value = 0
        for vc, pattern in enumerate(self.patterns):
            if not self.held[vc] and pattern.ready(cycle):
                self.held[vc] = 1
                self.raised_at[vc] = cycle
            value |= self.held[vc] << vc
        return value

    def transferred(self, vc, cycle):
        self.held[vc] = 0
        self.raised_at[vc] = None
        self.patterns[vc].restart(cycle + 1)

    def release(self, cycle):
        """A flush was reported or the port is in reset: every ready may fall."""
        for vc in range(self.num_vc):
            if self.held[vc]:
                self.patterns[vc].restart(cycle + 1)
            self.held[vc] = 0
            self.raised_at[vc] = None

    def held_mask(self):
        return sum(bit << vc for vc, bit in enumerate(self.held))

    def allowance(self):
        """Payloads each VC may still deliver after being set to "stalled": one where its ready is held."""
        return list(self.held)


class Sent:
    __slots__ = ("index", "data", "taken_at", "state", "delivered_at")

    def __init__(self, index, data, taken_at):
        self.index = index
        self.data = data
        self.taken_at = taken_at
        self.state = "pending"
        self.delivered_at = None


class Scoreboard:
    """Delivery order of one direction, per VC.

    Every payload is delivered once, whole and in order within its VC. A
    payload may be lost only if a flush was reported at either end in or
    after the cycle it was taken, and the payload delivered next on its VC
    was taken after that flush's cause. The lost payloads are then the
    oldest undelivered ones of the VC, up to the delivered one.
    """

    def __init__(self, name, tag, num_vc, flushes):
        self.name = name
        self.tag = tag
        self.num_vc = num_vc
        self.flushes = flushes
        self.queues = [deque() for _ in range(num_vc)]
        self.by_index = [{} for _ in range(num_vc)]
        self.sent_total = 0
        self.delivered_total = 0
        self.lost_total = 0
        self.keep_delivered = False
        self.last_delivered = {}
        self.errors = []

    def error(self, text):
        message = "%s: %s" % (self.name, text)
        self.errors.append(message)
        raise CheckError(message)

    def on_sent(self, vc, data, cycle):
        if vc >= self.num_vc:
            self.error("cycle %d: payload taken for VC %d of %d" % (cycle, vc, self.num_vc))
        index = payload_fields(data)[2]
        entry = Sent(index, data, cycle)
        self.queues[vc].append(entry)
        self.by_index[vc][index] = entry
        self.sent_total += 1

    def flush_between(self, taken_at, later_taken_at):
        """The first reported flush whose cause lies in [taken_at, later_taken_at)."""
        for cause in self.flushes:
            if taken_at <= cause < later_taken_at:
                return cause
        return None

    def on_delivered(self, vc, data, cycle):
        tag, data_vc, index = payload_fields(data)
        if tag != self.tag:
            self.error("cycle %d: payload with tag 0x%02x delivered on VC %d" % (cycle, tag, vc))
        if data_vc != vc:
            self.error("cycle %d: payload of VC %d delivered as VC %d" % (cycle, data_vc, vc))
        entry = self.by_index[vc].get(index)
        if entry is None:
            self.error("cycle %d: VC %d payload %d delivered that was never taken" % (cycle, vc, index))
        if entry.data != data:
            self.error("cycle %d: VC %d payload %d delivered with other data" % (cycle, vc, index))
        if entry.state != "pending":
            self.error("cycle %d: VC %d payload %d delivered again (%s at %s)"
                       % (cycle, vc, index, entry.state, entry.delivered_at))
        queue = self.queues[vc]
        skipped = []
        while queue and queue[0] is not entry:
            skipped.append(queue.popleft())
        if skipped:
            cause = self.flush_between(skipped[-1].taken_at, entry.taken_at)
            if cause is None:
                self.error("cycle %d: VC %d payload %d delivered ahead of %d older ones (first %d, taken at %d) "
                           "with no flush between" % (cycle, vc, index, len(skipped), skipped[0].index,
                                                      skipped[0].taken_at))
            for lost in skipped:
                lost.state = "lost"
                self.lost_total += 1
        queue.popleft()
        entry.state = "delivered"
        entry.delivered_at = cycle
        if self.keep_delivered:
            self.last_delivered[data] = cycle
        self.delivered_total += 1

    def forgiven(self, entry):
        return any(cause >= entry.taken_at for cause in self.flushes)

    def outstanding(self):
        """Payloads still owed: pending and not covered by a later flush."""
        return sum(1 for queue in self.queues for entry in queue if not self.forgiven(entry))

    def pending(self):
        return sum(len(queue) for queue in self.queues)

    def final_check(self):
        for vc, queue in enumerate(self.queues):
            owed = [entry for entry in queue if not self.forgiven(entry)]
            if owed:
                self.error("VC %d: %d payloads never delivered, the first %d taken at cycle %d"
                           % (vc, len(owed), owed[0].index, owed[0].taken_at))
            self.lost_total += len(queue)
            queue.clear()

    def summary(self):
        return "%s: %d sent, %d delivered, %d lost to flushes" % (
            self.name, self.sent_total, self.delivered_total, self.lost_total)
