"""A training requested at port B while B's receiver follows port A out of L0s."""

import cocotb

from olv_const import (
    BT_FTS,
    CMD_RETRAIN,
    CTRL_L0S_EN,
    IRQ_DROP,
    LANES_OF_WIDTH,
    REG_CMD,
    REG_CNT_DROP,
    REG_CNT_RETRAIN,
    REG_IRQ_STATUS,
    WIDTH_NAME,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_flows import (
    FULL,
    bring_up,
    entry_bound,
    exit_timeouts,
    in_l0s,
    l0s_possible,
    make_pair,
    negotiation_bound,
    set_transmit_width,
    settle_and_compare,
    training_bound,
)
from olv_link import CheckError

FLITS = 4
# ll_retrain_req is held high this long
PULSE = 3


class ExitWatch:
    """What happens around one L0s exit of port A: its FTS run and flits, B's locked FTS, and both trainings."""

    def __init__(self, bench, lanes):
        self.bench = bench
        self.active = (1 << lanes) - 1
        self.present = None
        self.fts_start = None
        self.first_flit = None
        self.taken = []
        self.falls = {}
        self.locked_fts = 0
        self.fts_done = None
        self.on_fall = {}
        bench.hooks.append(self.watch)

    def close(self):
        if self.watch in self.bench.hooks:
            self.bench.hooks.remove(self.watch)

    def watch(self, cycle):
        bench = self.bench
        a, b = bench.a, bench.b
        if self.present is None or cycle < self.present:
            return
        lane0 = None if a.tx_eidle & 1 else ("data" if not a.tx_ctrl & 1 else a.tx_word & 0xFF)
        if self.fts_start is None and lane0 == BT_FTS:
            self.fts_start = cycle
        if self.fts_start is not None and self.first_flit is None and lane0 == "data":
            self.first_flit = cycle
        if a.tx_ready and a.valid_now:
            self.taken.append(cycle)
        for port in bench.ports:
            if port.name not in self.falls and not port.link_up:
                self.falls[port.name] = cycle
                if port.name in self.on_fall:
                    self.on_fall[port.name]()

        # B's pins in the next cycle
        if self.fts_done is None:
            lanes = b.next_rx_ctrl & b.next_rx_lock & self.active
            for lane in range(8):
                if lanes >> lane & 1 and (b.next_rx_data >> (lane * bench.lane_w)) & 0xFF == BT_FTS:
                    self.locked_fts |= 1 << lane
            if self.locked_fts == self.active:
                self.fts_done = cycle + 1

    def before_training(self):
        """A's flits taken before port A left L0."""
        fall = self.falls.get("A")
        return [cycle for cycle in self.taken if fall is None or cycle <= fall]

    def following_at_entry(self):
        """B entered training no later than its last active lane delivered its first FTS while locked."""
        fall = self.falls.get("B")
        return fall is not None and (self.fts_done is None or fall <= self.fts_done)


async def prepare(dut, width, variant, b_l0s):
    bench, model = await make_pair(dut, timeouts=exit_timeouts(12), variant=variant)
    # lock is reported 3 cycles after phy_rx_eidle falls
    bench.phy_config.relock_time = (4, 4)
    if not l0s_possible(bench, bench.a) or (b_l0s and not l0s_possible(bench, bench.b)):
        raise CheckError("these cases need L0s at both ends")
    a, b = bench.a, bench.b
    await bring_up(bench, model)
    await bench.set_ctrl(a, a.ctrl | CTRL_L0S_EN)
    if b_l0s:
        await bench.set_ctrl(b, b.ctrl | CTRL_L0S_EN)
    if width != WIDTH_X8:
        await set_transmit_width(bench, model, width)
    for port in bench.ports:
        port.source.set_rate(0.0)
    return bench, model


async def wait_both_in_l0s(bench, model, ports):
    for port in ports:
        await bench.wait_until(lambda: in_l0s(bench, model, port), entry_bound(bench) + 400,
                               "port %s in L0s" % port.name)
    status = await bench.status(bench.b)
    if bench.a in ports and not status["rx_follow_l0s"]:
        raise CheckError("port B does not show that it follows port A in L0s")


async def calibrate(bench, model):
    """Cycles from a flit presented at port A in L0s to A's first FTS on the lanes."""
    a = bench.a
    await wait_both_in_l0s(bench, model, [a])
    watch = ExitWatch(bench, 8)
    watch.present = bench.cycle + 4
    a.source.present_at(watch.present)
    await bench.wait_until(lambda: watch.first_flit is not None, 400, "port A out of L0s")
    watch.close()
    delay = watch.fts_start - watch.present
    bench.log.info("port A: first FTS %d cycles after the flit was presented, P0s exit latency %d",
                   delay, bench.phy_config.p0s_exit_latency)
    await bench.cycles(50)
    return delay


async def counters(bench):
    return {port.name: await bench.read(port, REG_CNT_RETRAIN) for port in bench.ports}


def describe(watch, label):
    return (
        "%s: flits presented %s, first FTS %s, first flit %s, B's lanes all with a locked FTS by %s, "
        "B left L0 at %s (following %s), A at %s, %d flits taken before A left L0"
        % (label, watch.present, watch.fts_start, watch.first_flit, watch.fts_done, watch.falls.get("B"),
           watch.following_at_entry(), watch.falls.get("A"), len(watch.before_training()))
    )


async def after_exit(bench, model, watch, label, retrains, fault=False):
    """Both ends train once and come back, and every flit of A reaches B, with no drop reported unless fault."""
    try:
        await returned(bench, model, watch, label, retrains, fault)
    finally:
        watch.close()
        bench.log.info(describe(watch, label))
    return watch.following_at_entry() and bool(watch.before_training())


async def returned(bench, model, watch, label, retrains, fault):
    a, b = bench.a, bench.b
    await bench.wait_until(lambda: "A" in watch.falls and "B" in watch.falls, 400 + bench.timeouts.exit_timeout,
                           "%s: both ports leaving L0" % label)
    model.train()
    await bench.wait_link_up(training_bound(bench) + bench.timeouts.exit_timeout)
    for port in bench.ports:
        took = port.link_up_rise - watch.falls[port.name]
        if took > training_bound(bench, port):
            raise CheckError("%s: port %s trained for %d cycles, bound %d" % (label, port.name, took,
                                                                              training_bound(bench, port)))
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=50)
    await bench.wait_until(lambda: not a.source.valid and a.source.taken_total >= a.source.limit, 400,
                           "%s: port A's flits taken" % label)
    await bench.wait_until(lambda: a.scoreboard.outstanding(bench.cycle) == 0, 400,
                           "%s: port A's flits delivered at B" % label)
    if fault:
        await bench.check_drop_counters()
    else:
        drops = await bench.read(b, REG_CNT_DROP)
        irq = await bench.read(b, REG_IRQ_STATUS)
        if drops or irq & IRQ_DROP:
            raise CheckError("%s: port B CNT_DROP %d, IRQ_STATUS 0x%03x" % (label, drops, irq))
    now = await counters(bench)
    for port in bench.ports:
        if now[port.name] != retrains[port.name] + 1:
            raise CheckError("%s: port %s CNT_RETRAIN went from %d to %d" % (label, port.name, retrains[port.name],
                                                                           now[port.name]))


