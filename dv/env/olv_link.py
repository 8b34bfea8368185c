"""Link-layer models and the flit scoreboard."""

from collections import deque

from olv_const import NUM_LANES
from olv_model import drop_report_range


# cycles a drop report may come after the delivery of a later flit
DROP_REPORT_GRACE = 8


class CheckError(AssertionError):
    pass


class FaultWindow:
    """Flits sent up to the transmitter's training entry after a fault training at the receiver."""

    __slots__ = ("rx_fall", "tx_end")

    def __init__(self, rx_fall, tx_end=None):
        self.rx_fall = rx_fall
        self.tx_end = tx_end


class Gap:
    """Flits found missing at one delivery, with the drop reports matched to them."""

    __slots__ = ("missing", "delivered_at", "before", "reported", "reportable")

    def __init__(self, missing, delivered_at, before, reportable):
        self.missing = missing
        self.delivered_at = delivered_at
        self.before = before
        self.reported = 0
        self.reportable = reportable


class FlitScoreboard:
    """Order, completeness and drop accounting of one direction.

    Every flit is delivered once, in order and whole. A flit that is missing
    is either matched by one ll_rx_drop pulse, in order with the deliveries,
    or was sent in a fault window: from before the receiver's ll_link_up fell
    in a fault training up to the cycle the transmitter left L0 after it,
    together with the flit in progress that the transmitter completes then.
    Only a flit of which a chunk reached the receiver on a locked lane may be
    reported, and with exact set every such flit that is missing must be.
    Tests open a fault episode with drops_allowed; a receive hold only
    allows drop reports (drops_allowed_until).
    """

    def __init__(self, name, codec):
        self.name = name
        self.codec = codec
        self.sent = deque()
        self.sent_total = 0
        self.delivered_total = 0
        self.drop_total = 0
        self.credit = 0
        self.missing_total = 0
        self.drops_allowed = False
        self.drops_allowed_until = -1
        self.exact = False
        self.forgive_upto = -1
        self.silent_total = 0
        self.gaps = deque()
        self.windows = []
        self.tx_up = False
        self.tx_fall = None
        self.in_progress_open = False
        # chunk value to flit, for the flits not yet delivered
        self.chunk_owner = {}
        self.arrived = set()
        self.errors = []
        self.trace = None

    def error(self, text):
        message = "%s: %s" % (self.name, text)
        self.errors.append(message)
        raise CheckError(message)

    # stimulus and link events

    def on_sent(self, seq, cycle):
        if self.trace:
            self.trace("%s sent %d" % (self.name, seq))
        self.sent.append((seq, cycle))
        self.sent_total += 1
        # The transmitter may take the flit in progress with ll_link_up low,
        # a few cycles after its fall, and it goes the way of the flits before.
        if self.in_progress_open:
            self.in_progress_open = False
            for window in self.windows:
                if window.tx_end == self.tx_fall:
                    window.tx_end = cycle
        flit = self.codec.make(seq)
        for index in range(NUM_LANES):
            self.chunk_owner[self.codec.chunk(flit, index)] = seq

    def _forget(self, seq):
        flit = self.codec.make(seq)
        for index in range(NUM_LANES):
            chunk = self.codec.chunk(flit, index)
            if self.chunk_owner.get(chunk) == seq:
                del self.chunk_owner[chunk]
        self.arrived.discard(seq)

    def on_chunks(self, words):
        """Data words that reached the receiver on locked lanes."""
        for word in words:
            seq = self.chunk_owner.get(word)
            if seq is not None:
                self.arrived.add(seq)

    def allow_drops_until(self, cycle):
        self.drops_allowed_until = max(self.drops_allowed_until, cycle)

    def forgive_outstanding(self):
        """Flits sent so far may be lost without a report (a port was reset)."""
        if self.sent:
            self.forgive_upto = max(self.forgive_upto, self.sent[-1][0])

    def on_tx_link(self, up, cycle):
        """ll_link_up of the transmitting port changed."""
        self.tx_up = bool(up)
        self.in_progress_open = not up
        if up:
            return
        self.tx_fall = cycle
        for window in self.windows:
            if window.tx_end is None:
                window.tx_end = cycle

    def on_rx_link(self, up, cycle):
        """ll_link_up of the receiving port changed; a fall in a fault episode opens a window."""
        if up or not self.drops_allowed:
            return
        # a transmitter that already left L0 sent its last flit before it fell
        end = None if self.tx_up else self.tx_fall
        self.windows.append(FaultWindow(cycle, end))
        if self.trace:
            self.trace("%s fault window from receiver fall at %d, transmitter end %s" % (self.name, cycle, end))

    def excused(self, seq, sent_at, delivered_at, now):
        """A flit that may be lost without a report."""
        if seq <= self.forgive_upto:
            return True
        for window in self.windows:
            if delivered_at is not None and delivered_at <= window.rx_fall:
                continue
            end = window.tx_end if window.tx_end is not None else now
            if sent_at <= end:
                return True
        return False

    # receive events

    def on_drop(self, cycle):
        if not self.drops_allowed and cycle > self.drops_allowed_until:
            self.error("flit drop reported at cycle %d where no drop is allowed" % cycle)
        self.drop_total += 1
        for gap in self.gaps:
            if gap.reported < gap.reportable:
                gap.reported += 1
                break
        else:
            self.credit += 1
        if self.trace:
            self.trace("%s drop reported" % self.name)

    def on_delivered(self, flit, cycle):
        seq = self.codec.check(flit)
        if seq is None:
            self.error(
                "cycle %d: malformed flit (sequence field %d): partial, spliced or corrupted, %s"
                % (cycle, self.codec.seq_of(flit), self.codec.describe(flit))
            )
        if not self.sent:
            self.error("cycle %d: flit %d delivered but nothing is outstanding" % (cycle, seq))
        expected = self.sent[0][0]
        if seq < expected:
            self.error(
                "cycle %d: flit %d delivered again or out of order, expected %d" % (cycle, seq, expected)
            )
        missing = []
        while self.sent and self.sent[0][0] != seq:
            missing.append(self.sent.popleft())
        if not self.sent:
            self.error("cycle %d: flit %d delivered but never sent" % (cycle, seq))
        self.sent.popleft()
        arrived = {lost for lost, _ in missing if lost in self.arrived}
        reportable = len(arrived)
        for lost, _ in missing:
            self._forget(lost)
        self._forget(seq)
        # reports since the previous delivery belong to the flits missing before this one
        _, most = drop_report_range(len(missing), reportable, len(missing), False)
        if self.credit > most:
            unseen = [lost for lost, _ in missing if lost not in arrived]
            self.error(
                "cycle %d: %d drop reports before flit %d, but %d flits missing and %d of them with a chunk received"
                " (none of flits %s)" % (cycle, self.credit, seq, len(missing), reportable, unseen[:8])
            )
        if missing:
            gap = Gap(missing, cycle, seq, reportable)
            gap.reported = self.credit
            self.gaps.append(gap)
        self.credit = 0
        self.delivered_total += 1
        if self.trace:
            self.trace("%s delivered %d" % (self.name, seq))

    def tick(self, cycle, final=False):
        """Close the gaps whose reports are due."""
        while self.gaps and (final or cycle > self.gaps[0].delivered_at + DROP_REPORT_GRACE):
            self._close(self.gaps.popleft(), cycle)

    def _close(self, gap, cycle):
        silent = len(gap.missing) - gap.reported
        unexcused = [seq for seq, sent_at in gap.missing if not self.excused(seq, sent_at, gap.delivered_at, cycle)]
        self.missing_total += gap.reported
        self.silent_total += silent
        low, _ = drop_report_range(len(gap.missing), gap.reportable, len(gap.missing) - len(unexcused), self.exact)
        if gap.reported >= low:
            return
        if silent > len(gap.missing) - len(unexcused):
            self.error(
                "cycle %d: %d flits before %d lost (%d to %d), %d reported, and %d of them outside any fault window"
                % (cycle, len(gap.missing), gap.before, gap.missing[0][0], gap.missing[-1][0],
                   gap.reported, len(unexcused))
            )
        else:
            self.error(
                "cycle %d: %d flits before %d lost (%d to %d), %d with a chunk received, but %d reported"
                % (cycle, len(gap.missing), gap.before, gap.missing[0][0], gap.missing[-1][0],
                   gap.reportable, gap.reported)
            )

    @property
    def owed(self):
        return len(self.gaps)

    def tail_excused(self, now):
        return sum(1 for seq, sent_at in self.sent if self.excused(seq, sent_at, None, now))

    def outstanding(self, now=None):
        """Flits not yet delivered that must still arrive or be reported."""
        if now is None:
            now = 1 << 62
        need = len(self.sent) - self.tail_excused(now)
        return max(0, need - self.credit)

    def final_check(self, cycle=None):
        """Called once traffic has stopped and the link has drained."""
        if cycle is None:
            cycle = 1 << 62
        self.tick(cycle, final=True)
        tail = len(self.sent)
        excused = self.tail_excused(cycle)
        reportable = sum(1 for seq, _ in self.sent if seq in self.arrived)
        if self.credit > reportable:
            self.error(
                "%d drop reports after the last delivery, but %d flits missing and %d of them with a chunk received"
                % (self.credit, tail, reportable)
            )
        if self.exact and self.credit != reportable:
            self.error(
                "%d flits never delivered, %d with a chunk received, but %d reported" % (tail, reportable, self.credit)
            )
        if tail - self.credit > excused:
            self.error(
                "%d flits sent, %d delivered, %d dropped: %d never delivered, %d of them reported and %d in a fault window"
                % (self.sent_total, self.delivered_total, self.drop_total, tail, self.credit, excused)
            )
        self.missing_total += self.credit
        self.silent_total += tail - self.credit
        self.credit = 0
        self.sent.clear()
        self.chunk_owner.clear()
        self.arrived.clear()

    def summary(self):
        return "%s: sent %d, delivered %d, dropped and reported %d, lost in a fault window or reset %d" % (
            self.name,
            self.sent_total,
            self.delivered_total,
            self.drop_total,
            self.silent_total,
        )


