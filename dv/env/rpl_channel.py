"""Flit channel between two Olivares-RPL ports, with the LPM's side of the link."""

from collections import deque

from rpl_flit import TYPE_NAME, Flit, corrupt

CORRUPT = "corrupt"
DROP = "drop"
LOSE = "lose"


class Channel:
    """One direction: the transmit port's m_flit to the receive port's s_flit.

    A flit taken in cycle t is presented at the far end in cycle t + latency.
    While a presented flit is not taken (s_flit_ready low), it is held and
    every later arrival is dropped with an ll_rx_drop pulse, as the LPM does.
    """

    def __init__(self, name, rng, latency=16):
        self.name = name
        self.rng = rng
        self.latency = latency
        self.ready_probability = 1.0
        self.blocked = False
        self.in_flight = deque()
        self.held = None
        self.presented = None
        self.drop_now = 0
        self.planned = []
        self.corrupt_rate = 0.0
        self.drop_rate = 0.0
        self.lose_rate = 0.0
        self.lose_filter = None
        self.receiver_running = lambda: False
        self.on_fault = None
        self.counts = {CORRUPT: 0, DROP: 0, LOSE: 0, "overflow": 0, "link": 0}

    # transmit side

    def tx_ready(self):
        if self.blocked:
            return 0
        if self.ready_probability >= 1.0:
            return 1
        return int(self.rng.random() < self.ready_probability)

    def push(self, cycle, flit):
        self.in_flight.append((cycle + self.latency, flit))

    # receive side

    def plan(self, kind, match=None):
        """Fault for the next arriving flit for which match(flit) holds (any flit without match)."""
        self.planned.append((kind, match))

    def _fault_for(self, flit):
        if self.lose_filter is not None and self.lose_filter(flit):
            return LOSE
        for position, (kind, match) in enumerate(self.planned):
            if match is None or match(flit):
                if kind in (CORRUPT, DROP) and not self.receiver_running():
                    continue
                del self.planned[position]
                return kind
        running = self.receiver_running()
        draw = self.rng.random()
        if running and draw < self.corrupt_rate:
            return CORRUPT
        draw -= self.corrupt_rate
        if running and draw < self.drop_rate:
            return DROP
        draw -= self.drop_rate
        if draw < self.lose_rate:
            return LOSE
        return None

    def present(self, cycle):
        """(valid, flit, drop) to drive at the receive port in this cycle."""
        self.drop_now = 0
        arrived = None
        if self.in_flight and self.in_flight[0][0] <= cycle:
            arrived = self.in_flight.popleft()[1]
        if arrived is not None:
            if self.held is not None:
                self.drop_now = 1
                self.counts["overflow"] += 1
            else:
                kind = self._fault_for(arrived)
                if kind is not None:
                    self.counts[kind] += 1
                    if self.on_fault is not None:
                        self.on_fault(cycle, kind, arrived)
                if kind == CORRUPT:
                    self.held = Flit(corrupt(arrived.raw, self.rng))
                elif kind == DROP:
                    self.drop_now = 1
                elif kind is None:
                    self.held = arrived
        self.presented = self.held
        return self.presented, self.drop_now

    def accepted(self, ready):
        if self.presented is not None and ready:
            self.held = None

    def lose_all(self):
        """Link down: every flit in flight and the held one are gone."""
        lost = len(self.in_flight) + (self.held is not None)
        self.counts["link"] += lost
        self.in_flight.clear()
        self.held = None
        return lost

    def empty(self):
        return not self.in_flight and self.held is None


class Link:
    """The LPM pair's link state as both ports see it: ll_link_up and ll_quiesce_req."""

    def __init__(self, bench, channels):
        self.bench = bench
        self.channels = channels
        for channel in channels:
            channel.on_fault = self.fault_seen
        self.up = 1
        self.quiesce_req = 0
        self.busy = False
        self.episodes = {"fault": 0, "quiesce": 0, "withdrawn": 0, "reset": 0, "retrain": 0}
        self.retrain_response = True

    def fault_seen(self, cycle, kind, flit):
        bench = self.bench
        bench.cover("channel %s of %s" % (kind, TYPE_NAME[flit.kind]))

    def down(self):
        self.up = 0
        for channel in self.channels:
            channel.blocked = True
            channel.lose_all()

    def restore(self):
        self.up = 1
        for channel in self.channels:
            channel.blocked = False

    async def fault_episode(self, duration, kind="fault"):
        """ll_link_up low at both ends with ll_quiesce_req low, losing what is in flight."""
        while self.busy:
            await self.bench.cycles(1)
        self.busy = True
        self.episodes[kind] += 1
        bench = self.bench
        bench.cover("link down, %s" % kind)
        bench.log.info("cycle %d: link down (%s) for %d cycles", bench.cycle, kind, duration)
        self.down()
        await self.bench.cycles(duration)
        self.restore()
        self.bench.log.info("cycle %d: link up", self.bench.cycle)
        self.busy = False

    async def quiesce_episode(self, l1_cycles, wait_limit=2000, on_commit=None, commit_delay=8):
        """Quiesce and L1 as the LPM runs them; returns True if L1 was entered.

        The LPMs reach their commit point commit_delay cycles after both
        acknowledgements are high, and withdraw if one falls before.
        """
        bench = self.bench
        while self.busy:
            await bench.cycles(1)
        self.busy = True
        self.quiesce_req = 1
        start = bench.cycle
        acked_before = [0, 0]
        both = 0
        committed = False
        while bench.cycle - start < wait_limit:
            await bench.cycles(1)
            acks = [port.quiesce_ack for port in bench.ports]
            if any(before and not now for before, now in zip(acked_before, acks)):
                break
            both = both + 1 if all(acks) else 0
            if both > commit_delay:
                committed = True
                break
            acked_before = acks
        if not committed:
            self.quiesce_req = 0
            self.episodes["withdrawn"] += 1
            bench.cover("quiesce withdrawn")
            bench.log.info("cycle %d: quiesce withdrawn", bench.cycle)
            await bench.cycles(2)
            self.busy = False
            return False

        # past the commit point the LPMs take no flit, and the link goes
        # down once what is on the lanes has arrived
        self.episodes["quiesce"] += 1
        bench.cover("quiesce to L1")
        bench.log.info("cycle %d: quiesce committed", bench.cycle)
        for channel in self.channels:
            channel.blocked = True
        if on_commit is not None:
            on_commit()
        while not all(channel.empty() for channel in self.channels):
            await bench.cycles(1)
        await bench.cycles(2)
        self.up = 0
        for channel in self.channels:
            channel.lose_all()
        await bench.cycles(l1_cycles)
        self.up = 1
        await bench.cycles(bench.rng.randint(1, 4))
        self.quiesce_req = 0
        for channel in self.channels:
            channel.blocked = False
        self.busy = False
        return True
