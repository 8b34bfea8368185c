"""Steps shared by the pair tests."""

import os

from olv_bench import Bench, BenchTimeouts, describe_status
from olv_blocks import Block
from olv_const import (
    BT_FTS,
    ID_VALUE,
    IRQ_DROP,
    IRQ_L1_ENTERED,
    IRQ_L1_EXITED,
    LINK_L0,
    LINK_L1,
    LANES_OF_WIDTH,
    PS_P0S,
    PS_P1,
    REG_CAP,
    REG_CNT_DROP,
    REG_CNT_RETRAIN,
    REG_ID,
    REG_IRQ_STATUS,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_phy import ALL_LANES
from olv_link import CheckError
from olv_model import Build, PairModel


FULL = ("link", "tx_width", "rx_width", "width_result")


def build_names():
    names = os.environ.get("OLV_BUILD", "default").split("/")
    if len(names) == 1:
        names = names * 2
    return names


# APB polling of STATUS sees a state up to this many cycles late
POLL_SLACK = 24


def training_bound(bench, port=None):
    """T_train of the interface specification, Bounds.

    N tries of the receive search (3, or 2 in a build without x2), three more
    LOCK_TIMEOUT periods waiting for the peer, CFG_TIMEOUT and 16 cycles.
    """
    timeouts = bench.timeouts
    builds = bench.builds if port is None else [bench.builds[bench.ports.index(port)]]
    tries = 3 if all(build.has_x2 for build in builds) else 2
    return tries * timeouts.lock_timeout + 3 * timeouts.lock_timeout + timeouts.cfg_timeout + 16


def negotiation_bound(bench, upshift=True):
    """Cycles from the first WREQ to the end of a negotiation, interface specification, Bounds."""
    timeouts = bench.timeouts
    per_request = timeouts.resp_timeout + 16
    if upshift:
        per_request += timeouts.upshift_timeout
    return (timeouts.retry_count + 1) * per_request + 8 + POLL_SLACK


async def make_pair(dut, timeouts=None, variant=0):
    bench = Bench(dut, timeouts=timeouts, variant=variant)
    name_a, name_b = build_names()
    model = PairModel(Build.named(name_a), Build.named(name_b))
    bench.builds = (Build.named(name_a), Build.named(name_b))
    bench.log.info(
        "seed %d, LANE_W %d, builds %s/%s, P0s exit latency %d",
        bench.seed,
        bench.lane_w,
        name_a,
        name_b,
        bench.phy_config.p0s_exit_latency,
    )
    await bench.start()
    return bench, model


async def check_id(bench):
    for port, build in zip(bench.ports, bench.builds):
        value = await bench.read(port, REG_ID)
        if value != ID_VALUE:
            raise CheckError("port %s ID 0x%08x" % (port.name, value))
        cap = await bench.read(port, REG_CAP)
        expected = (
            int(build.has_l0s)
            | (int(build.has_x2) << 1)
            | (int(build.has_residency) << 2)
            | (bench.lane_w << 16)
        )
        if cap != expected:
            raise CheckError("port %s CAP 0x%08x, expected 0x%08x" % (port.name, cap, expected))


async def bring_up(bench, model, l0s=False, l1=False, tie_breaks=(0, 1), hold=200):
    """Program both ports, enable them and wait for the trained state.

    l0s is either one setting for both ports or a pair for A and B.
    """
    l0s_settings = l0s if isinstance(l0s, tuple) else (l0s, l0s)
    for port, port_l0s, tie in zip(bench.ports, l0s_settings, tie_breaks):
        await bench.program(port, l0s=port_l0s, l1=l1, tie_break=tie)
    start = None
    for port in bench.ports:
        await bench.enable(port)
        model.enable(port.name)
        if start is None:
            start = bench.cycle
    model.train()
    took = await wait_trained(bench, model, start)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=hold)
    return took


async def wait_trained(bench, model, start):
    """Wait for the end of training as the model predicts it, within T_train of each port's entry."""
    for port in bench.ports:
        bound = training_bound(bench, port)
        expected = model.ports[port.name].link
        if expected == LINK_L0:
            await bench.wait_until(lambda: port.link_up, bound - (bench.cycle - start), "port %s in L0" % port.name)
            took = port.link_up_rise - start
        else:
            await bench.wait_status(
                port,
                lambda status: status["link"] == expected,
                bound + POLL_SLACK - (bench.cycle - start),
                "link state %d" % expected,
            )
            took = bench.cycle - start
        bench.log.info("port %s: training ended after %d cycles, bound %d", port.name, took, bound)
        if took > bound + (0 if expected == LINK_L0 else POLL_SLACK):
            raise CheckError("port %s: training took %d cycles, bound %d" % (port.name, took, bound))
    return bench.cycle - start


