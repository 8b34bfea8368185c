"""Cycle model of the Olivares-RPL link control, written from the interface
specification and the unit's description in the design description."""

DISABLED = 0
INIT = 1
RUNNING = 2

T_DATA = 1
T_ACK = 2
T_INIT = 3

MOD = 512
SEQ_MOD = 1024
MAX_REGION = 256


def region(value):
    """A peer size above the slot range counts as the whole range."""
    return MAX_REGION if value >= MAX_REGION else value


class LinkModel:
    def __init__(self, num_vc):
        self.num_vc = num_vc
        self.reset()

    def reset(self):
        n = self.num_vc
        self.state = DISABLED
        self.seen = False
        self.kept = False
        self.kept_used = False
        self.tl_up = 0
        self.flushed = 0
        self.ev_up = 0
        self.ev_refresh = 0
        self.qack = 0
        # cycles since the last INIT load, None before the first
        self.init_elapsed = None
        self.init_due = 0
        self.ret = None
        self.local_size = [0] * n
        self.peer_size = [0] * n
        self.used = [0] * n
        self.returned = [0] * n
        self.slot = [0] * n
        self.credit = [0] * n
        self.sent = [0] * n
        self.mark = [False] * n
        self.choice = 0
        self.choice_changed = False
        self.changed_turn = True
        self.changed_last = n - 1
        self.all_next = 0
        self.refresh_count = 0
        self.refresh_pending = 0
        self.ack_sent = 0
        self.dup = False
        self.ack_due = 0
        self.ack_count = 0
        self.idle_count = 0
        self.idle_armed = False

    # combinational views
    def flush(self, i):
        if self.state in (INIT, RUNNING) and not i["cfg_enable"]:
            return True
        return self.state == RUNNING and i["rx_init"] and not i["rx_init_seen"]

    def init_queued(self, i):
        return bool(i["out_valid"]) and i["out_type"] == T_INIT

    def in_flight(self, v):
        return (self.used[v] - self.returned[v]) % MOD

    def return_ok(self):
        if self.ret is None:
            return None
        vc, count = self.ret
        if vc >= self.num_vc:
            return False
        return (count - self.returned[vc]) % MOD <= self.in_flight(vc)

    def changed(self, i, v):
        return i["freed"][v] != self.sent[v] or self.mark[v]

    def owed(self, i):
        return (i["seq_ack"] != self.ack_sent or any(self.changed(i, v) for v in range(self.num_vc))
                or self.dup or i["nak_valid"] or self.refresh_pending)

    def outputs(self, i):
        running = self.state == RUNNING
        ok = self.return_ok()
        return {
            "state": self.state,
            "running": int(running),
            "rx_enable": int(running or (self.state == INIT and self.seen and not self.init_queued(i))),
            "flush": int(self.flush(i)),
            "peer_init_seen": int(self.seen),
            "local_size": list(self.local_size),
            "tx_credit": list(self.credit),
            "tx_slot": list(self.slot),
            "init_due": self.init_due,
            "ack_due": self.ack_due,
            "hdr_credit_valid": int(running),
            "hdr_credit_vc": self.choice,
            "hdr_credit_count": i["freed"][self.choice],
            "hdr_refresh": self.refresh_pending,
            "ll_quiesce_ack": int(self.qack and i["ll_quiesce_req"] and not i["tx_valid"]),
            "tl_up": self.tl_up,
            "tl_flushed": self.flushed,
            "ev_up": self.ev_up,
            "ev_flush": self.flushed,
            "ev_refresh": self.ev_refresh,
            "ev_credit_err": int(ok is False),
        }

    def next_vc(self, v):
        return (v + 1) % self.num_vc

    def step(self, i):
        n = self.num_vc
        flush = self.flush(i)
        peer_size = list(self.peer_size)
        ack_due = self.ack_due
        running = self.state == RUNNING
        hdr_load = i["tx_load"] and i["tx_load_type"] in (T_DATA, T_ACK)
        data_flit = i["tx_load"] and i["tx_load_type"] == T_DATA
        init_load = i["tx_load"] and i["tx_load_type"] == T_INIT
        link = i["ll_link_up"]
        owed = self.owed(i)
        changed = [self.changed(i, v) for v in range(n)]
        out_of_slots = any(self.in_flight(v) for v in range(n))

        # state, with a cause kept while our own INIT waits in the output register
        state = self.state
        going_running = False
        # an INIT loaded in this cycle counts as queued too
        queued = self.init_queued(i) or (i["tx_load"] and i["tx_load_type"] == T_INIT)
        cause = (i["rx_init"] and i["rx_init_seen"]) or i["rx_hdr_ok"] or (self.kept and link)
        kept = bool(self.state == INIT and i["cfg_enable"] and link and queued and cause)
        if self.state == DISABLED:
            if i["cfg_enable"] and i["cfg_split_ok"]:
                state = INIT
                self.local_size = [i["cfg_credit"][v] for v in range(n)]
        elif self.state == INIT:
            if not i["cfg_enable"]:
                state = DISABLED
            elif cause and not queued:
                state = RUNNING
                going_running = True
        elif self.state == RUNNING:
            if not i["cfg_enable"]:
                state = DISABLED
            elif i["rx_init"] and not i["rx_init_seen"]:
                state = INIT
        if i["rx_init"] and (self.state == INIT or (self.state == RUNNING and not i["rx_init_seen"])):
            self.peer_size = [region(i["rx_init_credit"][v]) for v in range(n)]
        seen = i["cfg_enable"] and self.state != DISABLED and (self.seen or i["rx_init"])

        # INIT interval
        if state == INIT and self.state != INIT:
            self.init_elapsed = None
        elif init_load:
            self.init_elapsed = 1
        elif self.init_elapsed is not None:
            self.init_elapsed += 1
        interval_done = self.init_elapsed is None or self.init_elapsed >= i["cfg_init_interval"]
        init_due = int(state == INIT and not kept and interval_done)

        # peer's credit returns and our own slots
        ok = self.return_ok()
        raised = False
        if flush:
            self.used = [0] * n
            self.returned = [0] * n
            self.slot = [0] * n
        else:
            if i["tx_data_load"]:
                v = i["tx_data_vc"]
                self.used[v] = (self.used[v] + 1) % MOD
                following = self.slot[v] + 1
                self.slot[v] = 0 if following == peer_size[v] else following % MAX_REGION
            if ok:
                vc, count = self.ret
                raised = count != self.returned[vc]
                self.returned[vc] = count
        self.ret = None
        if i["rx_hdr_ok"] and i["rx_credit_valid"] and not flush:
            self.ret = (i["rx_credit_vc"], i["rx_credit_count"])
        self.credit = [int(state == RUNNING and self.in_flight(v) < self.peer_size[v]) for v in range(n)]

        # credit return choice: a changed VC and the next of all VCs take turns
        if hdr_load:
            if self.choice_changed:
                self.changed_last = self.choice
                self.changed_turn = False
            else:
                self.all_next = self.next_vc(self.all_next)
                self.changed_turn = True
        if flush:
            self.changed_turn = True
            self.changed_last = n - 1
            self.all_next = 0
        order = [(self.changed_last + k) % n for k in range(1, n + 1)]
        candidates = [v for v in order if changed[v] and not (hdr_load and v == self.choice)]
        if self.changed_turn and candidates and not flush:
            choice = candidates[0]
            self.choice_changed = True
        else:
            choice = self.all_next
            self.choice_changed = False
        if hdr_load:
            self.sent[self.choice] = i["freed"][self.choice]
            self.mark[self.choice] = False
        if i["rx_hdr_ok"] and i["rx_refresh"]:
            self.mark = [True] * n
        if flush:
            self.sent = [0] * n
            self.mark = [False] * n
        self.choice = choice

        # refresh timer
        refresh_on = running and link and out_of_slots
        expire = False
        if flush or raised or not out_of_slots:
            self.refresh_count = 0
        elif refresh_on:
            if self.refresh_count + 1 >= i["cfg_refresh_timeout"]:
                expire = True
                self.refresh_count = 0
            else:
                self.refresh_count += 1
        pending = self.refresh_pending
        self.refresh_pending = int(not flush and (expire or (pending and not hdr_load)))
        self.ev_refresh = int(expire and not flush)

        # ACK timer
        timer_fire = False
        if flush or hdr_load:
            self.ack_count = 0
        elif running and owed:
            if self.ack_count + 1 >= i["cfg_ack_delay"]:
                timer_fire = True
            else:
                self.ack_count += 1

        # idle sender
        idle_fire = False
        if flush or data_flit:
            self.idle_count = 0
        elif running and link and self.idle_armed:
            if self.idle_count + 1 >= i["cfg_ack_delay"]:
                idle_fire = not i["replay_empty"]
            else:
                self.idle_count += 1

        now = (going_running or (running and i["rx_init"] and i["rx_init_seen"])
               or ((i["nak_valid"] or pending) and not hdr_load) or expire or timer_fire or idle_fire)
        self.ack_due = int(state == RUNNING and (now or (self.ack_due and not hdr_load)))
        if flush:
            self.ack_sent = 0
            self.dup = False
            self.idle_armed = False
        else:
            if hdr_load:
                self.ack_sent = i["seq_ack"]
            self.dup = bool(i["rx_dup"]) or (self.dup and not hdr_load)
            self.idle_armed = bool(data_flit) or (self.idle_armed and not idle_fire)

        # quiesce
        idle = (i["replay_empty"] and i["rxbuf_empty"] and not out_of_slots and not owed
                and not ack_due and not i["out_valid"] and not i["tx_taken"])
        self.qack = int(i["ll_quiesce_req"] and (self.state == DISABLED or (running and idle)))

        self.tl_up = int(state == RUNNING)
        self.flushed = int(flush and running)
        self.ev_up = int(going_running)
        self.init_due = init_due
        self.state = state
        self.seen = seen
        self.kept = kept
        self.kept_used = going_running and not ((i["rx_init"] and i["rx_init_seen"]) or i["rx_hdr_ok"])
        self.idle_fire = idle_fire
