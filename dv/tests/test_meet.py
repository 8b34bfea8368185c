"""Requests that meet: a repeated WREQ to a responder in L0s, CMD.RETRAIN in training, retrain at idle-timer expiries."""

import cocotb

from olv_bench import BenchTimeouts
from olv_const import (
    BT_MARKER,
    BT_WACK,
    BT_WREQ,
    CMD_RETRAIN,
    CTRL_L0S_EN,
    IRQ_MARKER_DEADLINE,
    LINK_DISABLED,
    LINK_DOWN,
    REG_CMD,
    REG_CNT_RETRAIN,
    REG_IRQ_STATUS,
    REG_L1_IDLE,
    WIDTH_X4,
    WIDTH_X8,
    WRES_DONE,
)
from olv_flows import (
    FULL,
    LONG_IDLE,
    POLL_SLACK,
    bring_up,
    burst_done,
    entry_bound,
    in_l0s,
    l0s_possible,
    make_pair,
    negotiation_bound,
    sent_blocks,
    settle_and_compare,
    training_bound,
    wait_trained,
)
from olv_link import CheckError


def blocks_since(port, block_type, cycle):
    return [block for _, block in sent_blocks(port, block_type, cycle)]


async def change_width(bench, model, port, target):
    await bench.set_target(port, target)
    model.width_change(port.name, target)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)


