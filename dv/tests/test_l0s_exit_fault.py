"""A receive L0s exit that must fail: one lane locks only after the FTS run."""

import cocotb

from olv_flows import exit_with_late_lane, follower_widths


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def lane_locks_after_fts_run(dut, width):
    watch, timeouts = await exit_with_late_lane(dut, width)
    watch.bench.log.info("port B: lane 0 out of electrical idle from cycle %d, ll_link_up low from %d, "
                         "EXIT_TIMEOUT %d", watch.eidle_fall[0], watch.link_fall, timeouts.exit_timeout)
