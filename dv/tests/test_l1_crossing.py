"""Crossed L1 requests, with the spacing of the two L1REQs stepped one cycle at a time."""

import cocotb

from olv_bench import BenchTimeouts
from olv_const import (
    BT_EIDLE,
    BT_L1ACK,
    BT_L1NAK,
    BT_L1REQ,
    CMD_RETRAIN,
    CMD_WAKE,
    CTRL_L1_EN,
    IRQ_L1_ABANDONED,
    IRQ_L1_ENTERED,
    LINK_L0,
    REG_CMD,
    REG_IRQ_STATUS,
    REG_L1_IDLE,
    WIDTH_NAME,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_flows import (
    FULL,
    LONG_IDLE,
    bring_up,
    burst,
    first_sent,
    in_l1_phy,
    l1_bound,
    make_pair,
    negotiation_bound,
    sent_blocks,
    settle_and_compare,
    training_bound,
    wait_l1,
    wake_and_check,
)
from olv_link import CheckError

IRQ_ALL = 0x3FF
ENTRY_IDLE = 300
HS_TIMEOUT = 200

# A acknowledges the quiesce request after a fixed delay and B after each
# delay of the sweep, so B's L1REQ moves one cycle per point across A's.
FIXED_DELAY = 20
SWEEP = range(0, 2 * FIXED_DELAY + 1)

NAK_DISABLED = 1
NAK_STATE = 4

# where the peer's L1REQ is taken against the cycle the own L1REQ is on the lanes
CASES = ("two or more cycles before", "one cycle before", "in the cycle of", "after")

TIES = [(0, 1), (1, 0), (0, 0), (1, 1)]
WIDTHS = [WIDTH_X8, WIDTH_X4, WIDTH_X2]


def received(port, block_type, since):
    """Receive blocks by the cycle they are on the port's phy_rx_data, one after the bench logs them."""
    return [(cycle + 1, block) for cycle, block, _ in port.rx_blocks if block.type == block_type and cycle + 1 > since]


def first(entries):
    return entries[0][0] if entries else None


class EntryWatch:
    """Quiesce request and acknowledgement of both ports over one entry, and the first cycle with every lane in P1."""

    def __init__(self, bench):
        self.bench = bench
        self.rise = {}
        self.fall = {}
        self.ack = {}
        self.l1 = None

    def __call__(self, cycle):
        for port in self.bench.ports:
            name = port.name
            if port.quiesce_req and name not in self.rise:
                self.rise[name] = cycle
            if name in self.rise and not port.quiesce_req and name not in self.fall:
                self.fall[name] = cycle
            if port.quiesce_ack.value and name not in self.ack:
                self.ack[name] = cycle
        if self.l1 is None and all(in_l1_phy(port) for port in self.bench.ports):
            self.l1 = cycle


class End:
    """What one port sent and received in one entry, in pin cycles."""

    def __init__(self, port, tie, since, watch, calibration):
        self.name = port.name
        self.tie = tie
        self.rise = watch.rise.get(port.name)
        self.fall = watch.fall.get(port.name)
        self.ack = watch.ack.get(port.name)
        self.request = first_sent(port, BT_L1REQ, since)
        self.arrival = first(received(port, BT_L1REQ, since))
        self.acks = [cycle for cycle, _ in sent_blocks(port, BT_L1ACK, since)]
        self.naks = [(cycle, block.field("reason")) for cycle, block in sent_blocks(port, BT_L1NAK, since)]
        self.eidle = first([entry for entry in sent_blocks(port, BT_EIDLE, since) if entry[1].field("eidle_l1")])
        self.eidle_arrival = first([entry for entry in received(port, BT_EIDLE, since) if entry[1].field("eidle_l1")])
        self.irq = None

        # An answer leaves one launch delay after its cause, as the own
        # L1REQ leaves after the acknowledgement, so the peer's L1REQ is
        # taken answer - launch cycles after it is on phy_rx_data.
        answer, launch = calibration[port.name]
        self.offset = None
        self.case = None
        own = self.request
        if own is None and self.ack is not None:
            own = self.ack + launch
        if self.arrival is not None and own is not None:
            self.offset = self.arrival + answer - launch - own
            if self.offset <= -2:
                self.case = CASES[0]
            elif self.offset == -1:
                self.case = CASES[1]
            elif self.offset == 0:
                self.case = CASES[2]
            else:
                self.case = CASES[3]

    def describe(self):
        text = "%s (tie %d): ack %s, L1REQ sent %s, peer's L1REQ in %s" % (
            self.name, self.tie, self.ack, self.request, self.arrival)
        if self.offset is not None:
            text += " (%+d, %s the own)" % (self.offset, self.case)
        text += ", L1ACK %s, L1NAK %s, EIDLE %s, peer's EIDLE %s, ll_quiesce_req %s to %s" % (
            self.acks[:2], self.naks[:2], self.eidle, self.eidle_arrival, self.rise, self.fall)
        return text


def judge(ends):
    """Problems of one entry against the interface specification, L1, Answer and Commit point."""
    problems = []
    equal = ends[0].tie == ends[1].tie
    crossed = all(end.request is not None for end in ends)

    for end in ends:
        if end.rise is None or end.ack is None:
            problems.append("port %s: no quiesce request or acknowledgement" % end.name)
            continue
        if end.offset is not None and end.offset <= -2:
            if end.request is not None:
                problems.append("port %s sent L1REQ although the peer's was taken %d cycles before" % (
                    end.name, -end.offset))
            if not end.acks:
                problems.append("port %s did not answer the L1REQ taken before its own" % end.name)
        if end.request is None and (end.offset is None or end.offset > 0):
            problems.append("port %s sent no L1REQ although it was quiesced before the peer's was taken" % end.name)
        later = [cycle for cycle in end.acks if end.request is not None and cycle > end.request]
        if end.tie == 1 and later:
            problems.append("port %s (tie 1) sent L1ACK in %d after its own L1REQ" % (end.name, later[0]))
        if end.request is not None and end.acks:
            if end.arrival is None or end.offset < -1 or end.tie != 0 or equal:
                problems.append("port %s sent L1REQ and L1ACK, which only a crossed TIE_BREAK 0 end against "
                                "TIE_BREAK 1 may" % end.name)
        if any(cycle <= end.ack for cycle in end.acks):
            problems.append("port %s sent L1ACK before its link layer acknowledged" % end.name)

    if crossed and equal:
        for end in ends:
            reasons = [reason for _, reason in end.naks]
            if NAK_STATE not in reasons:
                problems.append("port %s: no L1NAK reason 4 for the crossed request, reasons %s" % (
                    end.name, reasons))
            if end.acks or end.eidle is not None:
                problems.append("port %s sent L1ACK or EIDLE with equal tie-breaks" % end.name)
            if end.fall is None:
                problems.append("port %s did not return to L0" % end.name)
            elif end.request is not None and end.fall >= end.request + HS_TIMEOUT:
                problems.append("port %s returned to L0 only at its handshake timeout" % end.name)
            if end.irq is not None and (not end.irq & IRQ_L1_ABANDONED or end.irq & IRQ_L1_ENTERED):
                problems.append("port %s: IRQ_STATUS 0x%03x, expected bit 8 and not bit 6" % (end.name, end.irq))
        return problems

    answerers = [end for end in ends if end.acks]
    if len(answerers) != 1:
        names = [end.name for end in answerers] or "none"
        problems.append("L1ACK from %s, expected exactly one answering end" % names)
    else:
        answerer = answerers[0]
        requester = ends[1] if answerer is ends[0] else ends[0]
        if requester.request is None:
            problems.append("port %s was answered without sending L1REQ" % requester.name)
        if crossed and requester.tie != 1:
            problems.append("the crossed requests were won by port %s with TIE_BREAK 0" % requester.name)
        if requester.eidle is None or answerer.eidle is None:
            problems.append("EIDLE with target L1 from %s only" % (
                [end.name for end in ends if end.eidle is not None] or "neither end"))
        elif requester.eidle >= answerer.eidle:
            problems.append("answering port %s sent EIDLE in %d, not after requester %s in %d" % (
                answerer.name, answerer.eidle, requester.name, requester.eidle))
        elif answerer.eidle_arrival is None or answerer.eidle <= answerer.eidle_arrival:
            problems.append("answering port %s sent EIDLE before the requester's reached it" % answerer.name)
    for end in ends:
        if end.naks:
            problems.append("port %s sent L1NAK %s" % (end.name, end.naks))
        if end.fall is not None:
            problems.append("port %s dropped ll_quiesce_req in %d, back in L0 before L1" % (end.name, end.fall))
        if end.irq is not None and (end.irq & IRQ_L1_ABANDONED or not end.irq & IRQ_L1_ENTERED):
            problems.append("port %s: IRQ_STATUS 0x%03x, expected bit 6 and not bit 8" % (end.name, end.irq))
    return problems


async def expire_idle_timers(bench, ports, watch):
    """Set L1_IDLE at ports in one cycle, below the idle count they have reached. Returns the cycle of the write.

    A write to a timer value acts from the next cycle, so their timers
    expire together.
    """
    await bench.cycles(ENTRY_IDLE + 32)
    bench.hooks.append(watch)
    start = bench.cycle + 2
    for port in ports:
        bench.write_at(port, start, REG_L1_IDLE, ENTRY_IDLE)
    return start


async def entered(bench, ports, watch):
    await bench.wait_until(lambda: all(port.name in watch.rise for port in ports), 16, "ll_quiesce_req")
    for port in ports:
        await bench.write(port, REG_L1_IDLE, LONG_IDLE)


async def calibrate(bench, model, requester):
    """The answer delay of the peer and the launch delay of the requester.

    The peer has L1_EN clear, so it answers the L1REQ at once with L1NAK
    reason 1. The answer delay is the cycles from the L1REQ on its
    phy_rx_data to its L1NAK on phy_tx_data, and the launch delay the
    cycles from the requester's ll_quiesce_ack to its L1REQ.
    """
    answerer = requester.peer
    await bench.set_ctrl(answerer, answerer.ctrl & ~CTRL_L1_EN)
    requester.agent.ack_delay = 0
    watch = EntryWatch(bench)
    start = await expire_idle_timers(bench, [requester], watch)
    try:
        await entered(bench, [requester], watch)
        await bench.wait_until(lambda: sent_blocks(answerer, BT_L1NAK, start), l1_bound(bench), "L1NAK")
        await bench.wait_until(lambda: requester.name in watch.fall, HS_TIMEOUT, "requester back in L0")
    finally:
        bench.hooks.remove(watch)
    await bench.set_ctrl(answerer, answerer.ctrl | CTRL_L1_EN)
    irq = await bench.read(requester, REG_IRQ_STATUS)
    if not irq & IRQ_L1_ABANDONED:
        raise CheckError("port %s: IRQ_STATUS 0x%03x after L1NAK, expected bit 8" % (requester.name, irq))
    await bench.write(requester, REG_IRQ_STATUS, IRQ_ALL)
    nak_cycle, nak = sent_blocks(answerer, BT_L1NAK, start)[0]
    if nak.field("reason") != NAK_DISABLED:
        raise CheckError("port %s answered with L1NAK reason %d, L1_EN clear" % (answerer.name, nak.field("reason")))
    arrival = first(received(answerer, BT_L1REQ, start))
    request = first_sent(requester, BT_L1REQ, start)
    await settle_and_compare(bench, model, 200, FULL, hold=0)
    return nak_cycle - arrival, request - watch.ack[requester.name]


async def recover(bench, model):
    """Both ends back in L0 after an entry that went wrong, through a training where needed."""
    await bench.cycles(2 * HS_TIMEOUT + 64)
    for port in bench.ports:
        await bench.write(port, REG_L1_IDLE, LONG_IDLE)
    statuses = [await bench.status(port) for port in bench.ports]
    if not all(status["link"] == LINK_L0 and port.link_up and not port.quiesce_req
               for status, port in zip(statuses, bench.ports)):
        for port in bench.ports:
            await bench.write(port, REG_CMD, CMD_RETRAIN)
        model.train()
        await bench.wait_link_up(2 * training_bound(bench))
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)


