"""Flit watches, transmit rules and fault helpers for the directed Olivares-RPL tests."""

import cocotb

from rpl_bench import Bench
from rpl_flit import SEQ_MOD, T_ACK, T_DATA, T_INIT, Flit
from rpl_model import INIT, IRQ_PROTO, REG_CTRL, RUNNING
from rpl_traffic import CheckError

CREDIT_MOD = 512


class Watch:
    """Every flit one port sends and takes, with the state it was handled in.

    The channel's push and accepted are wrapped on the instances, so the
    pair bench stays as it is. sent_hooks and taken_hooks run with
    (cycle, flit) for each flit.
    """

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        if not hasattr(bench, "injected"):
            # Made-up flits by id. The dict keeps each one alive, so that
            # no flit of the layers can take its id once it is freed.
            bench.injected = {}
        self.sent = []
        self.taken = []
        self.sent_hooks = []
        self.taken_hooks = []
        tx_channel = port.tx_channel
        rx_channel = port.rx_channel
        push = tx_channel.push
        accepted = rx_channel.accepted

        def watched_push(cycle, flit):
            push(cycle, flit)
            self.sent.append((cycle, flit))
            for hook in list(self.sent_hooks):
                hook(cycle, flit)

        def watched_accepted(ready):
            flit = rx_channel.presented
            if flit is not None and ready and id(flit) not in bench.injected:
                # the model steps after this call, so its state is the one
                # the layer handles the flit in
                model = port.model
                live = model.state == RUNNING or model.state == INIT and model.seen
                self.taken.append((bench.cycle, flit, live, model.state))
                for hook in list(self.taken_hooks):
                    hook(bench.cycle, flit)
            accepted(ready)

        tx_channel.push = watched_push
        rx_channel.accepted = watched_accepted

    def naks_sent(self, since=0):
        return sum(1 for cycle, flit in self.sent if cycle >= since and flit.kind in (T_DATA, T_ACK)
                   and flit.nak is not None)

    def naks_taken(self, since=0):
        return sum(1 for cycle, flit, live, _ in self.taken if cycle >= since and live and flit.good
                   and flit.kind in (T_DATA, T_ACK) and flit.nak is not None)

    def duplicates(self, since=0):
        """Good DATA flits taken in RUNNING whose payload had already been taken."""
        seen = set()
        count = 0
        for cycle, flit, live, _ in self.taken:
            if not (live and flit.good and flit.kind == T_DATA):
                continue
            key = (flit.vc, flit.payload)
            if key in seen and cycle >= since:
                count += 1
            seen.add(key)
        return count

    def data_sends(self, payload):
        return [cycle for cycle, flit in self.sent if flit.kind == T_DATA and flit.payload == payload]


