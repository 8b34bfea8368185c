"""A width negotiation that starts around the cycle a port takes an L1REQ or its L1 idle timer expires."""

import cocotb

from olv_bench import BenchTimeouts
from olv_blocks import Block
from olv_const import (
    BT_EIDLE,
    BT_L1ACK,
    BT_L1NAK,
    BT_L1REQ,
    BT_MARKER,
    BT_WACK,
    BT_WREQ,
    CMD_WAKE,
    CTRL_L1_EN,
    IRQ_L1_ABANDONED,
    IRQ_L1_ENTERED,
    LANES_OF_WIDTH,
    NAK_BUSY,
    REG_CMD,
    REG_CNT_RETRAIN,
    REG_IRQ_STATUS,
    REG_L1_IDLE,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_flows import (
    FULL,
    bring_up,
    burst,
    first_sent,
    in_l1_phy,
    make_pair,
    negotiation_bound,
    sent_blocks,
    settle_and_compare,
    stop_traffic,
    training_bound,
    wait_l1,
    wake_and_check,
)
from olv_link import CheckError

IRQ_ALL = 0x3FF
L1_IDLE_MAX = (1 << 19) - 1

CASES = ["answerer", "requester", "responder"]

# pair set-up
IDLE_A = 300
IDLE_B = {"answerer": 700, "requester": L1_IDLE_MAX, "responder": L1_IDLE_MAX}
HS_TIMEOUT = 200
ACK_DELAY = 12
OLD, NEW = WIDTH_X8, WIDTH_X4

# The meeting cycle of an attempt is the last cycle in L0 of an undisturbed
# entry of the measured port, the cycle before its ll_link_up falls, which
# is the cycle it takes the L1REQ or sees its timer expire. In the answerer
# and requester sweeps the spacing is the cycle the negotiation starts (the
# one after the write's access phase) less the meeting cycle, so the
# negotiation must win at 0 and the entry at 1. In the responder sweep it is
# the cycle by which B's WREQ is on every active receive lane of A less the
# meeting cycle, and the receive path adds a delay that the specification
# does not give, so the sweep only asks for one change of outcome.
SPACINGS = {"answerer": list(range(-6, 7)), "requester": list(range(-6, 7)), "responder": list(range(-12, 7))}
EDGE = 4
TRIES = 3

# cycles past the initiator's MARKER, with both ports in L0, before an attempt counts as settled
SETTLE = 16

# the abandon bound of L1_ENTRY before the commit point
ABANDON_BOUND = 8

OUTCOMES = {"answerer": ("width", "l1"), "requester": ("width", "l1"), "responder": ("width", "abandon")}


class Attempt:
    """One L1 entry of port A with a TARGET_WIDTH write timed for one spacing."""

    def __init__(self, target, flits):
        self.target = target
        self.flits = flits
        self.start = None
        self.taken = None
        self.meet = None
        self.write = None
        self.lanes = {}
        self.arrival = None
        self.fall = {}
        self.rise = {}
        self.quiesce = {}
        self.l1 = None
        self.settled = None
        self.end = None
        self.outcome = None
        self.problems = []
        self.irq = {}
        self.timeline = ""

    @property
    def access(self):
        return None if self.write is None else self.write + 1


class Sweep:
    """Port A requests L1 with B's idle time longer. In the answerer case B
    takes a new TARGET_WIDTH around the cycle it takes A's L1REQ, in the
    requester case A takes one around its own timer expiry, and in the
    responder case B's WREQ reaches A around that expiry."""

    def __init__(self, bench, model, case):
        self.bench = bench
        self.model = model
        self.case = case
        a, b = bench.a, bench.b
        self.measured = b if case == "answerer" else a
        self.initiator = a if case == "requester" else b
        self.fall_offset = None
        self.request_offset = None
        self.write_to_arrival = None
        self.attempt = None
        self.attempts = []
        a.rx_watchers.append(self.watch_rx)

    # per cycle

    def watch_rx(self, cycle, data, mask):
        attempt = self.attempt
        if attempt is None or attempt.write is None or attempt.arrival is not None:
            return
        lanes = LANES_OF_WIDTH[OLD]
        for lane in range(lanes):
            if not (mask >> lane) & 1 or lane in attempt.lanes:
                continue
            block = Block(data >> (lane * self.bench.lane_w))
            if block.type == BT_WREQ and block.crc_ok and cycle > attempt.write:
                attempt.lanes[lane] = cycle
        if len(attempt.lanes) == lanes:
            attempt.arrival = max(attempt.lanes.values())

    def watch(self, cycle):
        attempt = self.attempt
        if attempt is None:
            return
        bench = self.bench
        a = bench.a
        if attempt.taken is None:
            if a.source.taken_total > attempt.flits:
                attempt.taken = a.source.last_taken_cycle
                self.schedule(cycle)
            return
        for port in bench.ports:
            if port.name not in attempt.fall and not port.link_up:
                attempt.fall[port.name] = cycle
            elif port.name in attempt.fall and port.name not in attempt.rise and port.link_up:
                attempt.rise[port.name] = cycle
            if port.name not in attempt.quiesce and port.quiesce_req:
                attempt.quiesce[port.name] = cycle
        if attempt.l1 is None and all(in_l1_phy(port) for port in bench.ports):
            attempt.l1 = cycle

    def schedule(self, cycle):
        attempt = self.attempt
        attempt.meet = attempt.taken + self.fall_offset - 1
        if self.case == "responder":
            when = attempt.meet + attempt.target - self.write_to_arrival
        else:
            when = attempt.meet - 2 + attempt.target
        if when <= cycle + 1:
            attempt.problems.append("stimulus: the write for spacing %+d falls in cycle %d, already past"
                                    % (attempt.target, when))
            return
        attempt.write = when
        # The value is taken a cycle ahead, so it holds the L1_EN that arm() sets after the flit.
        self.bench.at(when - 1, lambda: self.write_target(when))

    def write_target(self, when):
        self.model.set_target(self.initiator.name, NEW)
        self.bench.set_target_at(self.initiator, NEW, when)

    def spacing(self, attempt):
        if attempt.meet is None or attempt.write is None:
            return None
        if self.case == "responder":
            return None if attempt.arrival is None else attempt.arrival - attempt.meet
        return attempt.access + 1 - attempt.meet

    def settled(self, attempt):
        bench = self.bench
        if attempt.write is None or bench.cycle <= attempt.access + 2:
            return False
        if attempt.l1 is not None:
            return True
        marker = first_sent(self.initiator, BT_MARKER, attempt.write)
        return marker is not None and bench.cycle >= marker + SETTLE and all(port.link_up for port in bench.ports)

    # set-up

    async def arm(self):
        """One flit from A, then L1_EN at both ports, so both idle timers count from that flit."""
        bench = self.bench
        a = bench.a
        flits = a.source.taken_total
        a.source.present_at(bench.cycle + 2)
        await bench.wait_until(lambda: a.source.taken_total > flits, 50, "port A's flit taken")
        for port in bench.ports:
            await bench.set_ctrl(port, port.ctrl | CTRL_L1_EN)
        return flits

    async def disarm(self):
        for port in self.bench.ports:
            await self.bench.set_ctrl(port, port.ctrl & ~CTRL_L1_EN)

    async def clear_irq(self):
        for port in self.bench.ports:
            await self.bench.write(port, REG_IRQ_STATUS, IRQ_ALL)

    async def calibrate(self):
        """An undisturbed entry gives the measured port's ll_link_up fall after A's flit."""
        bench, model = self.bench, self.model
        a = bench.a
        marks = {}

        def watch(cycle):
            if "fall" not in marks and not self.measured.link_up:
                marks["fall"] = cycle

        start = bench.cycle
        flits = a.source.taken_total
        bench.hooks.append(watch)
        await self.arm()
        taken = a.source.last_taken_cycle
        if a.source.taken_total != flits + 1:
            raise CheckError("bench: port A sent %d flits to start the entry" % (a.source.taken_total - flits))
        await wait_l1(bench, model, IDLE_A + 4 * HS_TIMEOUT + 400)
        bench.hooks.remove(watch)
        await self.disarm()
        request = first_sent(a, BT_L1REQ, start)
        if "fall" not in marks or request is None:
            raise CheckError("port %s reached L1 without leaving L0 or port A without L1REQ" % self.measured.name)
        self.fall_offset = marks["fall"] - taken
        self.request_offset = request - taken
        bench.log.info("undisturbed entry: port %s's ll_link_up fell %d cycles after A's flit was taken, "
                       "A's L1REQ on the lanes after %d", self.measured.name, self.fall_offset, self.request_offset)
        await bench.write(a, REG_CMD, CMD_WAKE)
        await wake_and_check(bench, model)
        await self.clear_irq()

        if self.case == "responder":
            await self.measure_wreq_trip()

    async def measure_wreq_trip(self):
        """Cycles from the setup of B's TARGET_WIDTH write to its WREQ on every active lane of A, in L0."""
        bench = self.bench
        probe = Attempt(None, None)
        self.attempt = probe
        probe.write = bench.cycle + 4
        self.write_target(probe.write)
        try:
            await bench.wait_until(lambda: probe.arrival is not None, 200, "B's WREQ at port A")
        finally:
            self.attempt = None
        self.write_to_arrival = probe.arrival - probe.write
        bench.log.info("B's WREQ on every lane of A %d cycles after the write's setup", self.write_to_arrival)
        self.model.width_change(self.initiator.name, NEW)
        await settle_and_compare(bench, self.model, negotiation_bound(bench), FULL, hold=0)
        await self.change_width(OLD)
        await self.clear_irq()

    async def change_width(self, width):
        await self.bench.set_target(self.initiator, width)
        self.model.width_change(self.initiator.name, width)
        await settle_and_compare(self.bench, self.model, negotiation_bound(self.bench), FULL, hold=0)

    # one attempt

    async def run(self, target):
        bench, model = self.bench, self.model
        a = bench.a
        retrains = [await bench.read(port, REG_CNT_RETRAIN) for port in bench.ports]
        attempt = Attempt(target, a.source.taken_total)
        attempt.start = bench.cycle
        self.attempts.append(attempt)
        self.attempt = attempt
        bench.hooks.append(self.watch)
        try:
            await self.arm()
            limit = IDLE_A + 4 * HS_TIMEOUT + negotiation_bound(bench) + 200
            try:
                await bench.wait_until(lambda: self.settled(attempt) or attempt.problems, limit,
                                       "an outcome at spacing %+d" % target)
            except CheckError as error:
                attempt.problems.append(str(error))
            if self.settled(attempt):
                attempt.settled = bench.cycle
            await self.disarm()
            try:
                await self.follow(attempt, retrains)
            except CheckError as error:
                attempt.problems.append(str(error))
                await self.recover(attempt, retrains)
        finally:
            bench.hooks.remove(self.watch)
            self.attempt = None
        attempt.end = bench.cycle
        self.check_blocks(attempt)
        self.check_irq(attempt)
        attempt.timeline = self.timeline(attempt)
        if attempt.problems:
            bench.log.info("spacing %+d: %s; %s", target, "; ".join(attempt.problems), attempt.timeline)
        await self.change_width(OLD)
        return attempt

    async def follow(self, attempt, retrains):
        """Takes the pair from the attempt's outcome to L0 at the new width and reads what it left."""
        bench, model = self.bench, self.model
        if attempt.l1 is not None:
            attempt.outcome = "l1"
            await wait_l1(bench, model, 200)
            await bench.write(bench.a, REG_CMD, CMD_WAKE)
            await wake_and_check(bench, model)
            rises = 1
        elif attempt.settled is None:
            raise CheckError("no outcome")
        else:
            measured = self.measured.name
            if self.case == "responder":
                attempt.outcome = "abandon" if measured in attempt.fall else "width"
            else:
                attempt.outcome = "both" if measured in attempt.fall or measured in attempt.quiesce else "width"
            model.width_change(self.initiator.name, NEW)
            await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
            rises = 0
        for port, before in zip(bench.ports, retrains):
            attempt.irq[port.name] = await bench.read(port, REG_IRQ_STATUS)
            count = await bench.read(port, REG_CNT_RETRAIN)
            if count != before + rises:
                attempt.problems.append("port %s: CNT_RETRAIN went from %d to %d, expected %d more"
                                        % (port.name, before, count, rises))
        await self.clear_irq()

    async def recover(self, attempt, retrains):
        """Back to L0 at the new width after an attempt that went wrong."""
        bench, model = self.bench, self.model
        bench.log.info("spacing %+d: %s", attempt.target, "; ".join(attempt.problems))
        try:
            try:
                await bench.wait_until(lambda: all(port.link_up for port in bench.ports), 4 * HS_TIMEOUT,
                                       "both ports in L0")
            except CheckError:
                for port in bench.ports:
                    await bench.write(port, REG_CMD, CMD_WAKE)
                await bench.wait_link_up(training_bound(bench) + 4 * HS_TIMEOUT)
            await self.disarm()
            counts = [await bench.read(port, REG_CNT_RETRAIN) for port in bench.ports]
            if counts != retrains:
                model.train()
            else:
                model.width_change(self.initiator.name, NEW)
            await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
            await self.clear_irq()
        except CheckError as error:
            raise CheckError("no way back after spacing %+d (%s): %s"
                             % (attempt.target, "; ".join(attempt.problems), error))

    # checks of one attempt

    def blocks(self, attempt, port, block_type, since=None):
        since = attempt.start if since is None else since
        return [(cycle, block) for cycle, block in sent_blocks(port, block_type, since) if cycle <= attempt.end]

    def check_blocks(self, attempt):
        bench = self.bench
        a, b = bench.a, bench.b
        problems = attempt.problems
        measured, initiator = self.measured, self.initiator
        name = measured.name

        # never a WREQ from a port out of L0
        for port in bench.ports:
            fall = attempt.fall.get(port.name)
            if fall is None:
                continue
            rise = attempt.rise.get(port.name)
            late = [cycle for cycle, _ in self.blocks(attempt, port, BT_WREQ) if cycle >= fall
                    and (rise is None or cycle < rise)]
            if late:
                problems.append("port %s sent WREQ in cycles %s while out of L0 (ll_link_up low from %d to %s)"
                                % (port.name, [cycle - attempt.meet for cycle in late], fall - attempt.meet,
                                   "never" if rise is None else rise - attempt.meet))
        if attempt.outcome is None or attempt.meet is None:
            return

        requests = self.blocks(attempt, initiator, BT_WREQ)
        l1req = self.blocks(attempt, a, BT_L1REQ)
        l1ack = self.blocks(attempt, b, BT_L1ACK)
        naks = [block.field("reason") for _, block in self.blocks(attempt, b, BT_L1NAK)]
        eidle = [port.name for port in bench.ports if self.blocks(attempt, port, BT_EIDLE)]

        if self.case == "responder" and attempt.arrival is not None:
            late = [cycle - attempt.meet for cycle, _ in l1req if cycle >= attempt.arrival]
            if late:
                problems.append("port A sent L1REQ at %s, after B's WREQ reached it at %+d"
                                % (late, attempt.arrival - attempt.meet))

        if attempt.outcome == "l1":
            fall = attempt.fall.get(name)
            rise = attempt.rise.get(name)
            if self.case == "responder":
                problems.append("port A reached L1 although B's WREQ reached it before its commit point")
            if fall != attempt.meet + 1:
                problems.append("port %s left L0 %s cycles after the meeting cycle, 1 in the undisturbed entry"
                                % (name, None if fall is None else fall - attempt.meet))
            elif attempt.l1 - fall > 4 * HS_TIMEOUT:
                problems.append("L1 reached %d cycles after port %s left L0, more than 4 x L1_HS_TIMEOUT"
                                % (attempt.l1 - fall, name))
            if initiator is measured:
                early = [cycle - attempt.meet for cycle, _ in requests if rise is None or cycle < rise]
                if early:
                    problems.append("port %s sent WREQ at %s, before it was back in L0 after the wake"
                                    % (initiator.name, early))
                if len(requests) != len(early) + 1:
                    problems.append("port %s sent %d WREQ after the wake, expected 1"
                                    % (initiator.name, len(requests) - len(early)))
            if len(l1req) != 1 or len(l1ack) != 1 or naks:
                problems.append("%d L1REQ from A, %d L1ACK and L1NAK reasons %s from B, expected one L1REQ "
                                "answered by L1ACK" % (len(l1req), len(l1ack), naks))
            return

        if eidle:
            problems.append("ports %s sent EIDLE although L1 was not reached" % eidle)
        if len(requests) != 1:
            problems.append("port %s sent %d WREQ for one negotiation" % (initiator.name, len(requests)))
        wack = first_sent(a, BT_WACK, attempt.start) if initiator is b else None

        if self.case == "answerer":
            if attempt.outcome == "both":
                problems.append("port B left L0 at %+d (ll_link_up low until %s) and also started its "
                                "negotiation" % (attempt.fall["B"] - attempt.meet, self.relative(attempt, "B")))
            if l1ack or naks != [NAK_BUSY]:
                problems.append("port B answered A's L1REQ with %d L1ACK and L1NAK reasons %s, expected one "
                                "L1NAK reason %d" % (len(l1ack), naks, NAK_BUSY))
            if len(l1req) != 1:
                problems.append("stimulus: port A sent %d L1REQ" % len(l1req))
            elif l1req[0][0] != attempt.taken + self.request_offset:
                problems.append("stimulus: port A's L1REQ %d cycles after its flit, %d in the undisturbed entry"
                                % (l1req[0][0] - attempt.taken, self.request_offset))
            self.check_abandon(attempt, a, wack)
        elif self.case == "requester":
            if attempt.outcome == "both":
                problems.append("port A left L0 at %s (ll_link_up low until %s, ll_quiesce_req from %s) and also "
                                "started its negotiation" % (self.relative(attempt, "A", attempt.fall),
                                                             self.relative(attempt, "A"),
                                                             self.relative(attempt, "A", attempt.quiesce)))
            if l1req or l1ack or naks:
                problems.append("%d L1REQ from A, %d L1ACK and L1NAK reasons %s from B, expected none"
                                % (len(l1req), len(l1ack), naks))
        else:
            if "B" in attempt.fall:
                problems.append("port B left L0 at %+d" % (attempt.fall["B"] - attempt.meet))
            if wack is None:
                problems.append("port A sent no WACK")
            if l1ack:
                problems.append("port B sent L1ACK")
            if attempt.outcome == "abandon":
                self.check_abandon(attempt, a, wack)
            elif "A" in attempt.quiesce:
                problems.append("port A raised ll_quiesce_req at %+d with ll_link_up high"
                                % (attempt.quiesce["A"] - attempt.meet))

    def check_abandon(self, attempt, port, wack):
        """A port that abandons its entry on a WREQ is back in L0 within the bound of the
        commit-point table, counted here from its WACK, by which it has taken the WREQ."""
        fall = attempt.fall.get(port.name)
        rise = attempt.rise.get(port.name)
        if fall is None:
            attempt.problems.append("stimulus: port %s never left L0" % port.name)
        elif rise is None or wack is None or rise > wack + ABANDON_BOUND:
            attempt.problems.append("port %s back in L0 at %s, its WACK at %s, expected within %d cycles of the WACK"
                                    % (port.name, self.relative(attempt, port.name),
                                       None if wack is None else wack - attempt.meet, ABANDON_BOUND))

    def check_irq(self, attempt):
        if not attempt.irq or attempt.outcome is None:
            return
        for port in self.bench.ports:
            irq = attempt.irq[port.name]
            abandoned = (attempt.outcome == "abandon" and port.name == "A") or (
                self.case == "answerer" and attempt.outcome in ("width", "both") and port.name == "A")
            if attempt.outcome != "l1" and irq & IRQ_L1_ENTERED:
                attempt.problems.append("port %s set IRQ_STATUS bit 6" % port.name)
            if abandoned != bool(irq & IRQ_L1_ABANDONED):
                attempt.problems.append("port %s: IRQ_STATUS 0x%03x, bit 8 expected %s"
                                        % (port.name, irq, "set" if abandoned else "clear"))

    def relative(self, attempt, name, marks=None):
        marks = attempt.rise if marks is None else marks
        return "never" if name not in marks else "%+d" % (marks[name] - attempt.meet)

    def timeline(self, attempt):
        """Blocks of both ports and their ll_link_up changes, in cycles from the meeting cycle."""
        if attempt.meet is None:
            return ""
        end = attempt.settled if attempt.settled is not None else attempt.end
        meet = attempt.meet
        parts = ["write access phase %s" % (None if attempt.write is None else attempt.access - meet)]
        if attempt.arrival is not None:
            parts.append("WREQ at A %+d" % (attempt.arrival - meet))
        for port in self.bench.ports:
            sent = ["%s %+d" % (block.name, cycle - meet) for cycle, block, _ in port.tx_blocks
                    if meet - 40 <= cycle <= end]
            parts.append("%s sent %s" % (port.name, ", ".join(sent) or "nothing"))
            if port.name in attempt.fall:
                parts.append("%s ll_link_up low from %+d to %s" % (port.name, attempt.fall[port.name] - meet,
                                                                   self.relative(attempt, port.name)))
        return "; ".join(parts)

    # verdict

    def analyse(self):
        bench = self.bench
        spacings = SPACINGS[self.case]
        early, late = OUTCOMES[self.case]
        points = {}
        for attempt in self.attempts:
            spacing = self.spacing(attempt)
            if spacing in spacings and spacing not in points:
                points[spacing] = attempt
        failures = []
        missing = [spacing for spacing in spacings if spacing not in points]
        if missing:
            failures.append("sweep: no attempt landed on spacings %s" % missing)

        # the last spacing of the leading run of the early outcome
        edge = None
        for spacing in spacings:
            if spacing not in points or points[spacing].outcome != early:
                break
            edge = spacing
        if edge is None or edge - spacings[0] + 1 < EDGE or spacings[-1] - edge < EDGE:
            failures.append("sweep: the last spacing with outcome %s is %s, which leaves fewer than %d spacings on "
                            "one side of it in %d to %d" % (early, edge, EDGE, spacings[0], spacings[-1]))
        elif self.case != "responder" and edge != 0:
            failures.append("sweep: the negotiation won up to spacing %+d, expected up to the meeting cycle, 0"
                            % edge)

        for spacing in spacings:
            attempt = points.get(spacing)
            if attempt is None:
                continue
            problems = list(attempt.problems)
            if self.case == "responder":
                expected = early if edge is not None and spacing <= edge else late
            else:
                expected = early if spacing <= 0 else late
            if attempt.outcome != expected:
                if self.case == "responder":
                    problems.append("outcome %s, expected %s as at the spacings after %s"
                                    % (attempt.outcome, expected, edge))
                else:
                    problems.append("outcome %s, expected %s" % (attempt.outcome, expected))
            if attempt.outcome in (early, late):
                self.record_cover(bench, attempt.outcome)
            bench.log.info("spacing %+3d: %s, IRQ_STATUS %s%s", spacing, attempt.outcome,
                           {key: "0x%03x" % value for key, value in attempt.irq.items()},
                           "; " + "; ".join(problems) if problems else "")
            if problems:
                bench.log.info("spacing %+d: %s", spacing, attempt.timeline)
            for text in problems:
                failures.append("spacing %+d: %s" % (spacing, text))
        return failures

    def record_cover(self, bench, outcome):
        if self.case == "answerer":
            if outcome == "width":
                bench.cover("negotiation start against a received L1REQ, L1NAK")
            else:
                bench.cover("negotiation start against a received L1REQ, L1 first")
        elif self.case == "requester":
            if outcome == "width":
                bench.cover("negotiation start against the L1 idle expiry, no entry")
            else:
                bench.cover("negotiation start against the L1 idle expiry, L1 first")
        elif outcome == "width":
            bench.cover("WREQ against the L1 idle expiry, no entry")
        else:
            bench.cover("WREQ against the L1 idle expiry, entry abandoned")


@cocotb.test()
@cocotb.parametrize(case=CASES)
async def width_start_meets_l1(dut, case):
    """A TARGET_WIDTH write placed cycle by cycle around an L1 entry.

    Port A requests L1 after 300 idle cycles, B's idle time is longer, and
    both link layers acknowledge 12 cycles after the request, with
    L1_HS_TIMEOUT 200. In the answerer case B takes a new target around the
    cycle it takes A's L1REQ, in the requester case A takes one around its
    own timer expiry, and in the responder case B takes one so that its WREQ
    reaches A around A's expiry. Up to the meeting cycle the negotiation
    must win (L1NAK reason 2 or no entry, and ll_link_up high at the port
    that starts it), after it L1 is reached and the negotiation runs after
    the wake. A port never sends WREQ out of L0, and A never sends L1REQ
    after B's WREQ has reached it.
    """
    timeouts = BenchTimeouts()
    timeouts.l1_idle = IDLE_A
    timeouts.l1_hs_timeout = HS_TIMEOUT
    bench, model = await make_pair(dut, timeouts=timeouts, variant=800 + CASES.index(case))
    await bring_up(bench, model)
    await bench.write(bench.b, REG_L1_IDLE, IDLE_B[case])
    for port in bench.ports:
        port.agent.ack_delay = ACK_DELAY
    await burst(bench)
    await stop_traffic(bench)

    # Hold every lane at the latency of this training, so each attempt meets the same alignment.
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.hold_present_latency()
    bench.log.info("lane latencies A->B %s, B->A %s", bench.channel_ab.latency, bench.channel_ba.latency)

    sweep = Sweep(bench, model, case)
    await sweep.calibrate()
    for target in SPACINGS[case]:
        for _ in range(TRIES):
            attempt = await sweep.run(target)
            spacing = sweep.spacing(attempt)
            if spacing == target:
                break
            bench.log.info("spacing %+d wanted, %s measured", target, spacing)
            if case == "responder" and spacing is not None:
                sweep.write_to_arrival += spacing - target

    failures = sweep.analyse()
    for port in bench.ports:
        port.agent.ack_delay = 0
    await burst(bench)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
    if failures:
        for text in failures:
            bench.log.error("%s", text)
        raise CheckError("%d failed checks over the sweep: %s" % (len(failures), "; ".join(failures[:6])))
