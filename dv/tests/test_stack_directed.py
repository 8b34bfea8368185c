"""Directed stack cases: L1 with a stalled consumer, payloads around the L1 commit point, a flit
corrupted just before a downshift MARKER, and the retry limit while the peer discards data."""

import cocotb

from olv_const import (
    BT_L1ACK,
    BT_L1REQ,
    IRQ_L1_ABANDONED,
    REG_CNT_RETRAIN,
    REG_IRQ_STATUS,
    REG_L1_IDLE,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from rpl_traffic import CheckError
from stack_phy import BIT, BURST, WORD
from test_stack_faults import recover, retrain_to_fall
from test_stack_power import LONG_IDLE, l1_bound, wait_l1
from test_stack_traffic import check_rpl_counters, make_bench


async def requester(bench, port):
    """Only port's L1 idle timer can expire."""
    for each in bench.ports:
        await bench.lpm_write(each, REG_L1_IDLE, bench.timeouts.l1_idle if each is port else LONG_IDLE)


@cocotb.test()
async def l1_with_stalled_consumer(dut):
    """No L1 while a payload waits for B's stalled consumer, then L1 once it drains."""
    bench = await make_bench(dut, variant=40, l1=True)
    await requester(bench, bench.a)
    for vc in range(bench.num_vc):
        bench.b.receiver.set_all("always")
        bench.b.receiver.set(vc, "stalled")
        await bench.lpm_write(bench.a, REG_IRQ_STATUS, 0x3FF)
        sender = bench.a.sender
        # a ready already high takes one more payload before the stall
        held = bench.b.receiver.allowance()[vc]
        sender.set_rate(1.0, limit=sender.taken_total + held + bench.rng.randint(1, 6), vcs=[vc])
        await bench.wait_until(lambda: sender.taken_total >= sender.limit, 400, "payloads taken at A")
        entries = [port.l1_entries for port in bench.ports]
        wait = 3 * l1_bound(bench)
        await bench.idle(wait)
        if [port.l1_entries for port in bench.ports] != entries:
            raise CheckError("VC %d: L1 entered while B's consumer held payloads" % vc)
        if not bench.b.scoreboard.pending():
            raise CheckError("VC %d: the stalled consumer took its payloads" % vc)
        irq = await bench.lpm_read(bench.a, REG_IRQ_STATUS)
        if not irq & IRQ_L1_ABANDONED:
            raise CheckError("VC %d: A's LPM IRQ_STATUS 0x%03x shows no abandoned L1 entry in %d cycles"
                             % (vc, irq, wait))
        bench.record("L1 held off by a stalled consumer on VC %d" % vc)
        bench.b.receiver.set_all("always")
        await bench.wait_until(lambda: not bench.b.scoreboard.pending(), 400, "stalled payloads delivered")
        await wait_l1(bench, "after the consumer drained")
        bench.a.sender.set_rate(1.0, limit=bench.a.sender.taken_total + 1, vcs=range(bench.num_vc))
        await recover(bench, "wake after the stalled consumer")
    await bench.drain()
    bench.final_checks()
    await check_rpl_counters(bench)


async def payload_at_offset(bench, port, event_port, code, offset):
    """A payload presented at port offset cycles after a block of type code is on event_port's receive pins."""
    sender = port.sender
    fired = {}

    def watcher(cycle, block):
        if block == code and "at" not in fired:
            fired["at"] = cycle + offset
            bench.at(cycle + offset, lambda: sender.set_rate(1.0, limit=sender.taken_total + 1))
            event_port.rx_block_watchers.remove(watcher)

    def flit_in_entry(cycle):
        if "flit" not in fired and "at" in fired and port.tx_flit_valid and port.quiesce_req:
            fired["flit"] = cycle
        if "flit" in fired and "back" not in fired and port.link_up:
            fired["back"] = cycle

    event_port.rx_block_watchers.append(watcher)
    bench.hooks.append(flit_in_entry)
    entries = port.l1_entries
    await bench.wait_until(lambda: "at" in fired and bench.cycle >= fired["at"], l1_bound(bench),
                           "block 0x%02x at %s" % (code, event_port.name))
    start = bench.cycle
    timeouts = bench.timeouts
    # after the commit point: training within 2 L1_HS_TIMEOUT + 16, then T_train
    limit = 2 * timeouts.l1_hs_timeout + 16 + bench.training_bound() + 64
    await bench.wait_until(lambda: sender.taken_total >= sender.limit and bench.running(), limit,
                           "payload taken and the link back")
    committed = port.l1_entries != entries
    bench.hooks.remove(flit_in_entry)
    if not committed and "flit" in fired:
        # a flit presented to the LPM in L1_ENTRY before the commit point
        back = fired.get("back", bench.cycle) - fired["flit"]
        if back > 8:
            raise CheckError("port %s: flit presented in L1_ENTRY at cycle %d withdrew the entry, L0 after %d "
                             "cycles (bound 8)" % (port.name, fired["flit"], back))
        bench.record("flit withdraws the L1 entry at %s" % port.name)
        if port.link_up_fall > fired["back"]:
            # withdrawn as the L1ACK was granted, so the peer committed and both ends train
            bench.record("withdrawal in the L1ACK grant cycle at %s" % port.name)
    await bench.wait_widths(bench.negotiation_bound(), "after the payload")
    await bench.drain()
    bench.log.info("%s: payload %+d cycles from block 0x%02x at %s: %s, link back after %d cycles", port.name,
                   offset, code, event_port.name, "L1 reached first" if committed else "entry withdrawn",
                   bench.cycle - start)
    return committed


@cocotb.test()
async def payload_around_l1_commit(dut):
    """A payload presented in each cycle around the commit point of the requester and of the answering end."""
    bench = await make_bench(dut, variant=41, l1=True)
    await requester(bench, bench.a)
    outcomes = {}
    # the requester commits when it accepts the L1ACK, a few cycles after it is on its pins
    for offset in range(0, 11):
        bench.start_traffic(0.5, 1.0)
        await bench.cycles(100)
        await bench.drain()
        outcomes[("A", offset)] = await payload_at_offset(bench, bench.a, bench.a, BT_L1ACK, offset)
    # the answering end commits at the grant of its L1ACK, once its RPL has acknowledged
    for offset in range(0, 12):
        outcomes[("B", offset)] = await payload_at_offset(bench, bench.b, bench.b, BT_L1REQ, offset)
    bench.log.info("outcomes (L1 reached first): %s", outcomes)
    for name in ("A", "B"):
        seen = {value for (who, _), value in outcomes.items() if who == name}
        if seen != {False, True}:
            raise CheckError("port %s: the offsets never straddled the commit point (%s)" % (name, seen))
        bench.record("payload on both sides of the commit point at %s" % name)
    bench.final_checks()
    await check_rpl_counters(bench)


@cocotb.test()
async def corrupt_before_downshift_marker(dut):
    """The last data slot before a downshift MARKER corrupted, from x8 to x4 and from x4 to x2."""
    bench = await make_bench(dut, variant=42)
    steps = [(WIDTH_X8, WIDTH_X4), (WIDTH_X4, WIDTH_X2)] if bench.has_x2 else [(WIDTH_X8, WIDTH_X4)]
    for old, new in steps * 2:
        await bench.set_target(bench.a, old)
        await bench.wait_widths(bench.negotiation_bound(), "start width")
        bench.a.sender.set_rate(1.0)
        bench.b.sender.set_rate(0.3)
        await bench.cycles(50)
        request = bench.channel_ab.corrupt_data(range(8), bench.rng.choice((BIT, BURST, WORD)), before_marker=True)
        seen = len(bench.b.corrupt_seen)
        await bench.set_target(bench.a, new)
        await bench.wait_widths(bench.negotiation_bound(), "downshift")
        if not request.hits:
            raise CheckError("no data slot right before the MARKER")
        await bench.drain()
        if len(bench.b.corrupt_seen) != seen + 1:
            raise CheckError("%d corrupt flits at B for one corrupted slot before the MARKER"
                             % (len(bench.b.corrupt_seen) - seen))
        bench.record("flit corrupted before the MARKER of x%d to x%d" % (1 << old, 1 << new))
    bench.final_checks()
    bench.check_corrupt_accounting()
    await check_rpl_counters(bench)
    for port in bench.ports:
        if port.fall_quiesced:
            raise CheckError("port %s: link fell in the downshifts: %s" % (port.name, port.fall_quiesced))


@cocotb.test()
async def retry_limit_with_discarding_peer(dut):
    """B discards every flit from A as corrupt: A's RPL requests retraining once, and again only after progress."""
    bench = await make_bench(dut, variant=43)
    retrains = await bench.lpm_read(bench.a, REG_CNT_RETRAIN)
    bench.start_traffic(0.5, 1.0)
    await bench.cycles(200)
    since = bench.cycle
    bench.channel_ab.corrupt_data(range(8), WORD, count=1000000)
    await bench.wait_until(lambda: bench.a.retrain_requests, 4000, "retry limit at A")
    first = bench.cycle
    await bench.wait_running(bench.training_bound() + 64, "retraining for the retry limit")
    # the acknowledgement can't advance while every flit is discarded, so no second request
    await bench.cycles(4 * 1024)
    if bench.a.retrain_requests != 1:
        raise CheckError("A's RPL requested retraining %d times without progress" % bench.a.retrain_requests)
    delay = retrain_to_fall(bench, bench.a, since)
    if delay is None or delay > 2:
        raise CheckError("A's ll_link_up fell %s cycles after the RPL's request (bound 2)" % delay)
    bench.channel_ab.data_requests.clear()
    await bench.drain()
    after = await bench.lpm_read(bench.a, REG_CNT_RETRAIN)
    if after <= retrains:
        raise CheckError("A's LPM CNT_RETRAIN did not count the requested training")
    bench.log.info("retry limit at cycle %d, link fell %d cycles after the request", first, delay)
    bench.final_checks()
    await check_rpl_counters(bench)