async def settle_and_compare(bench, model, limit, fields=("link", "tx_width", "rx_width"), hold=200):
    """Wait until both ports match the model, failing after limit cycles.

    A match must also hold hold cycles later, so a state passed through on
    the way is not taken for the final one.
    """
    statuses = await _match(bench, model, limit, fields)
    if hold:
        await bench.cycles(hold)
        statuses = await _match(bench, model, 0, fields)
    return statuses


async def _match(bench, model, limit, fields):
    start = bench.cycle
    while True:
        problems = []
        statuses = {}
        for port in bench.ports:
            status = await bench.status(port)
            statuses[port.name] = status
            problems += model.compare(port.name, status, port.link_up, fields)
        if not problems:
            return statuses
        if bench.cycle - start > limit:
            raise CheckError(
                "model and design differ after %d cycles: %s (A: %s, B: %s)"
                % (
                    bench.cycle - start,
                    "; ".join(problems),
                    describe_status(statuses["A"]),
                    describe_status(statuses["B"]),
                )
            )
        await bench.cycles(16)


# an L1 idle time that keeps a port from requesting L1 itself
LONG_IDLE = 60000


def l1_bound(bench):
    timeouts = bench.timeouts
    return timeouts.l1_idle + 4 * timeouts.l1_hs_timeout + 400


async def stop_traffic(bench):
    for port in bench.ports:
        port.source.set_rate(0.0)
    await bench.wait_until(
        lambda: all(not port.source.valid and port.scoreboard.outstanding() == 0 for port in bench.ports),
        500,
        "traffic stopped",
    )


def sent_blocks(port, block_type, since=0):
    """Control blocks of one type that the port sent from cycle since on, as (cycle, block)."""
    return [(cycle, block) for cycle, block, _ in port.tx_blocks if block.type == block_type and cycle >= since]


def first_sent(port, block_type, since=0):
    """Cycle of the first such block, or None."""
    blocks = sent_blocks(port, block_type, since)
    return blocks[0][0] if blocks else None


def in_l1_phy(port):
    return port.tx_power.mask_in(PS_P1) == ALL_LANES and port.rx_power.mask_in(PS_P1) == ALL_LANES


async def wait_l1(bench, model, limit):
    await bench.wait_until(lambda: all(in_l1_phy(port) for port in bench.ports), limit, "every lane in P1")
    for port in bench.ports:
        await bench.wait_status(port, lambda status: status["link"] == LINK_L1, 200, "L1")
        if port.link_up or not port.quiesce_req:
            raise CheckError("port %s in L1 with ll_link_up %d, ll_quiesce_req %d" % (port.name, port.link_up, port.quiesce_req))
        if port.agent.ack_count == 0:
            raise CheckError("port %s reached L1 without a quiesce acknowledgement" % port.name)
    model.enter_l1()


async def wake_and_check(bench, model):
    model.wake()
    await bench.wait_link_up(training_bound(bench) + bench.timeouts.l1_hs_timeout)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    for port in bench.ports:
        irq = await bench.read(port, REG_IRQ_STATUS)
        if irq & (IRQ_L1_ENTERED | IRQ_L1_EXITED) != IRQ_L1_ENTERED | IRQ_L1_EXITED:
            raise CheckError("port %s: IRQ_STATUS 0x%03x lacks L1 entered or exited" % (port.name, irq))


async def burst(bench, flits=200):
    for port in bench.ports:
        port.source.set_rate(1.0, limit=port.source.taken_total + flits)
    await bench.wait_until(
        lambda: all(port.source.taken_total >= port.source.limit and not port.source.valid for port in bench.ports),
        flits * 10,
        "burst",
    )


def l0s_possible(bench, port):
    """A transmitter enters L0s only if its build has L0s and the peer's receiver can follow."""
    own, peer = bench.builds if port is bench.a else bench.builds[::-1]
    return own.has_l0s and peer.has_l0s


def in_l0s(bench, model, port):
    active = (1 << LANES_OF_WIDTH[model.ports[port.name].tx_width]) - 1
    return (port.tx_power.mask_in(PS_P0S) & active) == active and port.tx_eidle & active == active


def burst_done(port):
    return not port.source.valid and port.source.taken_total >= port.source.limit


def entry_bound(bench):
    timeouts = bench.timeouts
    return timeouts.l0s_idle + 8 + 64


# L0s exits toward a port B that follows

def follower_widths():
    """Transmit widths of port A that both builds of the run support."""
    widths = [WIDTH_X8, WIDTH_X4]
    if all(Build.named(name).has_x2 for name in build_names()):
        widths.append(WIDTH_X2)
    return widths


def exit_timeouts(fts_count, exit_timeout=80):
    timeouts = BenchTimeouts()
    timeouts.fts_count = fts_count
    timeouts.exit_timeout = exit_timeout
    return timeouts


