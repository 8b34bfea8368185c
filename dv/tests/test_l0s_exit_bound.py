"""When the receive L0s timer of a failing exit starts the training."""

import cocotb

from olv_flows import exit_with_late_lane, follower_widths
from olv_link import CheckError


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def receive_timer_bound(dut, width):
    """The exit of lane_locks_after_fts_run, with the training checked against the timer.

    The timer counts from the first cycle lane 0 is out of electrical idle,
    and the first cycle with ll_link_up low comes EXIT_TIMEOUT + 2 cycles
    later.
    """
    watch, timeouts = await exit_with_late_lane(dut, width)
    expiry = watch.eidle_fall[0] + timeouts.exit_timeout + 2
    watch.bench.log.info("port B: lane 0 out of electrical idle from cycle %d, ll_link_up low from %d, bound %d",
                         watch.eidle_fall[0], watch.link_fall, expiry)
    if watch.link_fall != expiry:
        raise CheckError("port B: ll_link_up low from cycle %d, %d cycles after lane 0 left electrical idle, "
                         "not EXIT_TIMEOUT (%d) + 2"
                         % (watch.link_fall, watch.link_fall - watch.eidle_fall[0], timeouts.exit_timeout))
