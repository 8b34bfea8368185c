"""A WREQ that reaches a port around the grant of its own L1REQ or L1ACK."""

import cocotb

from olv_const import (
    BLOCK_NAME,
    BT_EIDLE,
    BT_L1ACK,
    BT_L1NAK,
    BT_L1REQ,
    BT_WREQ,
    CMD_WAKE,
    CTRL_L1_EN,
    IRQ_L1_ABANDONED,
    IRQ_L1_ENTERED,
    LANES_OF_WIDTH,
    REG_CMD,
    REG_CNT_RETRAIN,
    REG_IRQ_STATUS,
    REG_L1_IDLE,
    WIDTH_NAME,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_blocks import Block
from olv_flows import (
    FULL,
    LONG_IDLE,
    bring_up,
    build_names,
    burst,
    first_sent,
    l1_bound,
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
from olv_model import Build

IRQ_ALL = 0x3FF
NAK_BUSY = 2

# A spacing is the cycle by which the WREQ has reached every active receive
# lane of the measured port, less the cycle its own block (L1REQ or L1ACK)
# is on its lanes in an undisturbed entry. The first spacing at which that
# block still goes out is the one whose WREQ meets the grant, and the sweep
# must hold EDGE spacings on each side of it.
SPACINGS = list(range(-16, 8))
EDGE = 4
TRIES = 3

# the quiesce acknowledgement of the port whose grant is swept
ACK_DELAY = 40
SHORT_IDLE = 200

# width before and after the initiator's negotiation
KINDS = {"x8_down": (WIDTH_X8, WIDTH_X4), "x4_up": (WIDTH_X4, WIDTH_X8)}
if all(Build.named(name).has_x2 for name in build_names()):
    KINDS["x4_down"] = (WIDTH_X4, WIDTH_X2)


class Attempt:
    """One L1 entry of port A with a WREQ timed for one spacing."""

    def __init__(self, sweep, target):
        self.sweep = sweep
        self.target = target
        self.start = sweep.bench.cycle
        self.quiesce_rise = None
        self.write = None
        self.target_write = None
        self.lanes = {}
        self.arrival = None
        self.fall = None
        self.rise = None
        self.problems = []
        self.timeline = ""
        self.irq = {}
        self.own = None
        self.requests = sweep.requester.tx_counts.get(BT_L1REQ, 0)

    @property
    def spacing(self):
        if self.arrival is None or self.quiesce_rise is None:
            return None
        return self.arrival - (self.quiesce_rise + self.sweep.grant_offset)

    @property
    def fall_latency(self):
        return None if self.fall is None or self.arrival is None else self.fall - self.arrival

    @property
    def rise_latency(self):
        return None if self.rise is None or self.arrival is None else self.rise - self.arrival


class Sweep:
    """Port A requests L1. In the requester case port B starts a width change
    toward A, and in the answerer case A withdraws by CMD.WAKE and starts one
    toward B, which answers. The measured port is the one that receives the
    WREQ."""

    def __init__(self, bench, model, case, kind):
        self.bench = bench
        self.model = model
        self.case = case
        self.old, self.new = KINDS[kind]
        a, b = bench.a, bench.b
        self.requester = a
        if case == "requester":
            self.initiator, self.measured, self.own_type = b, a, BT_L1REQ
        else:
            self.initiator, self.measured, self.own_type = a, b, BT_L1ACK
        self.grant_offset = None
        # cycles from the setup of the write that starts the WREQ to its arrival
        self.write_to_arrival = 9 if case == "requester" else 10
        self.attempt = None
        self.attempts = []
        self.measured.rx_watchers.append(self.watch_rx)

    # per cycle

    def watch_rx(self, cycle, data, mask):
        attempt = self.attempt
        if attempt is None or attempt.arrival is not None:
            return
        lanes = LANES_OF_WIDTH[self.old]
        for lane in range(lanes):
            if not (mask >> lane) & 1 or lane in attempt.lanes:
                continue
            block = Block(data >> (lane * self.bench.lane_w))
            if block.type == BT_WREQ and block.crc_ok and cycle > attempt.start:
                attempt.lanes[lane] = cycle
        if len(attempt.lanes) == lanes:
            attempt.arrival = max(attempt.lanes.values())

    def watch(self, cycle):
        attempt = self.attempt
        if attempt is None:
            return
        if attempt.quiesce_rise is None:
            if self.measured.quiesce_req:
                attempt.quiesce_rise = cycle
                self.schedule(cycle)
        elif attempt.fall is None and not self.measured.quiesce_req and cycle > attempt.quiesce_rise:
            attempt.fall = cycle
        if attempt.fall is not None and attempt.rise is None and self.measured.link_up:
            attempt.rise = cycle

        # in the answerer case the new target goes in while A waits for the answer
        if self.case == "answerer" and attempt.target_write is None:
            if self.requester.tx_counts.get(BT_L1REQ, 0) != attempt.requests:
                attempt.target_write = cycle + 1
                self.write_target(cycle + 1)

    def schedule(self, cycle):
        attempt = self.attempt
        when = cycle + self.grant_offset + attempt.target - self.write_to_arrival
        earliest = cycle + 1
        if attempt.target_write is not None:
            earliest = max(earliest, attempt.target_write + 3)
        if when < earliest:
            self.bench.log.info("the write for spacing %+d would fall in cycle %d, placed in %d",
                                attempt.target, when, earliest)
            when = earliest
        attempt.write = when
        if self.case == "requester":
            self.write_target(when)
        else:
            self.bench.write_at(self.requester, when, REG_CMD, CMD_WAKE)

    def write_target(self, when):
        self.model.set_target(self.initiator.name, self.new)
        self.bench.set_target_at(self.initiator, self.new, when)

    # set-up

    async def calibrate(self):
        """An undisturbed entry to L1 gives the cycles from ll_quiesce_req rising to our own block on the lanes."""
        bench, model = self.bench, self.model
        a = self.requester
        marks = {}

        def watch(cycle):
            for port in bench.ports:
                if port.quiesce_req and port.name not in marks:
                    marks[port.name] = cycle

        bench.hooks.append(watch)
        start = bench.cycle
        await bench.set_ctrl(a, a.ctrl | CTRL_L1_EN)
        await wait_l1(bench, model, l1_bound(bench))
        bench.hooks.remove(watch)
        await bench.set_ctrl(a, a.ctrl & ~CTRL_L1_EN)
        own = first_sent(self.measured, self.own_type, start)
        if own is None or self.measured.name not in marks:
            raise CheckError("port %s reached L1 without its %s on the lanes"
                             % (self.measured.name, "L1REQ" if self.case == "requester" else "L1ACK"))
        self.grant_offset = own - marks[self.measured.name]
        bench.log.info("undisturbed entry: port %s's %s on the lanes %d cycles after its ll_quiesce_req rose",
                       self.measured.name, "L1REQ" if self.case == "requester" else "L1ACK", self.grant_offset)
        await bench.write(a, REG_CMD, CMD_WAKE)
        await wake_and_check(bench, model)
        for port in bench.ports:
            await bench.write(port, REG_IRQ_STATUS, IRQ_ALL)

    async def change_width(self, width):
        await self.bench.set_target(self.initiator, width)
        self.model.width_change(self.initiator.name, width)
        await settle_and_compare(self.bench, self.model, negotiation_bound(self.bench), FULL, hold=0)

    # one attempt

    async def run(self, target):
        bench, model = self.bench, self.model
        a = self.requester
        timeouts = bench.timeouts
        attempt = Attempt(self, target)
        self.attempt = attempt
        self.attempts.append(attempt)
        retrains = [await bench.read(port, REG_CNT_RETRAIN) for port in bench.ports]
        attempt.start = bench.cycle
        bench.hooks.append(self.watch)
        try:
            await bench.set_ctrl(a, a.ctrl | CTRL_L1_EN)
            limit = timeouts.l1_idle + ACK_DELAY + 4 * timeouts.l1_hs_timeout + 200
            try:
                await bench.wait_until(lambda: attempt.rise is not None and attempt.arrival is not None
                                       and bench.cycle > (attempt.write or 0) + 2, limit,
                                       "port %s back in L0 after the WREQ" % self.measured.name)
            except CheckError as error:
                attempt.problems.append(str(error))
        finally:
            bench.hooks.remove(self.watch)
            self.attempt = None
        await bench.set_ctrl(a, a.ctrl & ~CTRL_L1_EN)
        if attempt.spacing is not None:
            self.write_to_arrival = attempt.arrival - attempt.write
        attempt.own = first_sent(self.measured, self.own_type, attempt.start)
        attempt.timeline = self.timeline(attempt)

        if attempt.problems:
            await self.recover(retrains)
            return attempt
        model.width_change(self.initiator.name, self.new)
        try:
            await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
        except CheckError as error:
            attempt.problems.append("width change to %s: %s" % (WIDTH_NAME[self.new], error))
            await self.recover(retrains)
            return attempt
        for port, before in zip(bench.ports, retrains):
            attempt.irq[port.name] = await bench.read(port, REG_IRQ_STATUS)
            await bench.write(port, REG_IRQ_STATUS, IRQ_ALL)
            count = await bench.read(port, REG_CNT_RETRAIN)
            if count != before:
                attempt.problems.append("port %s: CNT_RETRAIN went from %d to %d" % (port.name, before, count))
        self.check_blocks(attempt)
        await self.change_width(self.old)
        return attempt

    def timeline(self, attempt):
        """Blocks the measured port sent and received up to its return to L0, in cycles from the WREQ's arrival."""
        if attempt.arrival is None:
            return ""
        end = attempt.fall if attempt.fall is not None else self.bench.cycle
        port = self.measured
        # the receive log takes the cycle before the word is on the pins
        received = [(cycle + 1, block) for cycle, block, _ in port.rx_blocks]
        sent = [(cycle, block) for cycle, block, _ in port.tx_blocks]
        parts = []
        for label, log in (("received", received), ("sent", sent)):
            names = ["%s %+d" % (block.name, cycle - attempt.arrival) for cycle, block in log
                     if attempt.start <= cycle <= end]
            parts.append("%s %s" % (label, ", ".join(names) or "nothing"))
        return "port %s %s" % (port.name, "; ".join(parts))

    def check_blocks(self, attempt):
        bench = self.bench
        for port in bench.ports:
            if sent_blocks(port, BT_EIDLE, attempt.start):
                attempt.problems.append("port %s sent EIDLE" % port.name)
        a, b = bench.a, bench.b
        if self.case == "requester":
            answers = sent_blocks(b, BT_L1ACK, attempt.start)
            reasons = [block.field("reason") for _, block in sent_blocks(b, BT_L1NAK, attempt.start)]
            if answers:
                attempt.problems.append("stimulus: port B answered L1ACK, so A's L1REQ reached it before its WREQ "
                                        "went out")
            if attempt.own is not None and reasons != [NAK_BUSY]:
                attempt.problems.append("port B answered A's L1REQ during its negotiation with L1NAK reasons %s, "
                                        "expected one of reason %d" % (reasons, NAK_BUSY))
            if attempt.own is None and reasons:
                attempt.problems.append("port B sent L1NAK reasons %s without an L1REQ from A" % reasons)
        else:
            if sent_blocks(b, BT_L1NAK, attempt.start):
                attempt.problems.append("port B answered L1NAK")
            if first_sent(a, BT_L1REQ, attempt.start) is None:
                attempt.problems.append("stimulus: port A sent no L1REQ")
        # a WREQ handled on arrival is answered before the initiator's response timer runs out
        requests = len(sent_blocks(self.initiator, BT_WREQ, attempt.start))
        if requests != 1:
            attempt.problems.append("port %s sent %d WREQ blocks for one negotiation" % (self.initiator.name, requests))
        if attempt.own is not None and attempt.own != attempt.quiesce_rise + self.grant_offset:
            attempt.problems.append("port %s's %s on the lanes %d cycles after ll_quiesce_req rose, %d in the "
                                    "undisturbed entry" % (self.measured.name, BLOCK_NAME[self.own_type],
                                                           attempt.own - attempt.quiesce_rise, self.grant_offset))

    async def recover(self, retrains):
        """Back to L0 at the sweep's starting width after a point that went wrong."""
        bench, model = self.bench, self.model
        attempt = self.attempts[-1]
        bench.log.info("attempt for spacing %+d: %s; %s", attempt.target, "; ".join(attempt.problems), attempt.timeline)
        try:
            try:
                await bench.wait_until(lambda: all(port.link_up for port in bench.ports),
                                       4 * bench.timeouts.l1_hs_timeout, "both ports in L0")
            except CheckError:
                for port in bench.ports:
                    await bench.write(port, REG_CMD, CMD_WAKE)
                await bench.wait_link_up(training_bound(bench) + 4 * bench.timeouts.l1_hs_timeout)
            counts = [await bench.read(port, REG_CNT_RETRAIN) for port in bench.ports]
            if counts != retrains:
                model.train()
            else:
                model.width_change(self.initiator.name, self.new)
            await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
            for port in bench.ports:
                await bench.write(port, REG_IRQ_STATUS, IRQ_ALL)
            await self.change_width(self.old)
        except CheckError as error:
            raise CheckError("no way back after the attempt for spacing %+d (%s): %s"
                             % (attempt.target, "; ".join(attempt.problems), error))

    # verdict

    def analyse(self):
        bench = self.bench
        name = "port %s" % self.measured.name
        points = {}
        for attempt in self.attempts:
            spacing = attempt.spacing
            if spacing in SPACINGS and spacing not in points:
                points[spacing] = attempt
        failures = []
        missing = [spacing for spacing in SPACINGS if spacing not in points]
        if missing:
            failures.append("sweep: no attempt landed on spacings %s" % missing)

        sent = [spacing for spacing in SPACINGS if spacing in points and points[spacing].own is not None]
        coincidence = sent[0] if sent else None
        if coincidence is None or coincidence - SPACINGS[0] < EDGE or SPACINGS[-1] - coincidence < EDGE:
            failures.append("sweep: the first spacing with %s's own block on the lanes is %s, which leaves fewer "
                            "than %d spacings on one side of it in %d to %d"
                            % (name, coincidence, EDGE, SPACINGS[0], SPACINGS[-1]))
        else:
            late = [spacing for spacing in SPACINGS if spacing > coincidence and spacing in points
                    and points[spacing].own is None]
            if late:
                failures.append("%s sent no %s at spacings %s, after it did at %+d"
                                % (name, "L1REQ" if self.case == "requester" else "L1ACK", late, coincidence))

        # The specification gives no latency from the WREQ to L0, so the
        # points are compared with those at the ends of the window.
        ends = [points[spacing] for spacing in SPACINGS[:EDGE] + SPACINGS[-EDGE:] if spacing in points]
        reference = {}
        for field in ("fall_latency", "rise_latency"):
            values = sorted({getattr(attempt, field) for attempt in ends if not attempt.problems})
            if len(values) != 1:
                failures.append("reference: %s %s at the ends of the window is %s, not one value"
                                % (name, field.replace("_", " "), values or "never seen"))
            reference[field] = values[0] if values else None

        for spacing in SPACINGS:
            attempt = points.get(spacing)
            if attempt is None:
                continue
            if coincidence is None:
                side = "unknown"
            elif spacing < coincidence:
                side = "before"
            elif spacing == coincidence:
                side = "grant"
            else:
                side = "after"
            self.cover(side)
            problems = list(attempt.problems)
            for field, text in (("fall_latency", "ll_quiesce_req fell"), ("rise_latency", "ll_link_up rose")):
                value = getattr(attempt, field)
                if reference[field] is not None and value != reference[field]:
                    problems.append("%s %s cycles after the WREQ arrived, %d at the ends of the window"
                                    % (text, value, reference[field]))
            if attempt.fall_latency is not None and attempt.fall_latency >= bench.timeouts.l1_hs_timeout:
                problems.append("the return to L0 took L1_HS_TIMEOUT or longer")
            for port in bench.ports:
                irq = attempt.irq.get(port.name)
                if irq is None:
                    continue
                if irq & IRQ_L1_ENTERED:
                    problems.append("port %s set IRQ_STATUS bit 6" % port.name)
                # bit 8 belongs to an entry abandoned before the commit point
                abandoned = port is bench.a or (self.case == "answerer" and side == "before")
                if abandoned and not irq & IRQ_L1_ABANDONED:
                    problems.append("port %s: IRQ_STATUS 0x%03x without bit 8" % (port.name, irq))
            bench.log.info("spacing %+3d (%s): own block %s, WREQ at %s, ll_quiesce_req fell +%s, ll_link_up rose "
                           "+%s, IRQ_STATUS %s%s", spacing, side,
                           "none" if attempt.own is None else "at %+d" % (attempt.own - attempt.arrival),
                           attempt.arrival, attempt.fall_latency, attempt.rise_latency,
                           {key: "0x%03x" % value for key, value in attempt.irq.items()},
                           "; " + "; ".join(problems) if problems else "")
            if problems:
                bench.log.info("spacing %+d: %s", spacing, attempt.timeline)
            for text in problems:
                failures.append("spacing %+d (%s): %s" % (spacing, side, text))
        return failures

    def cover(self, side):
        bench = self.bench
        if self.case == "requester":
            if side == "before":
                bench.cover("WREQ at the requester before its L1REQ grant")
            elif side == "grant":
                bench.cover("WREQ at the requester in its L1REQ grant cycle")
            elif side == "after":
                bench.cover("WREQ at the requester after its L1REQ grant")
        else:
            if side == "before":
                bench.cover("WREQ at the answering end before its L1ACK grant")
            elif side == "grant":
                bench.cover("WREQ at the answering end in its L1ACK grant cycle")
            elif side == "after":
                bench.cover("WREQ at the answering end after its L1ACK grant")


@cocotb.test()
@cocotb.parametrize(case=["requester", "answerer"], kind=list(KINDS))
async def wreq_around_own_grant(dut, case, kind):
    """A WREQ reaches port A (requester) or port B (answering end) in each cycle around the grant of its own block.

    Port A requests L1 after a short idle time, with B's idle time long. In
    the requester case A's link layer acknowledges 40 cycles after the
    request and port B's TARGET_WIDTH write is placed so that its WREQ
    reaches A at each spacing around A's L1REQ. In the answerer case B's
    link layer acknowledges after 40 cycles, and A, which took a new
    TARGET_WIDTH after its L1REQ, withdraws by CMD.WAKE so that its WREQ
    reaches B around B's L1ACK. Each point must return the port to L0 with
    the same latency from the WREQ as at the ends of the window, complete
    the width change and leave L1 unentered.
    """
    variant = 700 + 10 * ["requester", "answerer"].index(case) + list(KINDS).index(kind)
    bench, model = await make_pair(dut, variant=variant)
    await bring_up(bench, model, l1=True)
    a, b = bench.a, bench.b
    await bench.set_ctrl(a, a.ctrl & ~CTRL_L1_EN)
    await bench.write(a, REG_L1_IDLE, SHORT_IDLE)
    await bench.write(b, REG_L1_IDLE, LONG_IDLE)
    bench.timeouts.l1_idle = SHORT_IDLE
    await burst(bench)
    await stop_traffic(bench)

    # Hold every lane at the latency of this training, so each attempt meets the same lane alignment.
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.hold_present_latency()
    bench.log.info("lane latencies A->B %s, B->A %s", bench.channel_ab.latency, bench.channel_ba.latency)

    sweep = Sweep(bench, model, case, kind)
    sweep.measured.agent.ack_delay = ACK_DELAY
    await sweep.calibrate()
    if sweep.old != WIDTH_X8:
        await sweep.change_width(sweep.old)

    for target in SPACINGS:
        for _ in range(TRIES):
            attempt = await sweep.run(target)
            if attempt.spacing == target:
                break
            bench.log.info("spacing %+d wanted, %s measured", target, attempt.spacing)

    failures = sweep.analyse()
    sweep.measured.agent.ack_delay = 0
    await burst(bench)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
    if failures:
        for text in failures:
            bench.log.error("%s", text)
        raise CheckError("%d failed checks over the sweep: %s" % (len(failures), "; ".join(failures[:6])))
