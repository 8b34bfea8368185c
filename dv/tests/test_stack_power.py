"""L1 entry and wake from either end, and a reset of one port while the other is in L1."""

import cocotb

from olv_const import (
    CMD_WAKE,
    IRQ_L1_ENTERED,
    IRQ_L1_EXITED,
    IRQ_LINK_DOWN,
    LINK_DOWN,
    LINK_L1,
    PS_P1,
    REG_CMD,
    REG_IRQ_STATUS,
    REG_L1_IDLE,
)
from olv_phy import ALL_LANES
from rpl_traffic import CheckError
from test_stack_traffic import check_rpl_counters, make_bench

# an L1 idle time that keeps a port from requesting L1 itself
LONG_IDLE = 60000


def in_l1_phy(port):
    return port.tx_power.mask_in(PS_P1) == ALL_LANES and port.rx_power.mask_in(PS_P1) == ALL_LANES


def l1_bound(bench):
    """Idle time, quiesce, handshake, EIDLE and guard at both ends, with a margin for the last ACK flits."""
    timeouts = bench.timeouts
    return timeouts.l1_idle + 4 * timeouts.l1_hs_timeout + 400


async def wait_l1(bench, what):
    await bench.wait_until(lambda: all(in_l1_phy(port) for port in bench.ports), l1_bound(bench),
                           "every lane in P1 (%s)" % what)
    for port in bench.ports:
        status = await bench.status(port)
        if status["link"] != LINK_L1:
            raise CheckError("port %s: lanes in P1 but link state %d (%s)" % (port.name, status["link"], what))
        if port.link_up or not port.quiesce_req:
            raise CheckError("port %s in L1 with ll_link_up %d, ll_quiesce_req %d"
                             % (port.name, port.link_up, port.quiesce_req))
        if not port.tl_up:
            raise CheckError("port %s: RPL not running in L1" % port.name)


async def wake(bench, port, how):
    """Wake from port, by a payload presented at its RPL or by CMD.WAKE at its LPM."""
    bench.record("wake from %s by %s" % (port.name, how))
    if how == "payload":
        port.sender.set_rate(1.0, limit=port.sender.taken_total + 1)
    else:
        await bench.lpm_write(port, REG_CMD, CMD_WAKE)
    # a wake in L1 reaches training within 2 cycles, then the training bound
    await bench.wait_running(bench.training_bound() + 64, "wake from %s by %s" % (port.name, how))
    await bench.wait_widths(bench.negotiation_bound(), "after the wake")


@cocotb.test()
async def l1_entry_and_wake(dut):
    """L1 requested by either end, woken by either end with a payload or CMD.WAKE, traffic between."""
    bench = await make_bench(dut, variant=20, l1=True)
    plans = [("A", "A", "payload"), ("A", "B", "payload"), ("B", "B", "wake"), ("B", "A", "wake")]
    bench.rng.shuffle(plans)
    for requester, waker, how in plans:
        # the other end waits long, so the requester's idle timer expires first
        for port in bench.ports:
            await bench.lpm_write(port, REG_L1_IDLE, bench.timeouts.l1_idle if port.name == requester
                                  else LONG_IDLE)
            await bench.lpm_write(port, REG_IRQ_STATUS, 0x3FF)
        bench.start_traffic(0.3, 1.0)
        await bench.cycles(bench.rng.randint(200, 500))
        await bench.drain()
        await wait_l1(bench, "requested by %s" % requester)
        bench.record("L1 requested by %s" % requester)
        await bench.idle(bench.rng.randint(20, 200))
        await wake(bench, bench.a if waker == "A" else bench.b, how)
        for port in bench.ports:
            irq = await bench.lpm_read(port, REG_IRQ_STATUS)
            if irq & (IRQ_L1_ENTERED | IRQ_L1_EXITED) != IRQ_L1_ENTERED | IRQ_L1_EXITED:
                raise CheckError("port %s: LPM IRQ_STATUS 0x%03x lacks L1 entered or exited" % (port.name, irq))
    await bench.drain()
    bench.final_checks()
    await check_rpl_counters(bench)
    for port in bench.ports:
        if port.flushes:
            raise CheckError("port %s: flush around L1" % port.name)
        faults = [cycle for cycle, quiesced in port.fall_quiesced if not quiesced]
        if faults:
            raise CheckError("port %s: ll_link_up fell without quiesce at %s" % (port.name, faults))


@cocotb.test()
async def reset_in_l1(dut):
    """Port B is reset while A is in L1: A flushes and reports, nothing is delivered wrong."""
    bench = await make_bench(dut, variant=21, l1=True)
    bench.start_traffic(0.5, 1.0)
    await bench.cycles(400)
    await bench.drain()
    await wait_l1(bench, "before the reset")
    flushes = bench.a.flushes
    await bench.reset_port(bench.b, bench.rng.randint(2, 30), l1=True)
    bench.record("reset of B with A in L1")
    await bench.wait_running(bench.training_bound() + bench.init_bound() + 200, "the reset of B")
    if bench.a.flushes != flushes + 1:
        raise CheckError("port A: %d flushes reported after the reset of B, expected 1" % (bench.a.flushes - flushes))
    bench.start_traffic(0.5, 1.0)
    await bench.cycles(500)
    await bench.drain()
    bench.final_checks()
    await check_rpl_counters(bench)
    for port in bench.ports:
        if port.receiver.delivered_per_vc == [0] * bench.num_vc:
            raise CheckError("port %s: nothing delivered" % port.name)


@cocotb.test()
async def reset_in_l1_with_wake(dut):
    """A wakes with a payload while B is held in reset: A's training ends in LINK_DOWN, and when B comes
    back A leaves it and flushes. A payload that A's RPL took before the flush may be lost with it."""
    bench = await make_bench(dut, variant=22, l1=True)
    bench.start_traffic(0.5, 1.0)
    await bench.cycles(300)
    await bench.drain()
    await wait_l1(bench, "before the reset")
    await bench.lpm_write(bench.a, REG_IRQ_STATUS, 0x3FF)
    bench.set_reset(bench.b, 0)
    await bench.cycles(4)
    sender = bench.a.sender
    sender.set_rate(1.0, limit=sender.taken_total + bench.rng.randint(1, 4))
    # B stays in reset longer than A's whole training
    await bench.wait_status_link(bench.a, LINK_DOWN, bench.training_bound() + 64, "A's training with B in reset")
    irq = await bench.lpm_read(bench.a, REG_IRQ_STATUS)
    if not irq & IRQ_LINK_DOWN:
        raise CheckError("A in LINK_DOWN with LPM IRQ_STATUS 0x%03x" % irq)
    bench.record("link-down reported while the peer is in reset")
    flushes = bench.a.flushes
    await bench.reset_port(bench.b, 0, l1=True)
    await bench.wait_running(bench.training_bound() + bench.init_bound() + 200, "the reset of B")
    if bench.a.flushes != flushes + 1:
        raise CheckError("port A: %d flushes reported after the reset of B, expected 1" % (bench.a.flushes - flushes))
    bench.start_traffic(0.5, 1.0)
    await bench.cycles(400)
    await bench.drain()
    bench.final_checks()
    await check_rpl_counters(bench)
    bench.log.info("payloads of A lost with the reported flush: %d", bench.b.scoreboard.lost_total)
