"""Transaction-level reference model of one Olivares-RPL port: layer state, tl_up and registers."""

from collections import deque

from rpl_flit import T_ACK, T_DATA, T_INIT, T_NONE

DISABLED = 0
INIT = 1
RUNNING = 2
STATE_NAME = {DISABLED: "DISABLED", INIT: "INIT", RUNNING: "RUNNING"}

ID_VALUE = 0x52500101

REG_ID = 0x000
REG_CAP = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x010
REG_IRQ_STATUS = 0x014
REG_IRQ_ENABLE = 0x018
REG_CREDIT0 = 0x020
REG_ACK_DELAY = 0x030
REG_REPLAY_TIMEOUT = 0x034
REG_NAK_TIMEOUT = 0x038
REG_REFRESH_TIMEOUT = 0x03C
REG_INIT_INTERVAL = 0x040
REG_RETRY_LIMIT = 0x044
REG_CNT_CRC = 0x080
REG_CNT_DROP = 0x084
REG_CNT_DUP = 0x088
REG_CNT_NAK_TX = 0x08C
REG_CNT_NAK_RX = 0x090
REG_CNT_REPLAY = 0x094
REG_CNT_REPLAY_TIMER = 0x098
REG_CNT_PROTO = 0x09C
REG_CNT_FLUSH = 0x0A0
REG_CNT_RETRAIN = 0x0A4
REG_CNT_NAK_TIMEOUT = 0x0A8
REG_CNT_REFRESH = 0x0AC

COUNTERS = {
    REG_CNT_CRC: "CNT_CRC", REG_CNT_DROP: "CNT_DROP", REG_CNT_DUP: "CNT_DUP", REG_CNT_NAK_TX: "CNT_NAK_TX",
    REG_CNT_NAK_RX: "CNT_NAK_RX", REG_CNT_REPLAY: "CNT_REPLAY", REG_CNT_REPLAY_TIMER: "CNT_REPLAY_TIMER",
    REG_CNT_PROTO: "CNT_PROTO", REG_CNT_FLUSH: "CNT_FLUSH", REG_CNT_RETRAIN: "CNT_RETRAIN",
    REG_CNT_NAK_TIMEOUT: "CNT_NAK_TIMEOUT", REG_CNT_REFRESH: "CNT_REFRESH",
}
# counters the model follows exactly; the others it only records
EXACT_COUNTERS = ("CNT_CRC", "CNT_DROP", "CNT_PROTO", "CNT_FLUSH", "CNT_RETRAIN")

# timer registers: (reset value, mask)
TIMERS = {
    REG_ACK_DELAY: (16, 0xFF),
    REG_REPLAY_TIMEOUT: (1024, 0xFFFF),
    REG_NAK_TIMEOUT: (256, 0xFFFF),
    REG_REFRESH_TIMEOUT: (2048, 0xFFFF),
    REG_INIT_INTERVAL: (64, 0xFFFF),
    REG_RETRY_LIMIT: (3, 0xF),
}

IRQ_UP = 0
IRQ_FLUSH = 1
IRQ_CRC = 2
IRQ_DROP = 3
IRQ_PROTO = 4
IRQ_RETRY = 5
IRQ_SPLIT = 6
IRQ_REPLAY_TIMER = 7
# bits whose every event the model sees; bit 7 depends on timing inside the layer
IRQ_EXACT = 0x7F


# The specification gives no cycle for an event to reach IRQ_STATUS, irq and
# the counters, so a read or irq may show the state of up to this many
# cycles before.
EVENT_LAG = 2


# A write to CTRL or CREDIT lands in the register at the end of its access
# cycle, and the layer acts on it in the cycle after, so a flush from
# clearing ENABLE shows on tl_flushed two cycles after the access.