class TransmitRules:
    """Checks what one port sends against the transmit rules of the specification.

    A new DATA flit takes the next sequence number and the next slot of its
    VC in the peer's region, a replay keeps them, an ACK flit carries the
    next sequence number, an INIT the local region sizes, and no new DATA
    flit is sent while REPLAY_DEPTH flits are unacknowledged. The peer's
    acknowledgement is taken as this port last received it, which can only
    lag the layer's own view, so the window check never fails wrongly.
    """

    def __init__(self, bench, port, watch):
        self.bench = bench
        self.port = port
        self.new_count = 0
        self.slots = [0] * 4
        self.by_payload = {}
        self.acked = 0
        self.window_peak = 0
        self.replays = 0
        self.delivered = [0] * 4
        self.credit_sent = {}
        self.running = False
        self.last_new_at = None
        self.run_starts = []
        self.previous_replay_at = None
        self.blocked_at = -10
        watch.sent_hooks.append(self.on_sent)
        watch.taken_hooks.append(self.on_taken)
        port.listeners.append(self.on_presented)
        bench.hooks.append(self.on_cycle)

    def restart(self):
        self.new_count = 0
        self.slots = [0] * 4
        self.by_payload = {}
        self.acked = 0
        self.delivered = [0] * 4
        self.credit_sent = {}

    def on_cycle(self, cycle):
        if self.port.tx_channel.blocked or self.port.tx_channel.ready_probability < 1.0:
            self.blocked_at = cycle
        running = self.port.model.state == RUNNING
        if running and not self.running:
            self.restart()
        self.running = running

    def on_presented(self, cycle, vc, data, transfer):
        if transfer:
            self.delivered[vc] += 1

    def on_taken(self, cycle, flit):
        if self.running and flit.good and flit.kind in (T_DATA, T_ACK):
            distance = (flit.ack - self.acked) % SEQ_MOD
            if 0 < distance <= self.bench.replay_depth:
                self.acked = flit.ack

    def fail(self, text):
        self.bench.fail("port %s: %s" % (self.port.name, text))

    def on_sent(self, cycle, flit):
        port = self.port
        if not flit.good:
            return
        if flit.kind == T_INIT:
            wanted = [port.model.regions[vc] if port.model.regions and vc < self.bench.num_vc else 0
                      for vc in range(4)]
            if flit.credits != wanted:
                self.fail("INIT carries region sizes %s, programmed %s" % (flit.credits, wanted))
            return
        if not self.running:
            return
        if flit.credit is not None:
            vc, count = flit.credit
            if vc >= self.bench.num_vc:
                self.fail("credit return for VC %d" % vc)
            elif (self.delivered[vc] - count) % CREDIT_MOD >= CREDIT_MOD // 2:
                self.fail("credit return VC %d count %d ahead of %d delivered" % (vc, count, self.delivered[vc]))
            else:
                self.credit_sent[vc] = count
        if flit.kind == T_ACK:
            if flit.seq != self.new_count % SEQ_MOD:
                self.fail("ACK flit with SEQ %d, next sequence number %d" % (flit.seq, self.new_count % SEQ_MOD))
            return
        key = (flit.vc, flit.payload)
        known = self.by_payload.get(key)
        if known is not None:
            self.replays += 1
            if (flit.seq, flit.slot) != known:
                self.fail("replay of seq %d slot %d sent as seq %d slot %d" % (known + (flit.seq, flit.slot)))
            if self.previous_replay_at != cycle - 1:
                self.run_starts.append(cycle)
                # The replay buffer is read in a cycle that loads no new
                # DATA flit, so with the LPM taking every flit at once a run
                # never follows a new DATA flit in the next cycle.
                if self.last_new_at == cycle - 1 and cycle - self.blocked_at > 3:
                    self.fail("replay of seq %d sent right after a new DATA flit, with no dead cycle" % flit.seq)
            self.previous_replay_at = cycle
            return
        expected_seq = self.new_count % SEQ_MOD
        regions = self.port.peer.model.regions or self.port.peer.settings.credits
        expected_slot = self.slots[flit.vc] % max(1, regions[flit.vc])
        if flit.seq != expected_seq or flit.slot != expected_slot:
            self.fail("new DATA on VC %d as seq %d slot %d, expected seq %d slot %d"
                      % (flit.vc, flit.seq, flit.slot, expected_seq, expected_slot))
        unacked = (flit.seq - self.acked) % SEQ_MOD + 1
        self.window_peak = max(self.window_peak, unacked)
        if unacked > self.bench.replay_depth:
            self.fail("new DATA seq %d with the peer's acknowledgement at %d: %d unacknowledged, depth %d"
                      % (flit.seq, self.acked, unacked, self.bench.replay_depth))
        self.by_payload[key] = (flit.seq, flit.slot)
        self.last_new_at = cycle
        self.new_count += 1
        self.slots[flit.vc] += 1


class PulseWatch:
    """Counts the pulses of one output and fails on one longer than a cycle."""

    def __init__(self, bench, port, signal):
        self.bench = bench
        self.port = port
        self.signal = signal
        self.pulses = []
        self.high = 0
        bench.hooks.append(self.on_cycle)

    def on_cycle(self, cycle):
        if self.port.in_reset:
            self.high = 0
            return
        value = int(self.port.h[self.signal].value)
        if value:
            self.high += 1
            if self.high == 1:
                self.pulses.append(cycle)
            elif self.high == 2:
                self.bench.fail("port %s: %s high for more than one cycle" % (self.port.name, self.signal))
        else:
            self.high = 0


def watch_both(bench):
    """A Watch and TransmitRules on each port, as bench.watch and bench.rules."""
    bench.watch = {}
    bench.rules = {}
    for port in bench.ports:
        bench.watch[port.name] = Watch(bench, port)
        bench.rules[port.name] = TransmitRules(bench, port, bench.watch[port.name])
    return bench


async def make_bench(dut, variant, latency=16, settings=None, up=True):
    bench = Bench(dut, variant=variant, latency=latency)
    watch_both(bench)
    await bench.start()
    if up:
        await bench.bring_up(settings=settings)
    return bench


def protocol_error_flits(bench, port):
    """Flits injected at port's s_flit that the layer must take as protocol errors.

    The pair bench's model counts only type 0 as a protocol error, so
    the others are taught to it here, identified by the object itself.
    """
    model = port.model
    if getattr(model, "protocol_errors", None) is not None:
        return model.protocol_errors
    model.protocol_errors = set()
    receive = model.receive

    def receive_with_errors(cycle, flit):
        if id(flit) in model.protocol_errors and flit.good and flit.kind != 0:
            model.protocol_errors.discard(id(flit))
            model.count("CNT_PROTO")
            return 1 << IRQ_PROTO
        return receive(cycle, flit)

    model.receive = receive_with_errors
    return model.protocol_errors


