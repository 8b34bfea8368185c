"""L1 handshake cases off the main path: a request met while quiescing, a
WREQ or a withdrawal at the answering end, a wake after the commit point and
a port disabled in L1."""

import cocotb

from olv_const import (
    BT_EIDLE,
    BT_L1ACK,
    BT_L1NAK,
    BT_L1REQ,
    CMD_WAKE,
    CTRL_ENABLE,
    CTRL_L1_EN,
    IRQ_L1_ABANDONED,
    IRQ_L1_ENTERED,
    LINK_DISABLED,
    LINK_L1,
    PS_P1,
    REG_CMD,
    REG_IRQ_STATUS,
    REG_L1_IDLE,
    WIDTH_X4,
)
from olv_flows import (
    FULL,
    LONG_IDLE,
    bring_up,
    burst,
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
from olv_phy import ALL_LANES

# L1NAK reasons of the interface specification
NAK_DISABLED = 1
NAK_QUIESCE = 3


def sent(port, block_type, since=0):
    return [block for _, block in sent_blocks(port, block_type, since)]


async def check_not_in_l1(bench):
    for port in bench.ports:
        if port.tx_power.mask_in(PS_P1) == ALL_LANES:
            raise CheckError("port %s put its lanes in P1" % port.name)


async def check_abandoned(bench, port):
    irq = await bench.read(port, REG_IRQ_STATUS)
    if not irq & IRQ_L1_ABANDONED:
        raise CheckError("port %s: IRQ_STATUS 0x%03x without the abandoned entry" % (port.name, irq))


@cocotb.test()
@cocotb.parametrize(refuse=[False, True])
async def l1req_while_quiescing(dut, refuse):
    """Port A's link layer is slow to quiesce when B's L1REQ arrives. A answers
    it, with L1ACK, or with L1NAK reason 1 once its L1_EN has been cleared."""
    bench, model = await make_pair(dut, variant=int(refuse))
    await bring_up(bench, model, l1=True)
    await bench.write(bench.b, REG_L1_IDLE, bench.timeouts.l1_idle + 60)
    bench.a.agent.ack_delay = bench.timeouts.l1_hs_timeout - 20
    await burst(bench)
    await stop_traffic(bench)
    await bench.wait_until(lambda: bench.a.quiesce_req, l1_bound(bench), "port A quiescing")
    start = bench.cycle
    if refuse:
        await bench.set_ctrl(bench.a, bench.a.ctrl & ~CTRL_L1_EN)
    await bench.wait_until(lambda: sent(bench.b, BT_L1REQ, start), bench.timeouts.l1_hs_timeout, "L1REQ from B")
    if not bench.a.quiesce_req or sent(bench.a, BT_L1REQ, start):
        raise CheckError("B's L1REQ did not meet port A while quiescing")
    bench.cover("L1REQ met a quiescing port")

    if refuse:
        await bench.wait_until(lambda: sent(bench.a, BT_L1NAK, start), bench.timeouts.l1_hs_timeout, "L1NAK from A")
        reason = sent(bench.a, BT_L1NAK, start)[0].field("reason")
        if reason != NAK_DISABLED:
            raise CheckError("port A answered L1NAK reason %d, expected %d" % (reason, NAK_DISABLED))
        await bench.set_ctrl(bench.b, bench.b.ctrl & ~CTRL_L1_EN)
        await bench.cycles(2 * bench.timeouts.l1_hs_timeout)
        await check_not_in_l1(bench)
        await check_abandoned(bench, bench.b)
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    else:
        await wait_l1(bench, model, 2 * l1_bound(bench))
        if not sent(bench.a, BT_L1ACK, start) or sent(bench.a, BT_L1REQ, start):
            raise CheckError("port A did not answer B's request with L1ACK alone")
        await bench.write(bench.a, REG_CMD, CMD_WAKE)
        await wake_and_check(bench, model)
    bench.a.agent.ack_delay = 0
    await burst(bench)
    await bench.drain()
    bench.final_checks()


@cocotb.test()
async def wreq_while_answerer_quiesces(dut):
    """A withdraws its request by CMD.WAKE and starts a downshift while B is
    still quiescing to answer it. B returns to L0 and takes the WREQ."""
    bench, model = await make_pair(dut)
    await bring_up(bench, model, l1=True)
    await bench.write(bench.b, REG_L1_IDLE, LONG_IDLE)
    bench.b.agent.ack_delay = bench.timeouts.l1_hs_timeout - 20
    await burst(bench)
    await stop_traffic(bench)
    await bench.wait_until(lambda: bench.b.quiesce_req, l1_bound(bench), "port B quiescing to answer")
    await bench.write(bench.a, REG_CMD, CMD_WAKE)
    await bench.set_target(bench.a, WIDTH_X4)
    model.width_change("A", WIDTH_X4)
    await bench.wait_until(lambda: not bench.b.quiesce_req, bench.timeouts.l1_hs_timeout, "port B back in L0")
    if sent(bench.b, BT_L1ACK) or sent(bench.b, BT_L1NAK):
        raise CheckError("port B answered a request that A had withdrawn")
    bench.cover("WREQ reached a quiescing answerer")
    for port in bench.ports:
        await bench.set_ctrl(port, port.ctrl & ~CTRL_L1_EN)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    await check_not_in_l1(bench)
    for port in bench.ports:
        await check_abandoned(bench, port)
    bench.b.agent.ack_delay = 0
    await burst(bench)
    await bench.drain()
    bench.final_checks()


# cycles that port B's link layer keeps its quiesce acknowledgement, and
# whether B's transmitter waits in L0s when A's L1REQ arrives
WITHDRAWALS = {"at_once": (0, False), "next_cycle": (1, False), "late": (20, False), "in_l0s": (4, True)}


@cocotb.test()
@cocotb.parametrize(case=list(WITHDRAWALS))
async def answerer_withdraws(dut, case):
    """B acknowledges the quiesce and drops it again some cycles later. A drop
    before the grant of B's L1ACK gives L1NAK reason 3, one in the grant cycle
    a training of both ends, and one long after it is ignored. From L0s the
    grant waits for the exit, so a drop after 4 cycles comes before it."""
    after, l0s = WITHDRAWALS[case]
    bench, model = await make_pair(dut, variant=list(WITHDRAWALS).index(case))
    await bring_up(bench, model, l0s=l0s, l1=True)
    await bench.write(bench.b, REG_L1_IDLE, LONG_IDLE)
    bench.b.agent.mode = "withdraw"
    bench.b.agent.withdraw_after = after
    await burst(bench)
    await stop_traffic(bench)
    await bench.wait_until(lambda: bench.b.agent.withdrawn, l1_bound(bench), "port B withdrawing")
    withdrawn_at = bench.cycle
    acks = [cycle for cycle, block, _ in bench.b.tx_blocks if block.type == BT_L1ACK]
    if case == "late":
        if not acks or acks[0] >= withdrawn_at:
            raise CheckError("port B's L1ACK was not on the lanes before its link layer withdrew")
        bench.cover("answerer withdrew after its commit point")
        await wait_l1(bench, model, l1_bound(bench))
        bench.b.agent.mode = "normal"
        await bench.write(bench.b, REG_CMD, CMD_WAKE)
        await wake_and_check(bench, model)
    else:
        await bench.wait_until(lambda: not bench.b.quiesce_req, bench.timeouts.l1_hs_timeout, "port B back in L0")
        await bench.wait_until(lambda: sent(bench.b, BT_L1ACK) or sent(bench.b, BT_L1NAK),
                               bench.timeouts.l1_hs_timeout, "an answer from B")
        bench.b.agent.mode = "normal"
        for port in bench.ports:
            await bench.set_ctrl(port, port.ctrl & ~CTRL_L1_EN)
        acks = sent(bench.b, BT_L1ACK)
        reasons = [block.field("reason") for block in sent(bench.b, BT_L1NAK)]
        if acks and l0s:
            raise CheckError("port B's L1ACK left its L0s exit before the link layer withdrew")
        if acks:
            # the drop fell in the grant cycle: A commits on the L1ACK and
            # both ends meet in a training
            if reasons:
                raise CheckError("port B sent both L1ACK and L1NAK reasons %s" % reasons)
            bench.cover("answerer withdrew in its L1ACK grant cycle")
            model.train()
            await bench.wait_link_up(training_bound(bench) + 2 * bench.timeouts.l1_hs_timeout)
        else:
            if reasons != [NAK_QUIESCE]:
                raise CheckError("port B answered L1NAK reasons %s, expected one %d" % (reasons, NAK_QUIESCE))
            bench.cover("answerer withdrew before its L1ACK grant")
            await bench.wait_until(lambda: any(block.type == BT_L1NAK for _, block, _ in bench.a.rx_blocks),
                                   bench.timeouts.l1_hs_timeout, "L1NAK at port A")
            await bench.cycles(8)
            await check_abandoned(bench, bench.a)
        await check_abandoned(bench, bench.b)
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
        await check_not_in_l1(bench)
    await burst(bench)
    await bench.drain()
    bench.final_checks()


@cocotb.test()
async def wake_after_commit(dut):
    """CMD.WAKE at the requester after its commit point waits until L1 is
    reached, and then wakes the link."""
    bench, model = await make_pair(dut)
    await bring_up(bench, model, l1=True)
    await bench.write(bench.b, REG_L1_IDLE, LONG_IDLE)
    await burst(bench)
    await stop_traffic(bench)
    await bench.wait_until(lambda: bench.a.quiesce_req, l1_bound(bench), "port A quiescing")
    start = bench.cycle
    await bench.wait_until(lambda: sent(bench.a, BT_EIDLE, start), 2 * bench.timeouts.l1_hs_timeout, "EIDLE from A")
    await bench.write(bench.a, REG_CMD, CMD_WAKE)
    bench.cover("wake after the commit point")
    model.enter_l1()
    await wake_and_check(bench, model)
    await burst(bench)
    await bench.drain()
    bench.final_checks()


@cocotb.test()
async def disable_in_l1(dut):
    """Clearing ENABLE at port A in L1 gives DISABLED at once while B stays in
    L1, and both train when A is enabled again."""
    bench, model = await make_pair(dut)
    await bring_up(bench, model, l1=True)
    await burst(bench)
    await stop_traffic(bench)
    await wait_l1(bench, model, l1_bound(bench))
    await bench.set_ctrl(bench.a, bench.a.ctrl & ~CTRL_ENABLE)
    model.reset("A")
    status = await bench.status(bench.a)
    if status["link"] != LINK_DISABLED:
        raise CheckError("port A: link state %d right after ENABLE was cleared in L1" % status["link"])
    await bench.cycles(200)
    status = await bench.status(bench.b)
    if status["link"] != LINK_L1:
        raise CheckError("port B left L1 while its peer was disabled (link %d)" % status["link"])
    await bench.enable(bench.a)
    model.enable("A")
    model.train()
    await bench.wait_link_up(2 * training_bound(bench))
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    irq = await bench.read(bench.b, REG_IRQ_STATUS)
    if not irq & IRQ_L1_ENTERED:
        raise CheckError("port B: IRQ_STATUS 0x%03x without L1 entered" % irq)
    await burst(bench)
    await bench.drain()
    bench.final_checks()