def request(bench, how, cycle):
    """A retraining request at port B in exactly this cycle (a write counts from its access phase)."""
    b = bench.b
    if how == "ll_retrain_req":
        bench.at(cycle, lambda: setattr(b, "retrain_level", 1))
        bench.at(cycle + PULSE, lambda: setattr(b, "retrain_level", 0))
    else:
        bench.write_at(b, cycle - 1, REG_CMD, CMD_RETRAIN)


async def closing(bench, hits):
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
    if not hits:
        raise CheckError("bench: no spacing put a flit of A on the lanes while B followed at its training entry")


@cocotb.test()
@cocotb.parametrize(width=[WIDTH_X8, WIDTH_X4], how=["ll_retrain_req", "cmd_retrain"])
async def retrain_while_following(dut, width, how):
    """The request at B falls before A's flits are presented, in A's P0 wait, in its FTS run and after it."""
    bench, model = await prepare(dut, width, variant=width * 2 + (how == "cmd_retrain"), b_l0s=False)
    a = bench.a
    delay = await calibrate(bench, model)
    fts = bench.timeouts.fts_count
    hits = 0

    # spacings from A's first FTS on the lanes; the first is two cycles before A's flits are presented
    for spacing in (-delay - 2, -2, 1, 3, 5, 7, 9, fts - 1, fts + 1):
        label = "%s %s, request %+d from A's first FTS" % (WIDTH_NAME[width], how, spacing)
        await wait_both_in_l0s(bench, model, [a])
        retrains = await counters(bench)
        await bench.cycles(bench.rng.randint(5, 20))
        watch = ExitWatch(bench, LANES_OF_WIDTH[width])
        watch.present = bench.cycle + delay + 8
        bench.at(watch.present, lambda: a.source.set_rate(1.0, limit=a.source.taken_total + FLITS))
        request(bench, how, watch.present + delay + spacing)
        hits += await after_exit(bench, model, watch, label, retrains)
        if watch.fts_start is not None and watch.fts_start != watch.present + delay:
            bench.log.info("%s: first FTS at %d, not at %d as calibrated", label, watch.fts_start,
                           watch.present + delay)
    await closing(bench, hits)