class FlitSource:
    """Transmit side of a link layer: presents numbered flits under valid/ready."""

    def __init__(self, name, codec, scoreboard, rng):
        self.name = name
        self.codec = codec
        self.scoreboard = scoreboard
        self.rng = rng
        self.next_seq = 0
        self.valid = False
        self.data = 0
        self.rate = 0.0
        self.limit = None
        self.taken_total = 0
        self.present_cycle = None
        self.last_taken_cycle = None

    def set_rate(self, rate, limit=None):
        self.rate = rate
        self.limit = limit

    def present_at(self, cycle):
        """Present one flit in exactly this cycle, whatever the rate."""
        self.present_cycle = cycle

    def want_new(self):
        if self.rate <= 0.0:
            return False
        if self.limit is not None and self.taken_total >= self.limit:
            return False
        return self.rate >= 1.0 or self.rng.random() < self.rate

    def drive(self, cycle, quiesced):
        """Valid and data for the coming edge."""
        if not self.valid and self.present_cycle == cycle:
            self.present_cycle = None
            self.valid = True
            self.data = self.codec.make(self.next_seq)
        if not self.valid and not quiesced and self.want_new():
            self.valid = True
            self.data = self.codec.make(self.next_seq)
        return self.valid, self.data

    def sample(self, ready, cycle):
        """Called with s_tx_ready as sampled at the edge; True when a flit was taken."""
        if self.valid and ready:
            self.scoreboard.on_sent(self.next_seq, cycle)
            self.next_seq += 1
            self.taken_total += 1
            self.last_taken_cycle = cycle
            self.valid = False
            return True
        return False


