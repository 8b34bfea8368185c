"""Receive-hold model of one port: which flits it presents, holds, drops and reports."""

from olv_const import NUM_LANES
from olv_link import CheckError
from olv_phy import ALL_LANES

# cycles from a dropped flit to its ll_rx_drop pulse
DROP_GRACE = 4

# margin on the delivery latency of an epoch in which no flit was presented
LATENCY_MARGIN = 4


class Send:
    """One transmission of a flit on the sender's lanes, with the cycle of each slot on lane 0."""

    __slots__ = ("seq", "epoch", "cycles")

    def __init__(self, seq, epoch, slots):
        self.seq = seq
        self.epoch = epoch
        self.cycles = [None] * slots

    @property
    def complete(self):
        return None not in self.cycles

    @property
    def last(self):
        return self.cycles[-1]


class HoldResult:
    """What the model found in one window, for the test's own checks."""

    def __init__(self):
        self.problems = []
        self.drops = []
        self.silent = []
        self.beyond = []
        self.held = []
        self.undecided = 0
        self.expected_drops = 0
        self.seen_drops = 0
        self.pulses = []

    def held_at(self, cycle):
        """The held flit as (seq, first cycle, last cycle held), if one was held in cycle."""
        for entry in self.held:
            if entry[1] <= cycle <= entry[2]:
                return entry
        return None

    def drops_for(self, reason):
        return [seq for _, seq, why in self.drops if why == reason]