def inject(bench, port, raw, protocol_error=False):
    """Puts a made-up flit on the channel into port, behind everything in flight."""
    channel = port.rx_channel
    flit = Flit(raw)
    arrival = bench.cycle + 2
    if channel.in_flight:
        arrival = max(arrival, channel.in_flight[-1][0] + 1)
    channel.in_flight.append((arrival, flit))
    bench.injected[id(flit)] = flit
    if protocol_error:
        protocol_error_flits(bench, port).add(id(flit))
    return flit


async def wait_quiet(bench, limit=3000):
    """Both directions drained, every DATA flit acknowledged as its sender saw it, no flit in flight."""
    await bench.drain(limit)

    def quiet():
        for port in bench.ports:
            rules = bench.rules[port.name]
            if rules.running and rules.acked != rules.new_count % SEQ_MOD:
                return False
            if int(port.h["m_flit_valid"].value):
                return False
        return bench.channel_ab.empty() and bench.channel_ba.empty()

    await bench.wait_until(quiet, limit, "every DATA flit acknowledged and the channels empty")


async def expect(bench, port, address, wanted, name):
    value = await bench.read(port, address)
    if callable(wanted):
        if not wanted(value):
            raise CheckError("port %s: %s reads %d" % (port.name, name, value))
    elif value != wanted:
        raise CheckError("port %s: %s reads %d, expected %d" % (port.name, name, value, wanted))
    return value


async def enable_both(bench):
    """Writes ENABLE at both ports in the same cycle."""
    writes = [cocotb.start_soon(bench.write(port, REG_CTRL, 1)) for port in bench.ports]
    for write in writes:
        await write


class SwitchWatch:
    """The receive switching rule at one port, and the longest wait of each VC.

    A presented payload that does not transfer stays presented, unchanged,
    or is replaced by the head of a VC whose ready was high in that cycle.
    A VC waits while a payload of its own has had time to arrive
    (taken at the peer at least latency + settle cycles before) and none
    transfers. gaps[vc] keeps the longest wait seen since the last clear.
    """

    def __init__(self, bench, port, vcs, settle=4):
        self.bench = bench
        self.port = port
        self.vcs = list(vcs)
        self.settle = settle
        self.previous = None
        self.last_transfer = {vc: None for vc in self.vcs}
        self.gaps = {vc: 0 for vc in self.vcs}
        self.switches = 0
        self.flushes = port.flushes
        port.listeners.append(self.on_presented)
        bench.hooks.append(self.on_cycle)
        self.presented_now = None

    def clear(self):
        self.gaps = {vc: 0 for vc in self.vcs}
        self.last_transfer = {vc: self.bench.cycle for vc in self.vcs}

    def on_presented(self, cycle, vc, data, transfer):
        self.presented_now = (vc, data, transfer)
        if transfer and vc in self.last_transfer:
            self.last_transfer[vc] = cycle

    def on_cycle(self, cycle):
        port = self.port
        ready = port.rx_ready.value
        now = self.presented_now
        self.presented_now = None
        if port.flushes != self.flushes or port.in_reset:
            self.flushes = port.flushes
            self.previous = None
            return
        previous = self.previous
        if previous is not None:
            vc, data, transfer, ready_before = previous
            if not transfer:
                if now is None:
                    self.bench.fail("port %s: m_rx_valid fell with VC %d's payload not taken" % (port.name, vc))
                elif now[0] == vc and now[1] != data:
                    self.bench.fail("port %s: VC %d's presented payload changed without a transfer"
                                    % (port.name, vc))
                elif now[0] != vc:
                    self.switches += 1
                    if not ready_before >> now[0] & 1:
                        self.bench.fail("port %s: switched from VC %d to VC %d, whose ready was low"
                                        % (port.name, vc, now[0]))
        self.previous = None if now is None else now + (ready,)

        horizon = cycle - self.bench.latency - self.settle
        for vc in self.vcs:
            queue = port.scoreboard.queues[vc]
            if not queue or queue[0].taken_at > horizon:
                continue
            start = queue[0].taken_at + self.bench.latency + self.settle
            if self.last_transfer[vc] is not None:
                start = max(start, self.last_transfer[vc])
            self.gaps[vc] = max(self.gaps[vc], cycle - start)


class Delivery:
    """The cycle each payload first transfers at one port's m_rx."""

    def __init__(self, port):
        self.cycles = {}
        port.listeners.append(self.seen)

    def seen(self, cycle, vc, data, transfer):
        if transfer:
            self.cycles.setdefault((vc, data), cycle)


