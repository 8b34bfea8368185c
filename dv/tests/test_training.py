"""Training with random lock times and latencies, and with failed lanes."""

import cocotb

from olv_const import (
    IRQ_LINK_DOWN,
    IRQ_LINK_UP,
    IRQ_RETRAIN,
    REG_CNT_RETRAIN,
    REG_IRQ_ENABLE,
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


@cocotb.test()
async def search_length_exact(dut):
    """Port A searches alone on dead lanes, and every try lasts exactly LOCK_TIMEOUT cycles."""
    bench, model = await make_pair(dut, variant=200)
    a = bench.a
    for port in bench.ports:
        await bench.program(port)

    # Both interrupt bits are taken through the same status path, so their
    # latency cancels and the rise-to-rise distance is the search itself.
    await bench.write(a, REG_IRQ_ENABLE, IRQ_RETRAIN)
    await bench.cycles(4)
    if a.irq:
        raise CheckError("port A: irq high before ENABLE")
    await bench.enable(a)
    model.enable("A")
    await bench.wait_until(lambda: a.irq, 64, "irq for the training entry")
    entry = bench.cycle

    await bench.write(a, REG_IRQ_ENABLE, IRQ_LINK_DOWN)
    await bench.cycles(4)
    if a.irq:
        raise CheckError("port A: irq still high with only the link-down bit enabled")
    tries = 3 if bench.builds[0].has_x2 else 2
    search = tries * bench.timeouts.lock_timeout
    await bench.wait_until(lambda: a.irq, search + 64, "irq for LINK_DOWN")
    measured = bench.cycle - entry
    bench.log.info("LINK_DOWN %d cycles after the training entry, %d tries", measured, tries)
    # Every try runs to its timeout, and the next one starts in the cycle
    # after, so the tries add up exactly. The step from the failed last try
    # into LINK_DOWN is not tied to a cycle, so we allow it one.
    if not search <= measured <= search + 1:
        raise CheckError("port A: search took %d cycles, %d tries of LOCK_TIMEOUT %d give %d"
                         % (measured, tries, bench.timeouts.lock_timeout, search))
