"""Training with random lock times and latencies, and with failed lanes."""

import cocotb

from olv_const import (
    BT_CFG,
    CMD_RETRAIN,
    IRQ_LINK_DOWN,
    IRQ_LINK_UP,
    IRQ_RETRAIN,
    REG_CMD,
    REG_CNT_REJECT,
    REG_CNT_RETRAIN,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    WIDTH_X4,
)
from olv_flows import (
    FULL,
    bring_up,
    burst,
    make_pair,
    negotiation_bound,
    settle_and_compare,
    training_bound,
    wait_trained,
)
from olv_link import CheckError

# a corruption count that outlasts any training
ALWAYS = 1 << 30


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
    await bench.check_drop_counters()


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
    await bench.check_drop_counters()


@cocotb.test()
@cocotb.parametrize(lane=[0, 3, 6], transmit=[True, False])
async def power_never_acknowledged(dut, lane, transmit):
    """A lane of port A whose PHY never acknowledges a power request."""
    bench, model = await make_pair(dut, variant=100 + lane * 2 + int(transmit))
    bench.stick_power(bench.a, [lane], transmit=transmit)
    model.fail_lanes("A" if transmit else "B", [lane])
    await bring_up(bench, model)
    bench.final_checks()
    await bench.check_drop_counters()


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


CFG_CASES = ["lane_zero", "one_lane", "x4_one_lane", "half_first", "half_always", "x4_half"]