def latency_window(bench):
    config = bench.phy_config
    return config.base_latency, config.base_latency + config.skew


class ExitWatch:
    """Port B's receive lanes and link-layer outputs over one L0s exit of port A.

    B's lane pins are read as the PHY model sets them for the next cycle, so
    every cycle recorded for a lane is the cycle the value is on B's pins.
    """

    def __init__(self, bench, lanes, training_expected=False):
        self.bench = bench
        self.lanes = lanes
        self.training_expected = training_expected
        self.seen_idle = 0
        self.eidle_fall = {}
        self.lock = {}
        self.latency = {}
        self.fts = {lane: [] for lane in range(lanes)}
        self.first_data = {}
        self.fts_sent = []
        self.first_word_sent = None
        self.drops = []
        self.deliveries = []
        self.link_fall = None
        self.delivered = bench.a.scoreboard.delivered_total

    def __call__(self, cycle):
        bench = self.bench
        a, b = bench.a, bench.b

        # port A's transmit lane 0
        if not a.tx_eidle & 1:
            if a.tx_ctrl & 1 and a.tx_word & 0xFF == BT_FTS:
                self.fts_sent.append(cycle)
            elif not a.tx_ctrl & 1 and self.fts_sent and self.first_word_sent is None:
                self.first_word_sent = cycle

        # port B's receive lanes
        pins = cycle + 1
        for lane in range(self.lanes):
            bit = 1 << lane
            if b.next_rx_eidle & bit:
                self.seen_idle |= bit
                continue
            if not self.seen_idle & bit:
                continue
            self.eidle_fall.setdefault(lane, pins)
            if not b.next_rx_lock & bit:
                continue
            if lane not in self.lock:
                self.lock[lane] = pins
                self.latency[lane] = bench.channel_ab.latency[lane]
            word = b.next_rx_data >> (lane * bench.lane_w)
            if b.next_rx_ctrl & bit:
                block = Block(word)
                if block.type == BT_FTS and block.crc_ok and block.field("lane") == lane:
                    self.fts[lane].append(pins)
            else:
                self.first_data.setdefault(lane, pins)

        # port B's link-layer side
        if b.rx_drop:
            self.drops.append(cycle)
        delivered = a.scoreboard.delivered_total
        if delivered != self.delivered:
            self.deliveries.append(cycle)
            self.delivered = delivered
        if not b.link_up and self.link_fall is None:
            self.link_fall = cycle
            if not self.training_expected:
                raise CheckError("port B: ll_link_up fell in cycle %d during port A's L0s exit, %s"
                                 % (cycle, self.describe()))

    def describe(self):
        parts = []
        if self.fts_sent:
            parts.append("A sent FTS in %d to %d and data from %s" % (
                self.fts_sent[0], self.fts_sent[-1], self.first_word_sent))
        for lane in range(self.lanes):
            parts.append("lane %d idle end %s lock %s latency %s FTS locked %s data %s" % (
                lane, self.eidle_fall.get(lane), self.lock.get(lane), self.latency.get(lane),
                self.fts[lane], self.first_data.get(lane)))
        parts.append("B drops %s deliveries %s link fall %s" % (self.drops, self.deliveries, self.link_fall))
        return "; ".join(parts)

    def check_plan(self, plan):
        """The PHY model relocked every lane of plan as asked."""
        for lane, (cycles, latency) in plan.items():
            if lane not in self.lock:
                raise CheckError("bench: lane %d never relocked, %s" % (lane, self.describe()))
            took = self.lock[lane] - self.eidle_fall[lane]
            if took != cycles or (latency is not None and self.latency[lane] != latency):
                raise CheckError("bench: lane %d relocked %d cycles after its idle ended, at latency %d, "
                                 "planned %d at %s" % (lane, took, self.latency[lane], cycles, latency))

    def fts_count(self, lane):
        return len(self.fts[lane])


async def bring_up_follower(bench, model, width=WIDTH_X8):
    """Port A with L0S_EN set and port B without it, trained, with A's transmit width at width."""
    await bring_up(bench, model, l0s=(True, False), hold=0)
    if width != WIDTH_X8:
        await set_transmit_width(bench, model, width)


async def set_transmit_width(bench, model, width):
    await bench.set_target(bench.a, width)
    model.width_change("A", width)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)


# cycles after the last delivery in which a late drop report would still show
EXIT_REPORT_WAIT = 16