class HoldModel:
    """Predicts m_rx_valid, m_rx_data and ll_rx_drop of one port from its peer's slots and its own m_rx_ready.

    A slot enters the receive assembly a fixed number of cycles after the
    sender put it on lane 0, for as long as the receiver keeps one
    alignment. We take that latency from the flits the port presents, per
    epoch of the sender. An epoch is a stretch of data slots at one width
    without electrical idle on lane 0 and without a new rise of the sender's
    ll_link_up, so each training, width change and L0s exit starts a new one.

    The rules are those of the interface specification (Ports, Registers):
    a presented flit stays until m_rx_ready is high, and a flit with a slot
    entering while the presented flit is held is dropped and reported when
    it completes. After an ENABLE clear, the slot of the cycle after the
    access phase is the last one taken, and a flit it completes is handled
    as usual. Every flit with a slot taken but not completed by then is
    dropped whole and reported, and a flit with none is lost without a
    report.
    """

    def __init__(self, bench, receiver):
        self.bench = bench
        self.receiver = receiver
        self.sender = receiver.peer
        self.codec = self.sender.codec
        self.epoch = 0
        self.sender_up = self.sender.link_up
        self.idle_seen = True
        self.lanes = None
        self.sends = []
        self.open_send = {}
        self.last_slot = None
        self.rx = {}
        self.link = {}
        self.first_seen = {}
        self.latency = {}
        self.presented_count = {}
        self.clears = []
        self.enables = []
        self.rises = []
        self.bench_errors = []
        bench.hooks.append(self.watch)

    def close(self):
        if self.watch in self.bench.hooks:
            self.bench.hooks.remove(self.watch)

    # recording

    def watch(self, cycle):
        sender = self.sender
        if sender.link_up and not self.sender_up:
            self.epoch += 1
            self.rises.append((cycle, self.epoch))
        self.sender_up = sender.link_up
        if sender.tx_eidle & 1:
            self.idle_seen = True
        elif not sender.tx_ctrl & 1:
            data = ALL_LANES & ~sender.tx_eidle & ~sender.tx_ctrl
            lanes = bin(data).count("1")
            if lanes != self.lanes or self.idle_seen:
                self.epoch += 1
                self.lanes = lanes
                self.idle_seen = False
            self.slot_sent(cycle, lanes)

        receiver = self.receiver
        valid = int(receiver.signals.m_rx_valid.value)
        seq = None
        if valid:
            seq = self.codec.check(receiver.signals.m_rx_data.value.to_unsigned())
            if seq is None:
                seq = -1
        self.rx[cycle] = (valid, seq, int(receiver.sink.ready), int(receiver.rx_drop))
        self.link[cycle] = receiver.link_up
        previous = self.rx.get(cycle - 1)
        if valid and seq >= 0 and (previous is None or previous[1] != seq):
            self.presented(seq, cycle)

    def slot_sent(self, cycle, lanes):
        word = self.codec.chunk(self.sender.tx_word, 0)
        newest = self.sender.source.next_seq
        for seq in range(newest, max(-1, newest - 5), -1):
            flit = self.codec.make(seq)
            for index in range(NUM_LANES):
                if self.codec.chunk(flit, index) != word:
                    continue
                if index % lanes:
                    self.bench_error("cycle %d: lane 0 carries chunk %d of flit %d at x%d" % (cycle, index, seq, lanes))
                    return
                slot = index // lanes
                send = self.open_send.get(seq)
                if slot == 0 or send is None or send.epoch != self.epoch or send.cycles[slot] is not None:
                    send = Send(seq, self.epoch, NUM_LANES // lanes)
                    self.open_send[seq] = send
                    self.sends.append(send)
                send.cycles[slot] = cycle
                self.last_slot = (cycle, seq, slot, len(send.cycles))
                return
        self.bench_error("cycle %d: data word on lane 0 of port %s is no chunk of flits %d to %d"
                         % (cycle, self.sender.name, max(0, newest - 4), newest))

    def bench_error(self, text):
        self.bench_errors.append(text)
        self.bench.fail("bench: %s" % text)

    def send_of(self, seq, before):
        """The last complete send of seq whose last slot left before cycle before."""
        for send in reversed(self.sends[-64:]):
            if send.seq == seq and send.complete and send.last < before:
                return send
        return None

    def presented(self, seq, cycle):
        self.first_seen[seq] = cycle
        send = self.send_of(seq, cycle)
        if send is None:
            return
        self.latency.setdefault(send.epoch, set()).add(cycle - send.last)
        self.presented_count[send.epoch] = self.presented_count.get(send.epoch, 0) + 1

    # planning

    def current_latency(self, least=4):
        """Latency of the sender's current epoch once least flits of it were presented, else None."""
        values = self.latency.get(self.epoch)
        if not values or len(values) != 1:
            return None
        return next(iter(values)) if self.presented_count.get(self.epoch, 0) >= least else None

    def note_clear(self, access):
        """An ENABLE clear of the receiver with its access phase in this cycle."""
        self.clears.append(access)

    def note_enable(self, cycle):
        """ENABLE of the receiver set again, by this cycle at the latest."""
        self.enables.append(cycle)

    def forget(self, before):
        """Drops the records of cycles before this one, once they are checked."""
        for table in (self.rx, self.link):
            for cycle in [cycle for cycle in table if cycle < before]:
                del table[cycle]
        self.sends = [send for send in self.sends if send.cycles[0] is None or send.cycles[0] >= before - 64]
        kept = {id(send) for send in self.sends}
        self.open_send = {seq: send for seq, send in self.open_send.items() if id(send) in kept}
        self.first_seen = {seq: cycle for seq, cycle in self.first_seen.items() if cycle >= before}
        self.clears = [access for access in self.clears if access >= before]
        self.enables = [cycle for cycle in self.enables if cycle >= before]

    # checking

    def held_before(self, start):
        return any(self.rx.get(cycle, (0, None, 1, 0))[0] and not self.rx[cycle][2]
                   for cycle in range(start - 8, start + 1))

    def evaluate(self, start, end):
        """Compares cycles start + 1 to end with the model and returns a HoldResult.

        No hold may be under way in the 8 cycles up to start, so no flit in
        the assembly then carries a mark from one.
        """
        result = HoldResult()
        result.problems += self.bench_errors
        if self.held_before(start):
            raise CheckError("bench: hold model window starts at %d inside a hold" % start)
        if start not in self.rx or end not in self.rx:
            raise CheckError("bench: hold model window %d to %d not recorded" % (start, end))

        for epoch, values in self.latency.items():
            if len(values) != 1:
                result.problems.append("port %s presented flits of one alignment (epoch %d) at latencies %s"
                                       % (self.receiver.name, epoch, sorted(values)))
        known = {epoch: min(values) for epoch, values in self.latency.items()}
        sends = [send for send in self.sends if send.cycles[0] is not None
                 and start - 64 <= send.cycles[0] <= end]
        for send in sends:
            if not send.complete and send.cycles[0] < end - 64:
                raise CheckError("bench: flit %d left port %s only in part, which the hold model does not cover"
                                 % (send.seq, self.sender.name))
        sends = [send for send in sends if send.complete]

        # A clear cuts off every epoch of the sender up to its next rise of
        # ll_link_up, and every flit that left the sender before ENABLE was
        # set again. The sender can rise while the receiver is disabled when
        # the clear lands in a training, after the receiver's TRAIN reached
        # it. The assembly still takes the slot of the cycle after the access
        # phase, and a flit that slot completes is presented or dropped for
        # a hold as in any other cycle.
        clears = []
        for access in self.clears:
            if start <= access <= end:
                later = [epoch for cycle, epoch in self.rises if cycle > access]
                enabled = [cycle for cycle in self.enables if cycle > access]
                clears.append((access + 1, later[0] - 1 if later else self.epoch,
                               enabled[0] if enabled else end + 1))

        def cut(send, latency):
            for boundary, epoch, enabled in clears:
                if send.last + latency - 1 > boundary and (send.epoch <= epoch or send.cycles[0] <= enabled):
                    return boundary
            return None

        timed = [send for send in sends if send.epoch in known]
        entries = {}
        completions = {}
        flushes = {}
        for send in timed:
            latency = known[send.epoch]
            if send.last + latency - 1 < start:
                continue
            boundary = cut(send, latency)
            for slot_cycle in send.cycles:
                entry = slot_cycle + latency - 1
                if boundary is None or entry <= boundary:
                    entries.setdefault(entry, []).append(send)
            if boundary is None:
                completions.setdefault(send.last + latency - 1, []).append(send)
            elif send.cycles[0] + latency - 1 <= boundary:
                flushes.setdefault(boundary + 1, []).append(send)
            else:
                result.silent.append(send.seq)

        # the output register, cycle by cycle
        valid, seq, _, _ = self.rx[start]
        register = seq if valid else None
        marked = set()
        holds = {}
        expected_at = {}
        held_from = None
        mismatches = 0
        for cycle in range(start, end + 1):
            _, _, ready, _ = self.rx[cycle]
            if cycle > start:
                seen_valid, seen_seq, _, _ = self.rx[cycle]
                want = (register is not None, register)
                seen = (bool(seen_valid), seen_seq if seen_valid else None)
                if seen != want and mismatches < 6:
                    mismatches += 1
                    result.problems.append(
                        "cycle %d: port %s m_rx_valid %d with flit %s, model %d with flit %s"
                        % (cycle, self.receiver.name, seen[0], seen[1], want[0], want[1]))
            held = register is not None and not ready
            holds[cycle] = held
            if held and held_from is None:
                held_from = cycle
            if not held and held_from is not None:
                result.held.append((register if register is not None else -1, held_from, cycle - 1))
                held_from = None
            for send in entries.get(cycle, []):
                if held:
                    marked.add(id(send))
            incoming = None
            for send in completions.get(cycle, []):
                if id(send) in marked:
                    expected_at.setdefault(cycle, []).append((send.seq, "hold"))
                else:
                    incoming = send.seq
            for send in flushes.get(cycle, []):
                expected_at.setdefault(cycle, []).append((send.seq, "clear"))
            if register is not None and ready:
                register = None
            if incoming is not None:
                register = incoming
        if held_from is not None:
            result.held.append((register, held_from, end))

        # flits of an epoch whose latency is unknown, over every latency it can have
        span = sorted(known.values())
        low = (span[0] if span else 1) - LATENCY_MARGIN
        high = (span[-1] if span else 40) + LATENCY_MARGIN
        extra = 0
        for send in sends:
            if send.epoch in known or send.last + high - 1 < start or send.last + low - 1 > end:
                continue
            outcomes = set()
            late = False
            for latency in range(max(1, low), high + 1):
                boundary = cut(send, latency)
                if boundary is not None:
                    outcomes.add("clear" if send.cycles[0] + latency - 1 <= boundary else "silent")
                elif send.last + latency - 1 >= end:
                    # it would complete at the end of the window or later, past what we recorded
                    late = True
                    continue
                elif any(holds.get(slot_cycle + latency - 1, False) for slot_cycle in send.cycles):
                    outcomes.add("hold")
                else:
                    outcomes.add("presented")
            if late and outcomes <= {"presented", "silent"}:
                result.beyond.append(send.seq)
            elif late:
                result.undecided += 1
            elif outcomes == {"silent"}:
                result.silent.append(send.seq)
            elif outcomes <= {"clear", "hold"}:
                extra += 1
                result.drops.append((None, send.seq, outcomes.pop() if len(outcomes) == 1 else "clear or hold"))
            elif outcomes == {"presented"}:
                result.problems.append("flit %d of port %s (epoch %d, no latency known) was never presented"
                                       % (send.seq, self.sender.name, send.epoch))
            else:
                result.undecided += 1

        # drop pulses: each one after its drop, within DROP_GRACE cycles, and no more
        for cycle in sorted(expected_at):
            for seq, reason in expected_at[cycle]:
                result.drops.append((cycle, seq, reason))
        timed_total = sum(len(items) for items in expected_at.values())
        result.expected_drops = timed_total + extra
        expected_by = 0
        seen_by = 0
        window = []
        late_reported = False
        for cycle in range(start + 1, end + 1):
            expected_by += len(expected_at.get(cycle, ()))
            seen_by += self.rx[cycle][3]
            window.append(expected_by)
            due = window[-1 - DROP_GRACE] if len(window) > DROP_GRACE else 0
            if seen_by > expected_by + extra + result.undecided:
                result.problems.append("cycle %d: port %s pulsed ll_rx_drop %d times in the window, model %d by then"
                                       % (cycle, self.receiver.name, seen_by, expected_by + extra))
                break
            if seen_by < due and not late_reported:
                late_reported = True
                result.problems.append("cycle %d: port %s pulsed ll_rx_drop %d times, model %d dropped by cycle %d"
                                       % (cycle, self.receiver.name, seen_by, due, cycle - DROP_GRACE))
        result.seen_drops = seen_by
        result.pulses = [cycle for cycle in range(start + 1, end + 1) if self.rx[cycle][3]]
        if not result.expected_drops <= seen_by <= result.expected_drops + result.undecided:
            result.problems.append("port %s pulsed ll_rx_drop %d times from cycle %d to %d, model %d%s (%s)"
                                   % (self.receiver.name, seen_by, start + 1, end, result.expected_drops,
                                      " to %d" % (result.expected_drops + result.undecided) if result.undecided else "",
                                      describe_drops(result.drops)))
        return result


def describe_drops(drops):
    if not drops:
        return "no drop"
    return ", ".join("flit %d %s%s" % (seq, reason, "" if cycle is None else " at %d" % cycle)
                     for cycle, seq, reason in drops)
