"""ENABLE cleared at port B with no flit held in the cycle after the access phase, while a flit completes there."""

import cocotb

from olv_flows import follower_widths
from test_disable_hold import HoldPlan, hold_pair


@cocotb.test()
@cocotb.parametrize(width=follower_widths())
async def flit_completed_after_clear(dut, width):
    """A flit's last slot enters port B's assembly in the cycle after the access phase, in L0.

    No flit may be first presented after that cycle, so the flit is dropped
    whole and reported. B's link layer either keeps m_rx_ready high or
    holds it low from the cycle after that.
    """
    cases = await hold_pair(dut, width, 90 + width, hold_drops=False)
    await cases.run(HoldPlan("last slot after the access phase, no hold", -2, 0, phase="after"))
    await cases.run(HoldPlan("last slot after the access phase, hold from 2 after it", -2, 10, phase="after"))
    await cases.finish()
