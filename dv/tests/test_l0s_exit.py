"""Receive side of the L0s exit: lanes whose first locked FTS comes late in the run, or at another latency."""

import cocotb

from olv_blocks import Block
from olv_const import BT_EIDLE, BT_FTS, LANES_OF_WIDTH, REG_CNT_RETRAIN, REG_L0S_EXIT, WIDTH_NAME, WIDTH_X8
from olv_flows import (
    EXIT_REPORT_WAIT,
    FULL,
    bring_up_follower,
    check_clean_exit,
    entry_bound,
    exit_counters,
    exit_timeouts,
    follower_widths,
    in_l0s,
    l0s_exit,
    latency_window,
    make_pair,
    negotiation_bound,
    resume_after_exit_fault,
    set_transmit_width,
    settle_and_compare,
    training_bound,
)
from olv_link import CheckError

WIDTHS = follower_widths()

# relock time of the lanes that are not under test
PROMPT_RELOCK = 3

LATE_CASES = [("a", 0), ("a", 1), ("a", 2), ("b", 0), ("b", 1), ("b", 2), ("c", 0), ("c", 1)]


async def finish(bench):
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
@cocotb.parametrize((("case", "slack"), LATE_CASES), width=WIDTHS)
async def late_lane_in_fts_run(dut, case, slack, width):
    """The last active lane's first locked word is one of the last two FTS of the run.

    With 12 FTS, the other lanes relock 3 cycles after their electrical idle
    ends. The last lane relocks 10 cycles after (case a, locked for the last
    two FTS) or 11 cycles after (case b, the last FTS only), or 10 cycles
    after at a latency one earlier than before and than the other lanes
    (case c, the last FTS only, its chunk of the flit a cycle early).
    Training puts every lane at the late end of the window, so B's
    alignment has no slack. A first exit moves every lane slack cycles
    earlier, which the alignment does not follow.
    """
    bench, model = await make_pair(dut, timeouts=exit_timeouts(12), variant=16 * width + 2 * ord(case) + slack)
    _, high = latency_window(bench)
    bench.channel_ab.hold_latency({lane: high for lane in range(8)})
    bench.b.source.set_rate(0.0)
    await bring_up_follower(bench, model, width)
    lanes = LANES_OF_WIDTH[width]
    before = high - slack
    start = await exit_counters(bench, bench.b)

    # every lane to its latency before the exit under test
    await l0s_exit(bench, model, {lane: (PROMPT_RELOCK, before) for lane in range(lanes)})
    await check_clean_exit(bench, start)

    late = lanes - 1
    plan = {lane: (PROMPT_RELOCK, before) for lane in range(lanes)}
    plan[late] = {"a": (10, before), "b": (11, before), "c": (10, before - 1)}[case]
    watch = await l0s_exit(bench, model, plan)
    watch.check_plan(plan)
    wanted = 2 if case == "a" else 1
    if watch.fts_count(late) != wanted or watch.fts[late][-1] + 1 != watch.first_data[late]:
        raise CheckError("bench: lane %d delivered FTS in %s while locked, wanted the last %d of the run"
                         % (late, watch.fts[late], wanted))
    ahead = watch.first_data[0] - watch.first_data[late]
    if ahead != int(case == "c"):
        raise CheckError("bench: lane %d's chunk of the flit came %d cycles before lane 0's" % (late, ahead))
    await check_clean_exit(bench, start)
    await finish(bench)


@cocotb.test()
async def early_chunks_with_last_fts(dut):
    """The early lanes carry their chunks of the flit in the cycle of a late lane's last FTS.

    With 11 FTS, lanes 0, 2, 3, 5, 6 and 7 relock at the early end of the
    window, lane 1 at the late end and lane 4 in the middle, where it was
    before. Lane 4 locks 8 cycles after its electrical idle ends, so it is
    locked for the last three FTS.
    """
    bench, model = await make_pair(dut, timeouts=exit_timeouts(11), variant=3)
    low, high = latency_window(bench)
    middle = low + 1
    trained = {lane: high for lane in range(8)}
    trained[4] = middle
    bench.channel_ab.hold_latency(trained)
    bench.b.source.set_rate(0.0)
    await bring_up_follower(bench, model, WIDTH_X8)
    start = await exit_counters(bench, bench.b)

    plan = {lane: (PROMPT_RELOCK, low) for lane in range(8)}
    plan[1] = (PROMPT_RELOCK, high)
    plan[4] = (8, middle)
    watch = await l0s_exit(bench, model, plan)
    watch.check_plan(plan)
    if watch.fts_count(4) != 3 or watch.fts[4][-1] + 1 != watch.first_data[4]:
        raise CheckError("bench: lane 4 delivered FTS in %s while locked, wanted the last three" % watch.fts[4])
    if any(watch.first_data[lane] != watch.fts[4][-1] for lane in (0, 2, 3, 5, 6, 7)):
        raise CheckError("bench: the early lanes' chunks did not come with lane 4's last FTS")
    await check_clean_exit(bench, start)
    await finish(bench)