@cocotb.test()
@cocotb.parametrize(width=[WIDTH_X8, WIDTH_X4])
async def transmit_exit_fails_while_following(dut, width):
    """B's own L0s exit fails for want of P0 on one lane, so B trains while its receiver follows A's exit."""
    bench, model = await prepare(dut, width, variant=20 + width, b_l0s=True)
    a, b = bench.a, bench.b
    delay = await calibrate(bench, model)
    exit_timeout = bench.timeouts.exit_timeout
    hits = 0
    stuck = 3

    for spacing in (-2, 2, 5, 8, 11):
        label = "%s, B's failed exit %+d from A's first FTS" % (WIDTH_NAME[width], spacing)
        await wait_both_in_l0s(bench, model, [a, b])
        retrains = await counters(bench)
        bench.stick_power(b, [stuck], transmit=True)
        watch = ExitWatch(bench, LANES_OF_WIDTH[width])
        watch.on_fall["B"] = lambda: bench.release_power(b, [stuck], transmit=True)
        # the failed exit trains EXIT_TIMEOUT + 2 cycles after the flit is presented
        b_present = bench.cycle + 4
        watch.present = b_present + exit_timeout + 2 - delay - spacing
        b.source.present_at(b_present)
        bench.at(watch.present, lambda: a.source.set_rate(1.0, limit=a.source.taken_total + FLITS))
        hits += await after_exit(bench, model, watch, label, retrains)
        if watch.fts_start is not None:
            bench.log.info("%s: B left L0 %d cycles from A's first FTS", label, watch.falls["B"] - watch.fts_start)
    await closing(bench, hits)


class Deliveries:
    """Flits of one direction as the receiving link layer gets them, with their cycles."""

    def __init__(self, board):
        self.board = board
        self.seen = []
        self.on_delivered = board.on_delivered
        board.on_delivered = self.delivered

    def delivered(self, flit, cycle):
        self.seen.append((self.board.codec.seq_of(flit), cycle))
        self.on_delivered(flit, cycle)


@cocotb.test()
@cocotb.parametrize(width=[WIDTH_X8, WIDTH_X4])
async def receive_fault_while_following(dut, width):
    """A training requested at B while it follows A, and then a lane of B losing lock under A's second flit.

    The lane is the latest of the active lanes, so every chunk of A's first
    flit has arrived before the fault, and the fault falls in the slot of
    the second. The first flit must be delivered, the second and later ones
    dropped whole and reported, with the count exact.
    """
    bench, model = await prepare(dut, width, variant=30 + width, b_l0s=False)
    a, b = bench.a, bench.b
    bench.exact_drop_reports(a)
    deliveries = Deliveries(a.scoreboard)
    delay = await calibrate(bench, model)
    lanes = LANES_OF_WIDTH[width]

    for spacing in (5, 7):
        label = "%s, request %+d from A's first FTS, lane lost under the second flit" % (WIDTH_NAME[width], spacing)
        await wait_both_in_l0s(bench, model, [a])
        retrains = await counters(bench)
        await bench.cycles(bench.rng.randint(5, 20))
        watch = ExitWatch(bench, lanes)
        watch.present = bench.cycle + delay + 8
        first = a.source.next_seq
        fault = {}

        def place_fault(cycle):
            # A's second flit starts on the lanes; its word on the latest lane is the first not received
            if "cycle" in fault or a.tx_eidle & 1 or a.tx_ctrl & 1:
                return
            if a.codec.chunk(a.tx_word, 0) != a.codec.chunk(a.codec.make(first + 1), 0):
                return
            latency = bench.channel_ab.latency
            lane = max(range(lanes), key=lambda each: latency[each])
            fault["lane"] = lane
            fault["second"] = cycle
            fault["cycle"] = cycle + latency[lane]
            bench.at(fault["cycle"] - 1, lambda: bench.channel_ab.drop_lock([lane], 8))
            bench.at(fault["cycle"], lambda: setattr(a.scoreboard, "drops_allowed", True))

        bench.hooks.append(place_fault)
        bench.at(watch.present, lambda: a.source.set_rate(1.0, limit=a.source.taken_total + FLITS))
        request(bench, "ll_retrain_req", watch.present + delay + spacing)
        drops_before = b.drop_pulses
        try:
            window = await after_exit(bench, model, watch, label, retrains, fault=True)
        finally:
            bench.hooks.remove(place_fault)
        a.scoreboard.drops_allowed = False
        bench.log.info("%s: lane %s lost lock at %s, deliveries %s, %d drops reported", label, fault.get("lane"),
                       fault.get("cycle"), deliveries.seen[-FLITS:], b.drop_pulses - drops_before)
        if not window or "second" not in fault or fault["second"] > watch.falls["A"]:
            raise CheckError("bench: %s: B did not follow at its entry, or A's second flit did not leave before A "
                             "trained" % label)
        if watch.falls["B"] >= fault["cycle"]:
            raise CheckError("bench: %s: the lane was lost before B entered training" % label)
        if first not in [seq for seq, cycle in deliveries.seen if cycle < b.link_up_rise]:
            raise CheckError("%s: A's first flit %d, complete at B before the fault, was not delivered"
                             % (label, first))
        late = [seq for seq, cycle in deliveries.seen if seq > first and fault["cycle"] <= cycle < b.link_up_rise]
        if late:
            raise CheckError("%s: flits %s delivered after the fault and before B was back in L0" % (label, late))
        if b.drop_pulses == drops_before:
            raise CheckError("%s: nothing reported dropped after the fault" % label)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