async def crossing_point(bench, model, ties, delay, calibration):
    """One entry with B acknowledging after delay. Returns the ends and the problems found."""
    bench.a.agent.ack_delay = FIXED_DELAY
    bench.b.agent.ack_delay = delay
    for port in bench.ports:
        await bench.write(port, REG_IRQ_STATUS, IRQ_ALL)
    watch = EntryWatch(bench)
    problems = []
    start = await expire_idle_timers(bench, bench.ports, watch)
    try:
        await entered(bench, bench.ports, watch)
        await bench.wait_until(lambda: watch.l1 is not None or len(watch.fall) == 2,
                               l1_bound(bench) - (bench.cycle - start), "L1 or L0 at both ports")
        await bench.cycles(32)
    except CheckError as error:
        problems.append(str(error))
    finally:
        bench.hooks.remove(watch)

    ends = [End(port, tie, start, watch, calibration) for port, tie in zip(bench.ports, ties)]
    for end, port in zip(ends, bench.ports):
        end.irq = await bench.read(port, REG_IRQ_STATUS)
    problems += judge(ends)
    in_l1 = watch.l1 is not None
    if not problems and in_l1:
        try:
            await wait_l1(bench, model, 0)
            await bench.write(bench.a, REG_CMD, CMD_WAKE)
            await wake_and_check(bench, model)
        except CheckError as error:
            problems.append(str(error))
    elif not problems:
        try:
            await settle_and_compare(bench, model, 2 * HS_TIMEOUT, FULL)
        except CheckError as error:
            problems.append(str(error))
    if problems:
        await recover(bench, model)
    return ends, in_l1, problems