async def l0s_exit(bench, model, plan, flits=1, delay=4, training_expected=False):
    """Port A enters L0s, B's lanes take their relock plan, and flits presented at A wake it.

    Returns the watch of the exit once every flit has been delivered at B,
    or, where training is expected, once B's ll_link_up has fallen.
    """
    a, b = bench.a, bench.b
    channel = bench.channel_ab
    lanes = LANES_OF_WIDTH[model.ports["A"].tx_width]
    await bench.wait_until(lambda: in_l0s(bench, model, a), entry_bound(bench) + 200, "port A in L0s")
    status = await bench.status(b)
    if not status["rx_follow_l0s"]:
        raise CheckError("port B does not follow port A in L0s (STATUS bit 10 clear)")
    for lane, (cycles, latency) in plan.items():
        channel.plan_relock(lane, cycles, latency)
    watch = ExitWatch(bench, lanes, training_expected)
    bench.hooks.append(watch)
    await bench.cycles(delay)
    target = a.scoreboard.delivered_total + flits
    a.source.set_rate(1.0, limit=a.source.taken_total + flits)
    timeouts = bench.timeouts
    limit = bench.phy_config.p0s_exit_latency + timeouts.exit_timeout + timeouts.fts_count + 8 * flits + 64
    try:
        if training_expected:
            await bench.wait_until(lambda: watch.link_fall is not None, limit, "training at port B")
        else:
            await bench.wait_until(lambda: a.scoreboard.delivered_total >= target, limit,
                                   "%d flits delivered at port B" % flits)
            await bench.cycles(EXIT_REPORT_WAIT)
    finally:
        bench.hooks.remove(watch)
        channel.relock_plan.clear()
        bench.log.info("exit: %s", watch.describe())
    return watch


async def exit_counters(bench, port):
    return {
        "retrain": await bench.read(port, REG_CNT_RETRAIN),
        "drop": await bench.read(port, REG_CNT_DROP),
        "irq": await bench.read(port, REG_IRQ_STATUS),
    }


async def check_clean_exit(bench, before):
    """Port B dropped, reported and trained nothing, is in L0 and no longer follows."""
    b = bench.b
    after = await exit_counters(bench, b)
    status = await bench.status(b)
    problems = []
    if after["drop"] != 0:
        problems.append("CNT_DROP %d" % after["drop"])
    if after["irq"] & IRQ_DROP:
        problems.append("IRQ_STATUS bit 9 set (0x%03x)" % after["irq"])
    if after["retrain"] != before["retrain"]:
        problems.append("CNT_RETRAIN %d, was %d" % (after["retrain"], before["retrain"]))
    if status["link"] != LINK_L0 or status["rx_follow_l0s"] or not b.link_up:
        problems.append("link state %d, following %d, ll_link_up %d"
                        % (status["link"], status["rx_follow_l0s"], b.link_up))
    if problems:
        raise CheckError("port B after the exit: %s" % ", ".join(problems))


async def exit_with_late_lane(dut, width):
    """A random active lane of B locks on the first word after the 12 FTS, a chunk of the first flit.

    Returns the exit's watch and timeouts. B must train when its receive L0s timer expires. Drop reports must not
    exceed the flits with a chunk received on a locked lane, every other
    flit must be delivered once and in order or be lost in the fault
    window, and the link must come back to L0 with one training counted at
    each port.
    """
    timeouts = exit_timeouts(12)
    bench, model = await make_pair(dut, timeouts=timeouts, variant=width)
    a, b = bench.a, bench.b
    b.source.set_rate(0.0)
    await bring_up_follower(bench, model, width)
    lanes = LANES_OF_WIDTH[width]
    late = bench.rng.randrange(lanes)
    before = {port.name: await exit_counters(bench, port) for port in bench.ports}

    plan = {lane: (3, None) for lane in range(lanes)}
    plan[late] = (timeouts.fts_count, None)
    a.scoreboard.drops_allowed = True
    watch = await l0s_exit(bench, model, plan, flits=4, training_expected=True)
    watch.check_plan(plan)
    if watch.fts_count(late) or late not in watch.first_data:
        raise CheckError("bench: lane %d delivered FTS in %s while locked, wanted none and then data"
                         % (late, watch.fts[late]))

    await resume_after_exit_fault(bench, model, before)
    return watch, timeouts


async def resume_after_exit_fault(bench, model, before):
    """After an L0s exit that ends in a fault training: back in L0 with one training counted at each port in before.

    before maps port names to their exit_counters from before the exit. Port
    A then sends 20 more flits, and every flit and drop report is checked.
    """
    a = bench.a
    model.train()
    await bench.wait_link_up(training_bound(bench))
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    a.scoreboard.drops_allowed = False
    for port in bench.ports:
        if port.name not in before:
            continue
        count = await bench.read(port, REG_CNT_RETRAIN)
        if count != before[port.name]["retrain"] + 1:
            raise CheckError("port %s: CNT_RETRAIN went from %d to %d"
                             % (port.name, before[port.name]["retrain"], count))
    a.source.set_rate(1.0, limit=a.source.taken_total + 20)
    await bench.wait_until(lambda: burst_done(a), 400, "flits after the training")
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
