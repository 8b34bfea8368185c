"""The bound of a wake or retraining request after the L1 commit point, in the case that needs both handshake timeouts."""

import cocotb

from olv_const import (
    BT_EIDLE,
    BT_L1ACK,
    CMD_WAKE,
    CTRL_L1_EN,
    IRQ_L1_ENTERED,
    IRQ_RETRAIN,
    REG_CMD,
    REG_CNT_RETRAIN,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_L1_HS_TIMEOUT,
    REG_L1_IDLE,
)
from olv_flows import (
    FULL,
    LONG_IDLE,
    bring_up,
    burst,
    l1_bound,
    make_pair,
    negotiation_bound,
    settle_and_compare,
    stop_traffic,
    training_bound,
)
from olv_link import CheckError
from test_l1 import IRQ_ALL, irq_delay_behind_entry, pulse_retrain


@cocotb.test()
@cocotb.parametrize(source=["flit", "wake", "retrain"])
async def answerer_wake_after_both_timeouts(dut, source):
    """A wake at the answering end just after its commit point, which acts only when both waits are over.

    L1_HS_TIMEOUT is set to the smallest value that the specification's
    relations allow for the bench, so the requester's EIDLE takes a large
    part of port B's first wait. B's transmit lanes report P1 only after its
    second wait has expired. A flit, a CMD.WAKE or a pulse on ll_retrain_req
    reaches B two cycles after its L1ACK is on the lanes, before B has sent
    its EIDLE. B must reach TRAINING at the end of the second wait and within
    2 x L1_HS_TIMEOUT + 16 of the wake.
    """
    bench, model = await make_pair(dut, variant=500 + ["flit", "wake", "retrain"].index(source))
    await bring_up(bench, model, l1=True)
    await bench.write(bench.b, REG_L1_IDLE, LONG_IDLE)
    port = bench.b
    config = bench.phy_config
    latency = config.base_latency + config.skew
    # the bench's link layer acknowledges within 2 cycles of the request
    quiesce = 2
    timeout = max(quiesce + 2 * latency + 32, config.sleep_latency[1] + 16)
    bench.timeouts.l1_hs_timeout = timeout
    for each in bench.ports:
        each.agent.ack_delay = 0
        await bench.write(each, REG_L1_HS_TIMEOUT, timeout)
        await bench.write(each, REG_IRQ_STATUS, IRQ_ALL)
        await bench.write(each, REG_IRQ_ENABLE, IRQ_RETRAIN)
    irq_delay = await irq_delay_behind_entry(bench, model, port)
    for each in bench.ports:
        await bench.write(each, REG_IRQ_STATUS, IRQ_ALL)
    retrains = [await bench.read(each, REG_CNT_RETRAIN) for each in bench.ports]
    await burst(bench)
    await stop_traffic(bench)
    slow = 2 * timeout + 40
    port.tx_power.sleep_override = (slow, slow + 20)

    # the wake two cycles after B's L1ACK is on its lanes
    baseline = port.tx_counts.get(BT_L1ACK, 0)
    fired = {}
    entries = {}

    def watch(cycle):
        if "wake" not in fired and port.tx_counts.get(BT_L1ACK, 0) != baseline:
            fired["wake"] = cycle + 2
            if source == "flit":
                port.source.set_rate(0.0)
                port.source.present_at(fired["wake"])
            elif source == "wake":
                bench.write_at(port, fired["wake"] - 1, REG_CMD, CMD_WAKE)
            else:
                pulse_retrain(bench, port, fired["wake"])
        for each in bench.ports:
            if each.irq and each.name not in entries:
                entries[each.name] = cycle

    bench.hooks.append(watch)
    await bench.wait_until(lambda: "wake" in fired, l1_bound(bench), "L1ACK from port B")
    start = fired["wake"]
    bound = 2 * timeout + 16
    await bench.wait_until(lambda: port.name in entries, start - bench.cycle + bound + irq_delay + 1,
                           "training entry at port B")
    port.tx_power.sleep_override = None
    model.train()
    await bench.wait_until(lambda: port.peer.name in entries, training_bound(bench) + slow, "training at port A")
    bench.hooks.remove(watch)
    entry = entries[port.name] - irq_delay
    took = entry - start
    eidle = [cycle for cycle, block, _ in port.tx_blocks if block.type == BT_EIDLE and cycle >= start - 2]
    bench.log.info("%s at port B: its EIDLE %s cycles and TRAINING %d cycles after the wake, bound %d, "
                   "L1_HS_TIMEOUT %d", source, eidle[0] - start if eidle else "never", took, bound, timeout)
    if took > bound:
        raise CheckError("port B entered training %d cycles after the %s, bound %d" % (took, source, bound))
    if not eidle or eidle[0] <= start or entry < eidle[0] + timeout:
        raise CheckError("the %s did not wait for both timeouts: EIDLE at %s, training at %d, wake at %d"
                         % (source, eidle[:1], entry, start))

    for each in bench.ports:
        await bench.wait_until(lambda: each.link_up, training_bound(bench) + slow, "port %s in L0" % each.name)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    for each, before in zip(bench.ports, retrains):
        count = await bench.read(each, REG_CNT_RETRAIN)
        if count != before + 1:
            raise CheckError("port %s: CNT_RETRAIN rose by %d, expected one training" % (each.name, count - before))
    if await bench.read(port, REG_IRQ_STATUS) & IRQ_L1_ENTERED:
        raise CheckError("port B reached L1 although its lanes reported P1 only after its wait")
    for each in bench.ports:
        await bench.set_ctrl(each, each.ctrl & ~CTRL_L1_EN)
    await burst(bench)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