def replayed_seqs(bench, since, name="A"):
    """(cycle, seq) of every DATA flit a port sent again, from cycle since."""
    seqs = []
    seen = set()
    for cycle, flit in bench.watch[name].sent:
        if flit.kind != T_DATA:
            continue
        key = (flit.vc, flit.payload)
        if key in seen and cycle >= since:
            seqs.append((cycle, flit.seq))
        seen.add(key)
    return seqs


def runs_of(replays):
    """Replayed (cycle, seq) pairs split into runs of consecutive cycles."""
    runs = []
    for cycle, seq in replays:
        if runs and runs[-1][-1][0] == cycle - 1:
            runs[-1].append((cycle, seq))
        else:
            runs.append([(cycle, seq)])
    return runs


def switch_bound(num_vc):
    """Cycles within which a VC with a payload waiting and its ready high
    transfers (interface specification, Handshake rules)."""
    return max(num_vc - 1, 1)


class HeadWatch:
    """Each VC's wait at one port's m_rx, judged from the ports alone.

    A payload is waiting from the cycle after its DATA flit was first taken
    at s_flit, or from the cycle after its VC's previous transfer, whichever
    is later. Its wait runs from the first cycle in which it is waiting and
    its VC's ready is high to the cycle it transfers. The watch also fails
    when the presented VC's ready is low while another VC has a payload
    waiting and its ready high, and the next cycle presents no VC whose
    ready was high. A flush or reset starts it again.
    """

    def __init__(self, bench, port, watch):
        self.bench = bench
        self.port = port
        self.num_vc = bench.num_vc
        self.clear()
        self.restart()
        watch.taken_hooks.append(self.on_taken)
        port.listeners.append(self.on_presented)
        bench.hooks.append(self.on_cycle)

    def restart(self):
        self.arrived = [[] for _ in range(self.num_vc)]
        self.seen = set()
        self.last_transfer = [None] * self.num_vc
        self.flushes = self.port.flushes
        self.presented = None
        self.switch_due = None

    def clear(self):
        self.waits = [[] for _ in range(self.num_vc)]
        self.worst = [(0, -1)] * self.num_vc
        self.contended = 0

    def on_taken(self, cycle, flit):
        model = self.port.model
        live = model.state == RUNNING or model.state == INIT and model.seen
        if live and flit.good and flit.kind == T_DATA and flit.vc < self.num_vc:
            key = (flit.vc, flit.payload)
            if key not in self.seen:
                self.seen.add(key)
                self.arrived[flit.vc].append((flit.payload, cycle))

    def head_valid_from(self, vc):
        if not self.arrived[vc]:
            return None
        start = self.arrived[vc][0][1] + 1
        if self.last_transfer[vc] is not None:
            start = max(start, self.last_transfer[vc] + 1)
        return start

    def on_presented(self, cycle, vc, data, transfer):
        self.presented = (vc, transfer)
        if not transfer or vc >= self.num_vc:
            return
        queue = self.arrived[vc]
        if not queue or queue[0][0] != data:
            # not the head seen here, which only a flush can cause; the
            # scoreboard judges the order
            return
        start = self.head_valid_from(vc)
        raised = self.port.receiver.raised_at[vc]
        if raised is not None:
            start = max(start, raised)
        wait = cycle - start
        self.waits[vc].append(wait)
        if wait > self.worst[vc][0]:
            self.worst[vc] = (wait, cycle)
        queue.pop(0)
        self.last_transfer[vc] = cycle

    def on_cycle(self, cycle):
        port = self.port
        presented = self.presented
        self.presented = None
        if port.in_reset or port.flushes != self.flushes:
            self.restart()
            return

        # the switch owed from the cycle before
        due = self.switch_due
        self.switch_due = None
        if due is not None:
            replaced, ready_before = due
            if presented is None or presented[0] == replaced or not ready_before >> presented[0] & 1:
                self.bench.fail("port %s: cycle %d: VC %d presented with its ready low beside a ready waiting VC, "
                                "and no switch to a ready VC in the next cycle" % (port.name, cycle - 1, replaced))

        ready = port.rx_ready.value
        if presented is not None and not presented[1]:
            for vc in range(self.num_vc):
                valid_from = self.head_valid_from(vc)
                if vc != presented[0] and ready >> vc & 1 and valid_from is not None and valid_from <= cycle:
                    self.switch_due = (presented[0], ready)
                    self.contended += 1
                    break

    def transfers(self):
        return sum(len(waits) for waits in self.waits)

    def report(self):
        return ", ".join("VC %d %d (%d transfers)" % (vc, self.worst[vc][0], len(self.waits[vc]))
                         for vc in range(self.num_vc))