class PortModel:
    """Predicts tl_up, tl_flushed, irq and register reads of one port.

    The bench feeds it, cycle by cycle, what the port saw at its inputs (the
    APB access, the flit it took from s_flit, ll_rx_drop, reset) and the
    events it can't predict but can count (ll_retrain_req pulses, reads of
    counters it does not follow). Predictions for a cycle are compared
    before that cycle's events are applied, as the layer's registers change
    only at the clock edge that ends the cycle.
    """

    def __init__(self, name, num_vc, replay_depth, rx_depth):
        self.name = name
        self.num_vc = num_vc
        self.replay_depth = replay_depth
        self.rx_depth = rx_depth
        self.errors = []
        self.log = []
        self.reset()

    def reset(self):
        self.state = DISABLED
        self.seen = False
        self.enable = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.credit_regs = [self.rx_depth // self.num_vc if vc < self.num_vc else 0 for vc in range(4)]
        self.regions = None
        self.peer_credits = None
        self.timers = {address: value for address, (value, _) in TIMERS.items()}
        self.counters = {name: 0 for name in COUNTERS.values()}
        self.flush_due = False
        self.kept = None
        self.running_cycle = None
        self.init_queued = False
        self.link_up = 0
        self.in_reset = True
        self.unknown_counters = set()
        self.counter_before = dict(self.counters)
        self.history = deque([(0, dict(self.counters))], maxlen=EVENT_LAG + 1)

    # prediction of outputs in the current cycle

    def tl_up(self):
        return int(self.state == RUNNING)

    def irq_predictable(self):
        return not (self.irq_enable >> IRQ_REPLAY_TIMER) & 1

    def observe(self, init_queued, link_up, fresh_init=False, cycle=None):
        """Whether an own INIT is on m_flit now, and ll_link_up, before the outputs are judged."""
        self.init_queued = init_queued
        if fresh_init and self.state == RUNNING and self.running_cycle is not None and cycle == self.running_cycle + 1:
            # An INIT that entered the output register in the cycle of the
            # cause counts as queued, so the cause was kept.
            self.state = INIT
            self.kept = self.running_cycle
            self.running_cycle = None
            if not self.up_before:
                self.irq_status &= ~(1 << IRQ_UP)
            self.log.append((self.kept, "cause kept behind an INIT loaded with it"))
        if self.link_up and not link_up and self.kept is not None:
            self.log.append((self.kept, "kept cause dropped"))
            self.kept = None
        self.link_up = link_up

    def check_outputs(self, cycle, tl_up, tl_flushed, irq):
        if self.in_reset:
            return
        if tl_up and self.kept is not None and not self.init_queued and self.state == INIT:
            # The kept cause may act in the cycle the INIT is taken or in the
            # one after. The model takes the later, so an earlier rise is
            # accepted here once no INIT is left in the output register.
            self.irq_status |= self.go_running(cycle)
            self.history.append((self.irq_status, dict(self.counters)))
        if tl_up != self.tl_up():
            self.fail(cycle, "tl_up %d, model %s" % (tl_up, STATE_NAME[self.state]))
        if tl_flushed != int(self.flush_due):
            self.fail(cycle, "tl_flushed %d, model expects %d" % (tl_flushed, int(self.flush_due)))
        if self.irq_predictable():
            allowed = {int(bool(status & self.irq_enable)) for status, _ in self.history}
            if irq not in allowed:
                self.fail(cycle, "irq %d, model IRQ_STATUS 0x%02x IRQ_ENABLE 0x%02x"
                          % (irq, self.irq_status, self.irq_enable))

    def expected_read(self, address):
        """(value, mask) that a read of address must match, or None to take any value."""
        address &= 0xFFC
        if address == REG_ID:
            return ID_VALUE, 0xFFFFFFFF
        if address == REG_CAP:
            return self.num_vc | self.replay_depth << 4 | self.rx_depth << 16, 0xFFFFFFFF
        if address == REG_CTRL:
            return self.enable, 0xFFFFFFFF
        if address == REG_STATUS:
            return self.state | int(self.split_error()) << 5, 0x23
        if address == REG_IRQ_STATUS:
            return [status for status, _ in self.history], IRQ_EXACT | 0xFFFFFF00
        if address == REG_IRQ_ENABLE:
            return self.irq_enable, 0xFFFFFFFF
        if REG_CREDIT0 <= address <= REG_CREDIT0 + 12:
            return self.credit_regs[(address - REG_CREDIT0) // 4], 0xFFFFFFFF
        if address in TIMERS:
            return self.timers[address], 0xFFFFFFFF
        if address in COUNTERS:
            name = COUNTERS[address]
            if name in EXACT_COUNTERS and name not in self.unknown_counters:
                return [counters[name] for _, counters in self.history], 0xFFFFFFFF
            return 0, 0xFFFF0000
        return None

    def mapped(self, address):
        address &= 0xFFC
        return (address in (REG_ID, REG_CAP, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE)
                or REG_CREDIT0 <= address <= REG_CREDIT0 + 12 or address in TIMERS or address in COUNTERS)

    def check_read(self, cycle, address, data, slverr):
        if self.in_reset:
            return
        if slverr != int(not self.mapped(address)):
            self.fail(cycle, "pslverr %d for a read of 0x%03x" % (slverr, address))
            return
        if slverr:
            return
        expected = self.expected_read(address)
        if expected is None:
            return
        values, mask = expected
        if not isinstance(values, list):
            values = [values]
        if all((data ^ value) & mask for value in values):
            self.fail(cycle, "read of 0x%03x gave 0x%08x, model %s (mask 0x%08x)"
                      % (address, data, " or ".join("0x%08x" % value for value in values), mask))

    # events of the current cycle, applied at its closing edge

    def step(self, cycle, reset, apb_write, flit, drop, retrain_req):
        """apb_write is (address, data) or None; flit is a decoded Flit taken from s_flit or None."""
        self.flush_due = False
        if reset:
            self.reset()
            return
        self.in_reset = False
        self.counter_before = dict(self.counters)
        events = 0
        cleared = {}
        if retrain_req:
            self.count("CNT_RETRAIN")
            events |= 1 << IRQ_RETRY
        if drop and self.state != DISABLED:
            self.count("CNT_DROP")
            events |= 1 << IRQ_DROP
        elif drop:
            # a drop report to a disabled layer: its count is left open
            self.unknown_counters.add("CNT_DROP")
        if flit is not None and self.state != DISABLED:
            events |= self.receive(cycle, flit)
        if self.kept is not None and not self.init_queued and self.state == INIT:
            events |= self.go_running(cycle)
        events |= self.follow_enable(cycle)
        if apb_write is not None:
            address, data = apb_write
            events |= self.write(cycle, address & 0xFFC, data, cleared)
        for name, value in cleared.items():
            self.counters[name] = value
        self.irq_status |= events
        self.history.append((self.irq_status, dict(self.counters)))

    def count(self, name):
        self.counters[name] = min(self.counters[name] + 1, 0xFFFF)

    def receive(self, cycle, flit):
        if not flit.good:
            self.count("CNT_CRC")
            return 1 << IRQ_CRC
        if flit.kind == T_NONE:
            self.count("CNT_PROTO")
            return 1 << IRQ_PROTO
        if flit.kind == T_INIT:
            if self.state == INIT:
                self.peer_credits = flit.credits
                self.seen = True
                if flit.seen:
                    return self.go_running(cycle)
            elif not flit.seen:
                self.peer_credits = flit.credits
                self.seen = True
                self.flush(cycle, reported=True)
                self.state = INIT
                return 1 << IRQ_FLUSH
            return 0
        if self.state == INIT and self.seen and flit.kind in (T_DATA, T_ACK):
            return self.go_running(cycle)
        return 0

    def go_running(self, cycle):
        """Goes RUNNING at the end of this cycle, unless an own INIT still waits on m_flit."""
        if self.init_queued:
            if self.kept is None:
                self.kept = cycle
                self.log.append((cycle, "cause kept"))
            return 0
        self.kept = None
        self.state = RUNNING
        self.running_cycle = cycle
        self.up_before = bool(self.irq_status >> IRQ_UP & 1)
        self.log.append((cycle, "running"))
        return 1 << IRQ_UP

    def flush(self, cycle, reported):
        self.log.append((cycle, "flush" if reported else "silent flush"))
        if reported:
            self.flush_due = True
            self.count("CNT_FLUSH")

    def split_ok(self):
        return sum(self.credit_regs[:self.num_vc]) <= self.rx_depth

    def split_error(self):
        return bool(self.enable) and not self.split_ok() and self.state == DISABLED

    def follow_enable(self, cycle):
        """The layer acts on the register values that landed before this cycle."""
        if self.enable and self.state == DISABLED and self.split_ok():
            self.state = INIT
            self.seen = False
            self.kept = None
            self.regions = list(self.credit_regs[:self.num_vc])
            self.log.append((cycle, "init"))
        elif not self.enable and self.state != DISABLED:
            reported = self.state == RUNNING
            self.flush(cycle, reported)
            self.state = DISABLED
            self.seen = False
            self.kept = None
            if reported:
                return 1 << IRQ_FLUSH
        return 0

    def write(self, cycle, address, data, cleared):
        events = 0
        if address == REG_CTRL:
            self.enable = data & 1
            if self.enable and not self.split_ok():
                events |= 1 << IRQ_SPLIT
        elif address == REG_IRQ_STATUS:
            self.irq_status &= ~data & 0xFF
        elif address == REG_IRQ_ENABLE:
            self.irq_enable = data & 0xFF
        elif REG_CREDIT0 <= address <= REG_CREDIT0 + 12:
            vc = (address - REG_CREDIT0) // 4
            if vc < self.num_vc:
                self.credit_regs[vc] = data & 0x1FF
        elif address in TIMERS:
            self.timers[address] = data & TIMERS[address][1]
        elif address in COUNTERS:
            # an increment in the same cycle leaves 1
            name = COUNTERS[address]
            cleared[name] = int(self.counters[name] != self.counter_before[name])
        return events

    def fail(self, cycle, text):
        self.errors.append("cycle %d: port %s: %s" % (cycle, self.name, text))
