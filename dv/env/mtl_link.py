"""Olivares-RPL as the transaction layers of a pair see it: credits, delivery per VC, flushes."""

from collections import deque

from olv_link import CheckError

NUM_VC = 2


class Side:
    """The replay layer of one port at its transaction-layer ports."""

    def __init__(self, name, rng):
        self.name = name
        self.rng = rng
        self.peer = None
        self.initial = [8, 8]
        self.credits = [0, 0]
        self.debt = [0, 0]
        self.returns = []
        self.inflight = [deque(), deque()]
        self.last_arrival = [0, 0]
        self.arrived = [deque(), deque()]
        self.presented = None
        self.turn = 0
        self.up = 0
        self.up_at = None
        self.pulse = 0
        self.pulse_at = None
        self.pulse_due = 0
        self.in_reset = True
        self.stall_probability = 0.1
        self.gap_probability = 0.1
        self.ready_vc = [0, 0]
        self.rx_ready = 0
        self.rx_ready_before = 0
        self.rx_probe = None
        self.transferred_before = None
        self.flushes = 0
        self.flush_cycles = []
        self.sent = [0, 0]
        self.delivered = [0, 0]
        self.lost = 0
        self.injected = [0, 0]
        self.switches = 0
        self.blocked = 0
        self.on_lost = None

    @property
    def tx_credit(self):
        if not self.up:
            return 0
        return sum(int(self.credits[vc] > 0) << vc for vc in range(NUM_VC)) & ~self.blocked

    @property
    def tx_credit_two(self):
        if not self.up:
            return 0
        return sum(int(self.credits[vc] > 1) << vc for vc in range(NUM_VC)) & ~self.blocked

    def tx_ready(self, vc):
        return self.ready_vc[vc] if vc < NUM_VC else 0

    def restart(self):
        self.credits = list(self.initial)
        self.debt = [0, 0]
        self.returns = []
        self.last_arrival = [0, 0]

    def discard_inbound(self):
        """Every payload on its way to this side, or waiting at it, is gone."""
        for vc in range(NUM_VC):
            for payload in self.arrived[vc]:
                self.report(vc, payload)
            for _, payload in self.peer.inflight[vc]:
                self.report(vc, payload)
            self.arrived[vc].clear()
            self.peer.inflight[vc].clear()
        self.presented = None

    def report(self, vc, payload):
        self.lost += 1
        if self.on_lost is not None:
            self.on_lost(self.peer.name, vc, payload)