@cocotb.test()
async def wreq_repeated_to_responder_in_l0s(dut):
    """Port B's transmitter is in L0s, so its WACK comes after port A has sent the WREQ again."""
    timeouts = BenchTimeouts()
    # one-way latency at the late end of the window, plus the receive register
    latency = 4 + 2 + 1
    timeouts.resp_timeout = 2 * latency + 32
    # a long FTS run delays the WACK well past RESP_TIMEOUT
    timeouts.fts_count = 48
    timeouts.exit_timeout = 128
    bench, model = await make_pair(dut, timeouts=timeouts)
    if not l0s_possible(bench, bench.b):
        raise CheckError("port B can't enter L0s in builds %s: run this module on builds with L0s"
                         % "/".join("l0s" if build.has_l0s else "no_l0s" for build in bench.builds))
    await bring_up(bench, model)
    a, b = bench.a, bench.b
    await bench.set_ctrl(b, b.ctrl | CTRL_L0S_EN)
    if await bench.read(b, REG_IRQ_STATUS) & IRQ_MARKER_DEADLINE:
        raise CheckError("port B: marker deadline flagged before any width change")

    b.source.set_rate(0.0)
    a.source.set_rate(0.5)
    await bench.wait_until(lambda: in_l0s(bench, model, b), entry_bound(bench) + 200, "port B in L0s")

    start = bench.cycle
    await change_width(bench, model, a, WIDTH_X4)
    await bench.cycles(timeouts.resp_timeout * (timeouts.retry_count + 1) + 100)
    requests = blocks_since(a, BT_WREQ, start)
    tags = [block.field("tag") for block in requests]
    markers = blocks_since(a, BT_MARKER, start)
    answers = [block.field("tag") for block in blocks_since(b, BT_WACK, start)]
    bench.log.info("WREQ tags %s, WACK tags %s, %d MARKER", tags, answers, len(markers))
    if len(requests) < 2:
        raise CheckError("stimulus: port A sent %d WREQ, the repeat was not produced" % len(requests))
    if len(set(tags)) != 1:
        raise CheckError("port A changed the tag while repeating its WREQ: %s" % tags)
    if not answers or set(answers) != set(tags):
        raise CheckError("port B answered with WACK tags %s to WREQ tags %s" % (answers, tags))
    if len(markers) != 1:
        raise CheckError("port A sent %d MARKER blocks for one negotiation" % len(markers))
    await settle_and_compare(bench, model, 0, FULL, hold=0)

    # a second arming would run out its marker deadline
    await bench.cycles(timeouts.marker_deadline + 100)
    status = await bench.status(b)
    if status["marker_armed"]:
        raise CheckError("port B still armed after the MARKER")
    if await bench.read(b, REG_IRQ_STATUS) & IRQ_MARKER_DEADLINE:
        raise CheckError("port B: marker deadline expired, so a repeated WACK armed it again")

    await change_width(bench, model, a, WIDTH_X8)
    await change_width(bench, model, b, WIDTH_X4)
    if model.ports["A"].width_result != WRES_DONE:
        raise CheckError("bench: model does not predict success")
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
async def cmd_retrain_during_training(dut):
    """CMD.RETRAIN in TRAINING and in DISABLED is ignored, and the running training is not restarted."""
    bench, model = await make_pair(dut)
    a, b = bench.a, bench.b
    for port in bench.ports:
        await bench.program(port)
    counts = {port.name: await bench.read(port, REG_CNT_RETRAIN) for port in bench.ports}

    # port A trains alone, so its search runs every try and ends in LINK_DOWN
    await bench.enable(a)
    model.enable("A")
    start = bench.cycle
    search = (3 if bench.builds[0].has_x2 else 2) * bench.timeouts.lock_timeout
    for when in (10, 100, search // 3, search // 2, search - 200):
        if bench.cycle < start + when:
            await bench.cycles(start + when - bench.cycle)
        await bench.write(a, REG_CMD, CMD_RETRAIN)
        await bench.write(b, REG_CMD, CMD_RETRAIN)
    await bench.wait_status(a, lambda status: status["link"] == LINK_DOWN, search + 16 + POLL_SLACK - (bench.cycle - start),
                            "LINK_DOWN at the end of the first search")
    bench.log.info("port A in LINK_DOWN %d cycles after ENABLE", bench.cycle - start)
    status = await bench.status(b)
    if status["link"] != LINK_DISABLED:
        raise CheckError("port B left DISABLED on CMD.RETRAIN")
    for port, rise in ((a, 1), (b, 0)):
        count = await bench.read(port, REG_CNT_RETRAIN)
        if count != counts[port.name] + rise:
            raise CheckError("port %s: CNT_RETRAIN rose by %d, expected %d" % (port.name, count - counts[port.name], rise))

    # port B's TRAIN is an electrical-idle exit at port A
    await bench.enable(b)
    model.enable("B")
    model.train()
    start = bench.cycle
    await wait_trained(bench, model, start)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    for port in bench.ports:
        port.source.set_rate(0.5)
    await bench.cycles(300)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
@cocotb.parametrize(offset=[-1, 0, 1, 2])
async def retrain_in_idle_expiry_cycle(dut, offset):
    """An ll_retrain_req edge around the L0s idle timer's expiry cycle always trains, with nothing lost."""
    bench, model = await make_pair(dut, variant=offset + 2)
    if not l0s_possible(bench, bench.a):
        raise CheckError("port A can't enter L0s in this build pair: run this module on builds with L0s")
    await bring_up(bench, model, l0s=True)
    a = bench.a
    bench.b.source.set_rate(0.0)
    retrains = await bench.read(a, REG_CNT_RETRAIN)
    a.source.set_rate(1.0, limit=a.source.taken_total + 20)
    await bench.wait_until(lambda: burst_done(a), 500, "burst")
    expiry = a.source.last_taken_cycle + bench.timeouts.l0s_idle
    edge = expiry + offset
    if edge <= bench.cycle + 1:
        raise CheckError("stimulus: the expiry cycle %d has passed at cycle %d" % (expiry, bench.cycle))
    bench.at(edge, lambda: bench.retrain_pulse(a, 4))
    await bench.wait_until(lambda: not a.link_up, edge - bench.cycle + 400, "training at port A")
    bench.log.info("ll_retrain_req high from cycle %d, %+d from the expiry cycle; ll_link_up fell at %d",
                   edge, offset, a.link_up_fall)
    if a.link_up_fall < edge:
        raise CheckError("port A left L0 at %d, before the retrain request" % a.link_up_fall)
    model.train()
    await bench.wait_link_up(training_bound(bench))
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    count = await bench.read(a, REG_CNT_RETRAIN)
    if count != retrains + 1:
        raise CheckError("port A: CNT_RETRAIN rose by %d, expected 1" % (count - retrains))
    for port in bench.ports:
        port.source.set_rate(0.5)
    await bench.cycles(200)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
@cocotb.parametrize(offset=[-1, 0])
async def retrain_in_l1_idle_expiry_cycle(dut, offset):
    """An ll_retrain_req edge in or just before the L1 idle timer's expiry cycle trains instead of requesting L1."""
    bench, model = await make_pair(dut, variant=offset + 10)
    await bring_up(bench, model, l1=True)
    a = bench.a
    await bench.write(bench.b, REG_L1_IDLE, LONG_IDLE)
    bench.b.source.set_rate(0.0)
    retrains = await bench.read(a, REG_CNT_RETRAIN)
    a.source.set_rate(1.0, limit=a.source.taken_total + 20)
    await bench.wait_until(lambda: burst_done(a), 500, "burst")
    edge = a.source.last_taken_cycle + bench.timeouts.l1_idle + offset
    bench.at(edge, lambda: bench.retrain_pulse(a, 4))
    requested = {"seen": False}

    def watch(cycle):
        if a.quiesce_req:
            requested["seen"] = True

    bench.hooks.append(watch)
    await bench.wait_until(lambda: not a.link_up, edge - bench.cycle + 400, "training at port A")
    bench.log.info("ll_retrain_req high from cycle %d, %+d from the L1 idle expiry; ll_link_up fell at %d",
                   edge, offset, a.link_up_fall)
    model.train()
    await bench.wait_link_up(training_bound(bench))
    bench.hooks.remove(watch)
    if requested["seen"]:
        raise CheckError("port A raised ll_quiesce_req although a retrain request came in the expiry cycle")
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    count = await bench.read(a, REG_CNT_RETRAIN)
    if count != retrains + 1:
        raise CheckError("port A: CNT_RETRAIN rose by %d, expected 1" % (count - retrains))
    for port in bench.ports:
        port.source.set_rate(0.5)
    await bench.cycles(200)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