@cocotb.test()
@cocotb.parametrize(ties=TIES, width=WIDTHS)
async def l1_request_spacing(dut, ties, width):
    """Both idle timers expire in one cycle. A acknowledges the quiesce
    request after 20 cycles and B after 0 to 40, so B's L1REQ passes A's
    arrival at B and A's L1REQ passes B's arrival at A, one cycle per point.
    Every point must reach L1 on this entry, or for equal tie-breaks with
    both L1REQs sent, give L1NAK reason 4 at both ends."""
    timeouts = BenchTimeouts()
    timeouts.l1_idle = LONG_IDLE
    timeouts.l1_hs_timeout = HS_TIMEOUT
    bench, model = await make_pair(dut, timeouts=timeouts, variant=700 + TIES.index(ties) * 4 + WIDTHS.index(width))
    await bring_up(bench, model, l1=True, tie_breaks=ties)
    bench.timeouts.l1_idle = ENTRY_IDLE
    if width != WIDTH_X8:
        for port in bench.ports:
            await bench.set_target(port, width)
            model.width_change(port.name, width)
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)

    # the PHY keeps these latencies at every relock, so each point steps the spacing by one cycle
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.hold_present_latency()
        bench.log.info("%s lane latencies %s", channel.name, channel.latency)

    calibration = {port.name: [None, None] for port in bench.ports}
    for requester in bench.ports:
        answer, launch = await calibrate(bench, model, requester)
        calibration[requester.peer.name][0] = answer
        calibration[requester.name][1] = launch
        bench.log.info("L1REQ of %s answered by %s after %d cycles, sent %d cycles after the acknowledgement",
                       requester.name, requester.peer.name, answer, launch)

    label = "ties %d/%d, %s" % (ties[0], ties[1], WIDTH_NAME[width])
    kind = "equal" if ties[0] == ties[1] else "unequal"
    seen = {(name, case): 0 for name in ("A", "B") for case in CASES}
    failures = []
    for delay in SWEEP:
        ends, in_l1, problems = await crossing_point(bench, model, ties, delay, calibration)
        crossed = all(end.request is not None for end in ends)
        # the requester is the end whose EIDLE goes first
        eidles = [end for end in ends if end.eidle is not None]
        requester = min(eidles, key=lambda end: end.eidle).name if eidles else "none"
        bench.log.info("%s, B delay %d: %s, %s, requester %s, %s; %s", label, delay,
                       "crossed" if crossed else "not crossed", "L1" if in_l1 else "no L1",
                       requester, "ok" if not problems else "FAILED",
                       "; ".join(end.describe() for end in ends))
        for end in ends:
            if end.case is not None:
                seen[(end.name, end.case)] += 1
                bench.cover("peer's L1REQ arrives %s own L1REQ, %s tie-breaks" % (end.case, kind))
        if problems:
            failures.append("B delay %d: %s" % (delay, "; ".join(problems)))
            bench.log.error("%s, B delay %d failed: %s", label, delay, "; ".join(problems))

    bench.log.info("%s: arrival cases %s, %d of %d points failed", label, seen, len(failures), len(SWEEP))
    missing = [key for key, count in seen.items() if not count]
    if missing:
        failures.append("the sweep never gave %s" % ", ".join("%s at %s" % (case, name) for name, case in missing))
    if failures:
        raise CheckError("%s: %d problems: %s" % (label, len(failures), " | ".join(failures)))
    await burst(bench)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