class Link:
    """Both directions between ports A and B.

    Credits per VC come back to the sender a random delay after the
    receiving layer takes the payload. A payload is delivered in order
    within its VC, after a random latency, and only while its receiver is
    up. A flush episode takes one side down with a tl_flushed pulse, the
    other side a few cycles later, loses every payload not yet delivered on
    the way and brings both sides up again with fresh credits.
    """

    def __init__(self, rng):
        self.rng = rng
        self.a = Side("A", rng)
        self.b = Side("B", rng)
        self.a.peer = self.b
        self.b.peer = self.a
        self.sides = (self.a, self.b)
        self.latency = (1, 6)
        self.return_delay = (1, 8)
        self.events = {}
        self.epoch = 0
        self.episodes = 0
        self.errors = []
        self.uncredited = {}

    def side(self, name):
        return self.a if name == "A" else self.b

    def set_credits(self, credits):
        """New region sizes. A larger region adds credits at once. A smaller one keeps back the
        next credits returned, because a credit once granted is only ever used by a payload."""
        for side in self.sides:
            for vc in range(NUM_VC):
                change = credits[vc] - side.initial[vc]
                if change >= 0:
                    paid = min(side.debt[vc], change)
                    side.debt[vc] -= paid
                    side.credits[vc] += change - paid
                else:
                    side.debt[vc] -= change
            side.initial = list(credits)

    def at(self, cycle, action):
        self.events.setdefault(cycle, []).append(action)

    # per cycle, in the order the bench calls them

    def begin_cycle(self, cycle):
        for action in self.events.pop(cycle, ()):
            action(cycle)
        for side in self.sides:
            side.pulse = int(side.pulse_at == cycle)
            if side.up_at is not None and cycle >= side.up_at and not side.in_reset:
                side.up = 1
                side.up_at = None
                side.restart()
            due = [entry for entry in side.returns if entry[0] <= cycle]
            if due:
                side.returns = [entry for entry in side.returns if entry[0] > cycle]
                for _, vc in due:
                    if side.debt[vc]:
                        side.debt[vc] -= 1
                        continue
                    side.credits[vc] += 1
                    if side.credits[vc] > side.initial[vc]:
                        self.errors.append("link: VC %d credits of %s above the region" % (vc, side.name))
        for side in self.sides:
            for vc in range(NUM_VC):
                queue = side.peer.inflight[vc]
                while queue and queue[0][0] <= cycle and side.up:
                    side.arrived[vc].append(queue.popleft()[1])
            for vc in range(NUM_VC):
                side.ready_vc[vc] = int(side.up and side.credits[vc] > 0 and not side.blocked >> vc & 1
                                        and self.rng.random() >= side.stall_probability)

    def present(self, side, cycle):
        """The payload on m_rx this cycle under the receive rule of release 1.1.

        The choice uses the readys of the cycle before, which the consumer
        rule keeps high until a transfer, so a switch never lands on a VC
        whose ready has fallen.
        """
        if not side.up:
            side.presented = None
            return None
        heads = [vc for vc in range(NUM_VC) if side.arrived[vc]]
        ready = side.rx_ready_before
        if side.presented is not None:
            vc = side.presented[0]
            if not ready >> vc & 1:
                others = [other for other in heads if other != vc and ready >> other & 1]
                if others:
                    side.presented = (others[0], side.arrived[others[0]][0])
                    side.switches += 1
            return side.presented
        if not heads or self.rng.random() < side.gap_probability:
            return None
        order = [(side.turn + step) % NUM_VC for step in range(NUM_VC)]
        chosen = [vc for vc in order if vc in heads and ready >> vc & 1] or [vc for vc in order if vc in heads]
        vc = chosen[0]
        side.turn = (vc + 1) % NUM_VC
        side.presented = (vc, side.arrived[vc][0])
        return side.presented

    def taken(self, side, vc, payload, cycle):
        """A payload taken from the side's s_tx in this cycle."""
        if not side.up or side.credits[vc] <= 0:
            raise CheckError("link %s: payload of VC %d taken without credit" % (side.name, vc))
        side.credits[vc] -= 1
        side.sent[vc] += 1
        receiver = side.peer
        # A receiver that is down and not yet due up discards, as its layer is not running with this
        # one. So does one that was reset while the sender has not yet flushed: the sender's flits
        # belong to the session before the reset.
        if receiver.in_reset or not receiver.up and receiver.up_at is None or side.pulse_due > cycle:
            receiver.report(vc, payload)
            return
        low, high = self.latency
        arrival = max(side.last_arrival[vc], cycle + self.rng.randint(low, high))
        side.last_arrival[vc] = arrival
        side.inflight[vc].append((arrival, payload))

    def transferred(self, side, vc, cycle):
        """The side's m_rx payload was taken by its consumer in this cycle."""
        payload = side.arrived[vc].popleft()
        side.presented = None
        side.delivered[vc] += 1
        if self.uncredited.get(payload):
            # an injected payload never took a credit
            self.uncredited[payload] -= 1
            return
        low, high = self.return_delay
        side.peer.returns.append((cycle + self.rng.randint(low, high), vc))

    def inject(self, side, vc, payload, cycle):
        """A payload that no transaction layer sent, delivered to side in order with the others."""
        low, high = self.latency
        arrival = max(side.peer.last_arrival[vc], cycle + self.rng.randint(low, high))
        side.peer.last_arrival[vc] = arrival
        side.peer.inflight[vc].append((arrival, payload))
        side.injected[vc] += 1
        self.uncredited[payload] = self.uncredited.get(payload, 0) + 1

    # episodes

    def flush(self, first, cycle, gap, down):
        """Cause of a flush at side first in this cycle, at its peer gap cycles later; both up after down more.

        A payload may still transfer in the cause's cycle. The pulse comes
        in the next cycle, with tl_up low.
        """
        self.episodes += 1
        second = first.peer

        def cause(side):
            def act(when):
                side.discard_inbound()
                side.up = 0
                side.pulse_at = when
                side.flushes += 1
                side.flush_cycles.append(when)
                side.up_at = None
            return act

        # the action runs at the start of the cycle after the cause
        first.pulse_due = cycle + 1
        second.pulse_due = cycle + 1 + gap
        self.at(cycle + 1, lambda when: self._new_epoch())
        self.at(cycle + 1, cause(first))
        self.at(cycle + 1 + gap, cause(second))
        up_at = cycle + 2 + gap + down
        for side in self.sides:
            self.at(up_at - 1, self._schedule_up(side, up_at + self.rng.randint(0, 3)))

    def _new_epoch(self):
        self.epoch += 1

    def _schedule_up(self, side, when):
        def act(_):
            side.up_at = when
        return act

    def reset(self, side, cycle, gap):
        """side goes into reset in this cycle with its replay layer; its peer flushes gap cycles later."""
        self.episodes += 1
        self.epoch += 1
        side.in_reset = True
        side.up = 0
        side.up_at = None
        side.discard_inbound()
        side.peer.discard_inbound()
        peer = side.peer

        # up_at is left alone, as the release may already have set it
        def cause(when):
            peer.discard_inbound()
            peer.up = 0
            peer.pulse_at = when
            peer.flushes += 1
            peer.flush_cycles.append(when)

        peer.pulse_due = cycle + 1 + gap
        self.at(peer.pulse_due, cause)

    def release(self, side, cycle, down):
        """side left reset in this cycle; both sides come up after down cycles."""
        side.in_reset = False
        when = cycle + down
        for each in self.sides:
            each.up_at = max(when, (each.pulse_at or 0) + 1, each.pulse_due + 1) + self.rng.randint(0, 3)

    def owed(self):
        return any(side.presented is not None or any(side.arrived) or any(side.peer.inflight) for side in self.sides)
