"""Link-layer models and the flit scoreboard."""

from collections import deque


# cycles a drop report may come after the delivery of a later flit
DROP_REPORT_GRACE = 8


class CheckError(AssertionError):
    pass


class FlitScoreboard:
    """Order, completeness and drop accounting of one direction."""

    def __init__(self, name, codec):
        self.name = name
        self.codec = codec
        self.sent = deque()
        self.sent_total = 0
        self.delivered_total = 0
        self.drop_total = 0
        self.drop_credit = 0
        self.missing_total = 0
        self.drops_allowed = False
        self.drops_allowed_until = -1
        self.forgive_upto = -1
        self.silent_total = 0
        # drop reports owed for flits found missing, and the cycle they are due
        self.owed = 0
        self.owed_by = None
        self.errors = []
        self.trace = None

    def error(self, text):
        message = "%s: %s" % (self.name, text)
        self.errors.append(message)
        raise CheckError(message)

    def on_sent(self, seq, cycle):
        if self.trace:
            self.trace("%s sent %d" % (self.name, seq))
        self.sent.append((seq, cycle))
        self.sent_total += 1

    def allow_drops_until(self, cycle):
        self.drops_allowed_until = max(self.drops_allowed_until, cycle)

    def forgive_outstanding(self):
        """Flits sent so far may be lost without a report (a port was reset)."""
        if self.sent:
            self.forgive_upto = max(self.forgive_upto, self.sent[-1][0])

    def on_drop(self, cycle):
        if not self.drops_allowed and cycle > self.drops_allowed_until:
            self.error("flit drop reported at cycle %d where no drop is allowed" % cycle)
        self.drop_total += 1
        if self.owed:
            self.owed -= 1
            self.missing_total += 1
        else:
            self.drop_credit += 1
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
        skipped = 0
        while self.sent and self.sent[0][0] != seq:
            lost = self.sent.popleft()[0]
            if lost <= self.forgive_upto and not self.drop_credit:
                self.silent_total += 1
            elif lost <= self.forgive_upto:
                self.drop_credit -= 1
                self.missing_total += 1
            else:
                skipped += 1
        if not self.sent:
            self.error("cycle %d: flit %d delivered but never sent" % (cycle, seq))
        self.sent.popleft()
        if skipped:
            covered = min(skipped, self.drop_credit)
            self.drop_credit -= covered
            self.missing_total += covered
            if skipped > covered:
                # The order of a drop pulse and a later delivery is not
                # specified, so a report may follow within a few cycles.
                if not self.owed:
                    self.owed_by = cycle + DROP_REPORT_GRACE
                self.owed += skipped - covered
                self.owed_flits = (skipped, seq)
        self.delivered_total += 1
        if self.trace:
            self.trace("%s delivered %d" % (self.name, seq))

    def tick(self, cycle):
        if self.owed and cycle > self.owed_by:
            skipped, seq = self.owed_flits
            owed = self.owed
            self.owed = 0
            self.error(
                "cycle %d: %d flits before %d lost, %d of them without a drop report"
                % (cycle, skipped, seq, owed)
            )

    def outstanding(self):
        return len(self.sent) - self.drop_credit + self.owed

    def settle_forgiven(self):
        """Count forgiven flits at the head that will never arrive."""
        while self.sent and self.sent[0][0] <= self.forgive_upto:
            self.sent.popleft()
            if self.drop_credit:
                self.drop_credit -= 1
                self.missing_total += 1
            else:
                self.silent_total += 1

    def final_check(self):
        """Called once traffic has stopped and the link has drained."""
        self.settle_forgiven()
        if self.owed:
            self.error("%d flits lost without a drop report" % self.owed)
        if len(self.sent) != self.drop_credit:
            self.error(
                "%d flits sent, %d delivered, %d dropped: %d never delivered against %d unmatched drop reports"
                % (self.sent_total, self.delivered_total, self.drop_total, len(self.sent), self.drop_credit)
            )

    def summary(self):
        return "%s: sent %d, delivered %d, dropped %d, lost in a reset %d" % (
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
        if self.ready:
            self.held_data = None
            self.scoreboard.on_delivered(data, cycle)
        else:
            self.held_data = data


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
