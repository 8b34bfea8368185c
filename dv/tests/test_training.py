"""Training with random lock times and latencies, and with failed lanes."""

import cocotb

from olv_const import (
    IRQ_LINK_UP,
    IRQ_RETRAIN,
    REG_CNT_RETRAIN,
    REG_IRQ_STATUS,
)
from olv_flows import bring_up, make_pair
from olv_link import CheckError


@cocotb.test()
async def clean_training(dut):
    bench, model = await make_pair(dut)
    await bring_up(bench, model)
    for port in bench.ports:
        irq = await bench.read(port, REG_IRQ_STATUS)
        if irq & (IRQ_LINK_UP | IRQ_RETRAIN) != IRQ_LINK_UP | IRQ_RETRAIN:
            raise CheckError("port %s: IRQ_STATUS 0x%03x lacks link up or training" % (port.name, irq))
        count = await bench.read(port, REG_CNT_RETRAIN)
        if count != 1:
            raise CheckError("port %s: CNT_RETRAIN %d after one training" % (port.name, count))
    bench.final_checks()


@cocotb.test()
@cocotb.parametrize(lane=list(range(8)), both=[False, True])
async def dead_lane_training(dut, lane, both):
    """One lane never locks, in the A-to-B direction or in both."""
    bench, model = await make_pair(dut, variant=lane * 2 + int(both))
    bench.kill_lanes(bench.a, [lane])
    model.fail_lanes("A", [lane])
    if both:
        other = bench.rng.randrange(8)
        bench.kill_lanes(bench.b, [other])
        model.fail_lanes("B", [other])
        bench.log.info("dead lanes: A->B %d, B->A %d", lane, other)
    await bring_up(bench, model)
    bench.final_checks()


@cocotb.test()
@cocotb.parametrize(lane=[0, 3, 6], transmit=[True, False])
async def power_never_acknowledged(dut, lane, transmit):
    """A lane of port A whose PHY never acknowledges a power request."""
    bench, model = await make_pair(dut, variant=100 + lane * 2 + int(transmit))
    bench.stick_power(bench.a, [lane], transmit=transmit)
    model.fail_lanes("A" if transmit else "B", [lane])
    await bring_up(bench, model)
    bench.final_checks()
