"""Reference model of the sequence tracker, on unwrapped sequence numbers."""

SEQ_SPACE = 1024
WINDOW = 256
STEP = 8


class SeqModel:
    """Received set, acknowledgement, next unseen number, pending NAK range and
    NAK timer. Numbers are kept unwrapped (they never wrap at 1,024), so ranges
    merge with plain min and max, and only the ports see them modulo 1,024."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ack = 0
        self.unseen = 0
        self.received = set()
        self.pending = None
        self.timer_run = False
        self.timer_count = 0
        self.timer_seq = 0

    # numbers of the ports, unwrapped against the acknowledgement
    def distance(self, seq):
        return (seq - self.ack) % SEQ_SPACE

    def unwrap(self, seq):
        return self.ack + self.distance(seq)

    def seq_new(self, seq):
        dist = self.distance(seq)
        return dist < WINDOW and (self.ack + dist) not in self.received

    def seq_dup(self, seq):
        dist = self.distance(seq)
        return (dist < WINDOW and (self.ack + dist) in self.received) or dist >= 2 * WINDOW

    def timer_expire(self, link_up, timeout):
        return self.timer_run and link_up and self.timer_count >= timeout

    def moved_ack(self):
        moved = self.ack
        while moved - self.ack < STEP and moved in self.received:
            moved += 1
        return moved

    def nak_timeout(self, link_up, timeout):
        # nothing known missing after this cycle's advance: no repeat
        return self.timer_expire(link_up, timeout) and self.unseen > self.moved_ack()

    def outputs(self, inputs):
        """Port values in the cycle of these inputs."""
        pending = self.pending
        return {
            "seq_ack": self.ack % SEQ_SPACE,
            "nak_valid": int(pending is not None),
            "nak_seq": pending[0] % SEQ_SPACE if pending else None,
            "nak_len": pending[1] - pending[0] - 1 if pending else None,
            "seq_new": int(self.seq_new(inputs["rx_seq"])),
            "seq_dup": int(self.seq_dup(inputs["rx_seq"])),
            "ev_nak_timeout": int(self.nak_timeout(inputs["ll_link_up"], inputs["cfg_nak_timeout"])),
        }

    def step(self, inputs):
        """Clock edge. Returns a dict of what happened, for the bench's
        scenario counts."""
        seen = {"gap": 0, "coalesce": 0, "timeout": 0, "advance": 0, "wrap": 0}
        if not inputs["rst_n"] or inputs["flush"]:
            self.reset()
            return seen

        link_up = inputs["ll_link_up"]
        timeout = inputs["cfg_nak_timeout"]
        sent = inputs["tx_nak_sent"]
        rx_seq = inputs["rx_seq"]

        # acknowledgement over received numbers
        moved = self.ack
        while moved - self.ack < STEP and moved in self.received:
            moved += 1
        seen["advance"] = moved - self.ack
        seen["wrap"] = int(moved // SEQ_SPACE != self.ack // SEQ_SPACE)

        ranges = []
        if self.pending is not None and not sent:
            start = max(self.pending[0], moved)
            if self.pending[1] > start:
                ranges.append((start, self.pending[1]))

        fire = self.nak_timeout(link_up, timeout)
        if fire:
            ranges.append((moved, max(self.unseen, moved + 1)))
            seen["timeout"] = 1

        unseen = self.unseen
        if inputs["rx_write"]:
            assert self.seq_new(rx_seq), "bench drove rx_write for a number that is not new"
            number = self.unwrap(rx_seq)
            self.received.add(number)
            if number > self.unseen:
                ranges.append((self.unseen, number))
                seen["gap"] = number - self.unseen
            if number >= self.unseen:
                unseen = number + 1
        if inputs["rx_ack_flit"] and self.distance(rx_seq) <= WINDOW:
            number = self.unwrap(rx_seq)
            if number > self.unseen:
                ranges.append((self.unseen, number))
                seen["gap"] = number - self.unseen
                unseen = number
        if inputs["rx_bad"] and self.unseen - self.ack < WINDOW:
            ranges.append((self.unseen, self.unseen + 1))

        if seen["gap"] and self.pending is not None and not sent:
            seen["coalesce"] = 1

        # timer
        # the timer runs while a number is missing, until a reaches n
        reached = self.unseen <= moved
        if sent:
            self.timer_run = not reached
            self.timer_count = 0
        elif self.timer_expire(link_up, timeout) or reached:
            self.timer_run = False
        elif self.timer_run and link_up:
            self.timer_count += 1

        self.ack = moved
        self.received = {number for number in self.received if number >= moved}
        self.unseen = unseen
        if ranges:
            self.pending = (min(r[0] for r in ranges), max(r[1] for r in ranges))
            assert self.pending[0] >= self.ack, "model range behind the acknowledgement"
            assert self.pending[1] - self.pending[0] <= WINDOW, "model range too long"
        else:
            self.pending = None
        assert 0 <= self.unseen - self.ack <= WINDOW, "model next unseen out of reach"
        return seen