class FlitSink:
    """Receive side of a link layer; m_rx_ready is high except during holds."""

    def __init__(self, name, scoreboard):
        self.name = name
        self.scoreboard = scoreboard
        self.hold_left = 0
        self.ready = True
        self.held_data = None

    def hold(self, cycles):
        self.hold_left = cycles

    def release(self):
        """m_rx_ready high again from the next cycle."""
        self.hold_left = 0

    def drive(self):
        if self.hold_left > 0:
            self.hold_left -= 1
            self.ready = False
        else:
            self.ready = True
        return self.ready

    def sample(self, valid, data_reader, drop, cycle):
        if drop:
            self.scoreboard.on_drop(cycle)
        if not valid:
            if self.held_data is not None:
                self.scoreboard.error("cycle %d: m_rx_valid fell while a flit was held" % cycle)
            return
        data = data_reader()
        if self.held_data is not None and data != self.held_data:
            self.scoreboard.error("cycle %d: held receive flit changed" % cycle)
        # A held flit counts from its first cycle on m_rx_data, so the drops
        # reported during the hold follow it in order.
        if self.held_data is None:
            self.scoreboard.on_delivered(data, cycle)
        self.held_data = None if self.ready else data


class QuiesceAgent:
    """Link-layer side of the quiesce handshake.

    Modes: normal acknowledges once no flit is held and every flit sent has
    reached the far end; never does not acknowledge; withdraw acknowledges and
    then drops the acknowledgement after withdraw_after cycles.
    """

    def __init__(self, name, source, scoreboard):
        self.name = name
        self.source = source
        self.scoreboard = scoreboard
        self.mode = "normal"
        self.withdraw_after = 4
        self.ack = False
        self.ack_cycles = 0
        self.withdrawn = False
        self.ack_count = 0
        self.ack_delay = 0
        self.request_cycles = 0

    def idle(self):
        return not self.source.valid and self.scoreboard.outstanding() == 0

    def drive(self, request):
        if not request:
            self.ack = False
            self.ack_cycles = 0
            self.withdrawn = False
            self.request_cycles = 0
            return False
        self.request_cycles += 1
        if self.mode == "never":
            self.ack = False
        elif self.ack:
            self.ack_cycles += 1
            if self.mode == "withdraw" and self.ack_cycles >= self.withdraw_after:
                self.ack = False
                self.withdrawn = True
        elif not self.withdrawn and self.request_cycles > self.ack_delay and self.idle():
            self.ack = True
            self.ack_cycles = 0
            self.ack_count += 1
        return self.ack