@cocotb.test()
async def random_relock_exits(dut):
    """Thirty exits at x8, x4 and x2 with random relock times, latencies and FTS counts.

    Every active lane relocks 3 to 8 cycles after its electrical idle ends,
    at any latency of the window, and FTS_COUNT is at least the longest
    relock time plus 3, so every lane delivers an FTS while locked and every
    exit must complete. The slack logged for an exit is how far the latest
    latency since training or the last width change lies beyond the
    latest relock latency of the exit.
    """
    bench, model = await make_pair(dut, variant=5)
    rng = bench.rng
    a, b = bench.a, bench.b
    low, high = latency_window(bench)
    longest = 8
    b.source.set_rate(0.0)
    await bring_up_follower(bench, model)
    start = await exit_counters(bench, b)
    order = list(WIDTHS)
    rng.shuffle(order)
    latest = max(bench.channel_ab.latency)
    slacks = {}
    exits = 30
    for index in range(exits):
        width = order[index * len(order) // exits]
        lanes = LANES_OF_WIDTH[width]
        if width != model.ports["A"].tx_width:
            await set_transmit_width(bench, model, width)
            latest = max(bench.channel_ab.latency[:lanes])

        # half of the exits at the smallest count the relation allows
        fts_count = longest + 3 if rng.random() < 0.5 else rng.randint(longest + 4, longest + 8)
        bench.timeouts.fts_count = fts_count
        await bench.write(a, REG_L0S_EXIT, fts_count | (bench.timeouts.exit_timeout << 16))

        top = rng.randint(low, high)
        plan = {lane: (rng.randint(3, longest), rng.randint(low, top)) for lane in range(lanes)}
        lane = rng.randrange(lanes)
        plan[lane] = (plan[lane][0], top)
        slack = max(0, latest - top)
        slacks[slack] = slacks.get(slack, 0) + 1
        latest = max(latest, top)

        flits = rng.randint(1, 4)
        bench.log.info("exit %d at %s: FTS_COUNT %d, %d flits, slack %d, relock plan %s",
                       index, WIDTH_NAME[width], fts_count, flits, slack, plan)
        watch = await l0s_exit(bench, model, plan, flits=flits, delay=rng.randint(0, 20))
        watch.check_plan(plan)
        short = [lane for lane in range(lanes) if not watch.fts_count(lane)]
        if short:
            raise CheckError("bench: lanes %s delivered no FTS while locked" % short)
    bench.log.info("exits by slack: %s", slacks)
    await check_clean_exit(bench, start)
    await finish(bench)


class LockLossAfterExit:
    """Takes lock away from a lane on B's pins in the cycle after a watched lane's first locked FTS.

    Runs as a bench hook, which sees B's lane pins as the PHY model has set
    them for the next cycle.
    """

    def __init__(self, bench, watched, dropped, latency):
        self.bench = bench
        self.watched = watched
        self.dropped = dropped
        self.latency = latency
        self.fts_pins = None
        self.dropped_pins = None

    def __call__(self, cycle):
        b = self.bench.b
        pins = cycle + 1
        if self.fts_pins is None:
            bit = 1 << self.watched
            if b.next_rx_lock & bit and b.next_rx_ctrl & bit:
                word = b.next_rx_data >> (self.watched * self.bench.lane_w)
                block = Block(word)
                if block.type == BT_FTS and block.crc_ok:
                    self.fts_pins = pins
                    self.bench.channel_ab.drop_lock([self.dropped], 2, relock_latency=self.latency)
        elif self.dropped_pins is None and pins == self.fts_pins + 1:
            if b.next_rx_lock & (1 << self.dropped):
                raise CheckError("bench: lane %d still locked in cycle %d" % (self.dropped, pins))
            self.dropped_pins = pins


@cocotb.test()
@cocotb.parametrize(width=WIDTHS)
async def lock_lost_after_exit(dut, width):
    """A lane loses lock in the first slot after an L0s exit, which is a receive fault in L0.

    As case b of late_lane_in_fts_run without slack, the last active lane's
    only locked FTS is the last of the run, so the exit completes in the
    cycle of that FTS and the next slot carries the flit. Lane 0 loses lock
    for two cycles in that slot. The receiver follows the peer no longer, so
    B must train at once, report what it drops, and come back to L0.
    """
    bench, model = await make_pair(dut, timeouts=exit_timeouts(12), variant=width)
    _, high = latency_window(bench)
    bench.channel_ab.hold_latency({lane: high for lane in range(8)})
    a, b = bench.a, bench.b
    b.source.set_rate(0.0)
    await bring_up_follower(bench, model, width)
    lanes = LANES_OF_WIDTH[width]
    start = await exit_counters(bench, b)

    late = lanes - 1
    plan = {lane: (PROMPT_RELOCK, high) for lane in range(lanes)}
    plan[late] = (11, high)
    loss = LockLossAfterExit(bench, late, 0, high)
    bench.hooks.append(loss)
    a.scoreboard.drops_allowed = True
    try:
        watch = await l0s_exit(bench, model, plan, flits=4, training_expected=True)
    finally:
        bench.hooks.remove(loss)
    watch.check_plan(plan)
    if loss.dropped_pins is None or watch.fts[late] != [loss.fts_pins]:
        raise CheckError("bench: lane 0 lost lock in %s, lane %d's FTS while locked %s"
                         % (loss.dropped_pins, late, watch.fts[late]))
    if watch.link_fall > loss.dropped_pins + 4:
        raise CheckError("port B: ll_link_up fell in cycle %d, lane 0 lost lock in %d"
                         % (watch.link_fall, loss.dropped_pins))

    await resume_after_exit_fault(bench, model, {"B": start})


class LockLossAfterEidle:
    """Takes lock away from a lane on B's pins a set number of cycles after the peer's EIDLE reaches lane 0."""

    def __init__(self, bench, dropped, offset, latency):
        self.bench = bench
        self.dropped = dropped
        self.offset = offset
        self.latency = latency
        self.eidle_pins = None
        self.dropped_pins = None

    def __call__(self, cycle):
        b = self.bench.b
        pins = cycle + 1
        if self.eidle_pins is None:
            if b.next_rx_lock & 1 and b.next_rx_ctrl & 1:
                block = Block(b.next_rx_data)
                if block.type == BT_EIDLE and block.crc_ok and not block.field("eidle_l1"):
                    self.eidle_pins = pins
        elif self.dropped_pins is None and pins == self.eidle_pins + self.offset:
            self.bench.channel_ab.drop_lock([self.dropped], 1, relock_latency=self.latency)
            self.dropped_pins = pins + 1


@cocotb.test()
async def lock_lost_as_following_starts(dut):
    """A lane loses lock for one cycle 1 to 10 cycles after the peer's EIDLE with target L0s arrives.

    Depending on the cycle, B either still checks its lanes and trains on
    the loss, or already follows the peer and realigns the lane on the FTS
    blocks of the exit. Either way the flits that A then sends must reach B,
    once and in order, and B must never sit in L0 without delivering them.
    """
    bench, model = await make_pair(dut, timeouts=exit_timeouts(12), variant=7)
    _, high = latency_window(bench)
    bench.channel_ab.hold_latency({lane: high for lane in range(8)})
    a, b = bench.a, bench.b
    b.source.set_rate(0.0)
    await bring_up_follower(bench, model, WIDTH_X8)
    outcomes = []
    for offset in range(1, 11):
        # A awake first, so its next entry sends the EIDLE under test
        target = a.scoreboard.delivered_total + 1
        a.source.set_rate(1.0, limit=a.source.taken_total + 1)
        await bench.wait_until(lambda: a.scoreboard.delivered_total >= target,
                               bench.timeouts.exit_timeout + bench.phy_config.p0s_exit_latency + 200,
                               "a flit delivered at port B")
        start = await exit_counters(bench, b)
        loss = LockLossAfterEidle(bench, 1, offset, high)
        bench.hooks.append(loss)
        a.scoreboard.drops_allowed = True
        try:
            await bench.wait_until(lambda: loss.dropped_pins is not None, entry_bound(bench) + 200,
                                   "lane 1's lock loss after the EIDLE")
            await bench.wait_until(lambda: b.link_up and in_l0s(bench, model, a),
                                   training_bound(bench) + entry_bound(bench) + 200, "port A in L0s with B up")
        finally:
            bench.hooks.remove(loss)
        bench.log.info("offset %d: EIDLE on lane 0 in cycle %d, lane 1 unlocked in %d, A in L0s by %d",
                       offset, loss.eidle_pins, loss.dropped_pins, bench.cycle)
        target = a.scoreboard.delivered_total + 4
        a.source.set_rate(1.0, limit=a.source.taken_total + 4)
        limit = training_bound(bench) + bench.timeouts.exit_timeout + bench.phy_config.p0s_exit_latency + 200
        await bench.wait_until(lambda: a.scoreboard.delivered_total >= target, limit, "4 flits delivered at port B")
        await bench.cycles(EXIT_REPORT_WAIT)
        trained = await bench.read(b, REG_CNT_RETRAIN) - start["retrain"]
        outcomes.append((offset, trained))
        if trained:
            model.train()
            await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    a.scoreboard.drops_allowed = False
    bench.log.info("lock loss offset after the EIDLE and trainings at B: %s", outcomes)
    await finish(bench)