@cocotb.test()
@cocotb.parametrize(case=CFG_CASES)
async def cfg_majority(dut, case):
    """CFG blocks corrupted on one lane or on exactly half of the lanes while the ends configure.

    The x4 cases kill lane 6 from B to A, so A's receiver trains at x4 and
    votes on lanes 0 to 3.
    """
    bench, model = await make_pair(dut, variant=300 + CFG_CASES.index(case))
    a, b = bench.a, bench.b
    lanes_in_use = 8
    if case.startswith("x4"):
        bench.kill_lanes(b, [6])
        model.fail_lanes("B", [6])
        lanes_in_use = 4
    if case == "lane_zero":
        bad = {"A": [0], "B": [0]}
    elif case.endswith("one_lane"):
        bad = {"A": [bench.rng.randrange(8)], "B": [bench.rng.randrange(lanes_in_use)]}
    else:
        bad = {"B": sorted(bench.rng.sample(range(lanes_in_use), lanes_in_use // 2))}
    count = 50 if case == "half_first" else ALWAYS
    for name, lanes in bad.items():
        port = bench.a if name == "A" else bench.b
        port.tx_channel.corrupt(BT_CFG, lanes, count=count)
        if count == ALWAYS:
            model.corrupt_cfg(name, lanes)
        bench.log.info("CFG from %s corrupted on lanes %s, %s", name, lanes, "the first 50" if count == 50 else "every one")
    await bring_up(bench, model)

    rejects = await bench.read(a, REG_CNT_REJECT)
    if case.endswith("one_lane") or case == "lane_zero":
        if rejects:
            raise CheckError("port A: CNT_REJECT %d after CFG blocks that kept their majority" % rejects)
    elif case == "half_first":
        if b.tx_channel.corruptions:
            raise CheckError("the link came up before the 50 corrupted CFG blocks had gone out")
        if not rejects:
            raise CheckError("port A: CNT_REJECT did not count the CFG slots without a majority")
    else:
        for port in bench.ports:
            irq = await bench.read(port, REG_IRQ_STATUS)
            if not irq & IRQ_LINK_DOWN or irq & IRQ_LINK_UP:
                raise CheckError("port %s: IRQ_STATUS 0x%03x, expected link down and never up" % (port.name, irq))
        if not rejects:
            raise CheckError("port A: CNT_REJECT did not count the CFG slots without a majority")

        # clean blocks and a software retraining bring the link up
        b.tx_channel.corruptions.clear()
        model.corrupt_cfg("B", [])
        start = bench.cycle
        await bench.write(a, REG_CMD, CMD_RETRAIN)
        model.train()
        await wait_trained(bench, model, start)
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    await burst(bench)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
async def cfg_lane_lost(dut):
    """A receive lane of port A loses lock while A configures.

    The CFG vote goes on without the lane, so A reaches L0, but the lane is
    not used again before the next alignment. A's first slot in L0 is a
    receive fault, and both ends train once more.
    """
    bench, model = await make_pair(dut, variant=320)
    a = bench.a
    lane = bench.rng.randrange(8)

    def on_cfg(cycle):
        if a.tx_counts.get(BT_CFG, 0) >= 2:
            bench.channel_ba.drop_lock([lane], 6)
            bench.log.info("cycle %d: lane %d from B to A loses lock in A's configuration", cycle, lane)
            bench.hooks.remove(on_cfg)

    bench.hooks.append(on_cfg)
    for port in bench.ports:
        await bench.program(port)
    start = bench.cycle
    for port in bench.ports:
        await bench.enable(port)
        model.enable(port.name)
    await bench.wait_until(lambda: a.link_up, training_bound(bench), "port A in L0")
    if on_cfg in bench.hooks:
        raise CheckError("port A reached L0 without sending two CFG blocks")
    await bench.wait_until(lambda: not a.link_up, 16, "receive fault in port A's first slots of L0")
    bench.log.info("port A in L0 for %d cycles after %d of training", bench.cycle - a.link_up_rise,
                   a.link_up_rise - start)
    model.train()
    model.train()
    start = bench.cycle
    await wait_trained(bench, model, start)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    for port in bench.ports:
        count = await bench.read(port, REG_CNT_RETRAIN)
        if count != 2:
            raise CheckError("port %s: CNT_RETRAIN %d, expected 2" % (port.name, count))
    await burst(bench)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
async def cfg_half_lanes_lost(dut):
    """Four receive lanes of port A lose lock while A configures.

    No slot then has a majority of lanes with a control block, so A's
    receiver stops until the next alignment and A can't take B's CFG. A
    ends in LINK_DOWN on CFG_TIMEOUT, and B, which can't complete with A
    either, ends there too. CMD.RETRAIN then brings the link up.
    """
    bench, model = await make_pair(dut, variant=330)
    a, b = bench.a, bench.b
    lanes = sorted(bench.rng.sample(range(8), 4))

    def on_cfg(cycle):
        if a.tx_counts.get(BT_CFG, 0) >= 2:
            bench.channel_ba.drop_lock(lanes, 6)
            bench.log.info("cycle %d: lanes %s from B to A lose lock in A's configuration", cycle, lanes)
            bench.hooks.remove(on_cfg)

    bench.hooks.append(on_cfg)
    for port in bench.ports:
        await bench.program(port)
    start = bench.cycle
    for port in bench.ports:
        await bench.enable(port)
        model.enable(port.name)
    model.lanes_lost_in_cfg("B", lanes)
    model.train()
    bound = 2 * training_bound(bench)
    await wait_trained(bench, model, start)
    await settle_and_compare(bench, model, bound, FULL)
    if on_cfg in bench.hooks:
        raise CheckError("port A sent fewer than two CFG blocks")
    for port in bench.ports:
        irq = await bench.read(port, REG_IRQ_STATUS)
        if not irq & IRQ_LINK_DOWN:
            raise CheckError("port %s: IRQ_STATUS 0x%03x without link down" % (port.name, irq))
    if a.link_up_rise is not None:
        raise CheckError("port A reached L0 although it could not take B's CFG")

    model.lanes_lost_in_cfg("B", [])
    start = bench.cycle
    await bench.write(a, REG_CMD, CMD_RETRAIN)
    model.train()
    await wait_trained(bench, model, start)
    await settle_and_compare(bench, model, negotiation_bound(bench), FULL)
    await burst(bench)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
@cocotb.parametrize(lane=[4, 7])
async def skew_beyond_window(dut, lane):
    """One A-to-B lane arrives 3 cycles after the others, one more than the deskew buffers take.

    The PHY breaks its latency window here on purpose. B's x8 try finds
    every lane locked and trained with offsets spanning 3, so it fails at
    once, and the x4 try succeeds without that lane: A transmits at x4, and
    its upshift back to x8 is refused.
    """
    bench, model = await make_pair(dut, variant=300 + lane)
    config = bench.phy_config
    config.skew = 3
    base = config.base_latency
    latencies = {other: base for other in range(8)}
    latencies[lane] = base + 3
    bench.channel_ab.hold_latency(latencies)
    bench.channel_ba.hold_present_latency()
    model.fail_lanes("A", [lane])
    await bring_up(bench, model)
    status = await bench.status(bench.b)
    if status["rx_width"] != WIDTH_X4:
        raise CheckError("port B: receive width %s with lane %d 3 cycles late, expected x4"
                         % (status["rx_width"], lane))
    await burst(bench)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
