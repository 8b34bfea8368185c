"""Receive L0s exits that must fail: a lane locks only after the FTS run, or loses lock in the slots the exit skips."""

import cocotb

from olv_blocks import Block
from olv_const import BT_FTS, LANES_OF_WIDTH
from olv_flows import (
    bring_up_follower,
    exit_counters,
    exit_timeouts,
    exit_with_late_lane,
    follower_widths,
    l0s_exit,
    latency_window,
    make_pair,
    resume_after_exit_fault,
)
from olv_link import CheckError


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def lane_locks_after_fts_run(dut, width):
    watch, timeouts = await exit_with_late_lane(dut, width)
    watch.bench.log.info("port B: lane 0 out of electrical idle from cycle %d, ll_link_up low from %d, "
                         "EXIT_TIMEOUT %d", watch.eidle_fall[0], watch.link_fall, timeouts.exit_timeout)


# relock time of the lanes that are not under test
PROMPT_RELOCK = 3


class LockGlitchInSkippedSlots:
    """Takes lock from a lane on B's pins for the two cycles after a watched lane's first locked FTS.

    The lane relocks in the third cycle at the given latency. Runs as a bench
    hook, which sees B's lane pins as the PHY model has set them for the
    next cycle.
    """

    def __init__(self, bench, watched, dropped, latency):
        self.bench = bench
        self.watched = watched
        self.dropped = dropped
        self.latency = latency
        self.fts_pins = None
        self.lock_after = {}

    def __call__(self, cycle):
        b = self.bench.b
        pins = cycle + 1
        if self.fts_pins is None:
            bit = 1 << self.watched
            if b.next_rx_lock & bit and b.next_rx_ctrl & bit:
                block = Block(b.next_rx_data >> (self.watched * self.bench.lane_w))
                if block.type == BT_FTS and block.crc_ok:
                    self.fts_pins = pins
                    channel = self.bench.channel_ab
                    channel.plan_relock(self.dropped, 1, self.latency)
                    channel.drop_lock([self.dropped], 1, relock_latency=self.latency)
        elif pins - self.fts_pins <= 3:
            self.lock_after[pins - self.fts_pins] = bool(b.next_rx_lock & (1 << self.dropped))

    def check(self):
        if self.fts_pins is None or self.lock_after != {1: False, 2: False, 3: True}:
            raise CheckError("bench: lane %d lock after the watched FTS in %s: %s, wanted unlocked for two cycles"
                             % (self.dropped, self.fts_pins, self.lock_after))


@cocotb.test()
@cocotb.parametrize(relock=("same", "earlier"), width=follower_widths())
async def lock_lost_in_skipped_slots(dut, relock, width):
    """A lane loses lock in the two slots that the exit marks empty, which is a receive fault in L0.

    Training puts every lane at the late end of the window. In the exit the
    last active lane relocks at the early end, 9 cycles after its electrical
    idle ends, so its only locked FTS is the last of the run and its new
    delay is 2. The exit applies in the cycle of that FTS and marks the next
    two slots empty. Lane 0, at delay 0, is unlocked in exactly those two
    cycles and relocks at its old latency (same) or one cycle earlier
    (earlier). B no longer follows the peer, so it must train at once and
    must never present a flit assembled from lane 0's shifted words.
    """
    bench, model = await make_pair(dut, timeouts=exit_timeouts(12), variant=4 * width + (relock == "earlier"))
    low, high = latency_window(bench)
    bench.channel_ab.hold_latency({lane: high for lane in range(8)})
    a, b = bench.a, bench.b
    b.source.set_rate(0.0)
    await bring_up_follower(bench, model, width)
    lanes = LANES_OF_WIDTH[width]
    start = await exit_counters(bench, b)

    late = lanes - 1
    plan = {lane: (PROMPT_RELOCK, high) for lane in range(lanes)}
    plan[late] = (9, low)
    glitch = LockGlitchInSkippedSlots(bench, late, 0, high if relock == "same" else high - 1)
    bench.hooks.append(glitch)
    a.scoreboard.drops_allowed = True
    try:
        watch = await l0s_exit(bench, model, plan, flits=4, training_expected=True)
    finally:
        bench.hooks.remove(glitch)
    watch.check_plan(plan)
    glitch.check()
    if watch.fts[late] != [glitch.fts_pins]:
        raise CheckError("bench: lane %d delivered FTS in %s while locked, wanted only the last of the run"
                         % (late, watch.fts[late]))
    if watch.link_fall > glitch.fts_pins + 6:
        raise CheckError("port B: ll_link_up fell in cycle %d, lane 0 was unlocked in %d and %d"
                         % (watch.link_fall, glitch.fts_pins + 1, glitch.fts_pins + 2))

    await resume_after_exit_fault(bench, model, {"B": start})
