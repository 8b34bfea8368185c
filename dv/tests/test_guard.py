"""Guard period of the lanes that an L0s or L1 entry takes out of use, measured cycle by cycle at the pins."""

import cocotb

from olv_const import (
    BT_EIDLE,
    CMD_WAKE,
    PS_P0S,
    PS_P1,
    REG_CMD,
    REG_L1_IDLE,
    TXS_L0,
    WIDTH_X2,
    WIDTH_X4,
    WIDTH_X8,
)
from olv_flows import (
    FULL,
    LONG_IDLE,
    bring_up,
    burst,
    burst_done,
    entry_bound,
    in_l0s,
    l0s_possible,
    l1_bound,
    make_pair,
    negotiation_bound,
    settle_and_compare,
    stop_traffic,
    wait_l1,
    wake_and_check,
)
from olv_link import CheckError
from olv_pins import EIDLE_GUARD_SLOTS, TransmitProbe, change_width, check_guard, lanes_of

WIDTHS = {"x8": WIDTH_X8, "x4": WIDTH_X4, "x2": WIDTH_X2}


@cocotb.test()
@cocotb.parametrize(width=list(WIDTHS))
async def l0s_entry_guard(dut, width):
    """Port A enters L0s alone. A build without L0s must keep its lanes out of electrical idle instead."""
    code = WIDTHS[width]
    bench, model = await make_pair(dut, variant=10 + code)
    a, b = bench.a, bench.b
    await bring_up(bench, model, l0s=(True, False))
    if code != WIDTH_X8:
        await change_width(bench, model, a, code)
    active = lanes_of(code)
    b.source.set_rate(0.0)
    a.source.set_rate(1.0, limit=a.source.taken_total + bench.rng.randint(5, 40))
    await bench.wait_until(lambda: burst_done(a), 2000, "burst from port A")

    probe = TransmitProbe(bench, a, BT_EIDLE, EIDLE_GUARD_SLOTS)
    if not l0s_possible(bench, a):
        await bench.cycles(entry_bound(bench) + 50)
        probe.stop()
        idle = [sample.cycle for sample in probe.samples if sample.eidle & active]
        status = await bench.status(a)
        bench.log.info("build without L0s: %d idle cycles watched, EIDLE %s, substate %d",
                       len(probe.samples), probe.start, status["tx_l0s"])
        if probe.start is not None or idle or status["tx_l0s"] != TXS_L0:
            raise CheckError("port A, which can't enter L0s, sent EIDLE in cycle %s, had active lanes in "
                             "electrical idle in %d cycles from %s, L0s substate %d"
                             % (probe.samples[probe.start].cycle if probe.start is not None else None,
                                len(idle), idle[:1], status["tx_l0s"]))
    else:
        await bench.wait_until(lambda: probe.done, entry_bound(bench) + 50, "EIDLE and guard at port A")
        check_guard(bench, probe, "L0s entry at %s" % width, active, 0, "eidle_l1", 0, PS_P0S)
        await bench.wait_until(lambda: in_l0s(bench, model, a), 200, "port A in L0s")

        # a flit takes A out of L0s again
        taken = a.source.taken_total
        a.source.present_at(bench.cycle + 1)
        await bench.wait_until(lambda: a.source.taken_total > taken, 1000, "flit after L0s")

    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()


@cocotb.test()
@cocotb.parametrize(end=["requester", "answerer"], width=list(WIDTHS))
async def l1_entry_guard(dut, end, width):
    """Port A requests L1 and port B answers, both transmitting at width."""
    code = WIDTHS[width]
    bench, model = await make_pair(dut, variant=20 + 2 * code + (end == "answerer"))
    await bring_up(bench, model, l1=True)
    await bench.write(bench.b, REG_L1_IDLE, LONG_IDLE)
    if code != WIDTH_X8:
        for each in bench.ports:
            await bench.set_target(each, code)
            model.width_change(each.name, code)
        await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
    port = bench.a if end == "requester" else bench.b
    await burst(bench)

    probe = TransmitProbe(bench, port, BT_EIDLE, EIDLE_GUARD_SLOTS)
    await stop_traffic(bench)
    await bench.wait_until(lambda: probe.done, l1_bound(bench), "EIDLE and guard at port %s" % port.name)
    check_guard(bench, probe, "L1 entry at %s as %s" % (width, end), lanes_of(code), 0, "eidle_l1", 1, PS_P1)

    await wait_l1(bench, model, l1_bound(bench))
    await bench.write(bench.a, REG_CMD, CMD_WAKE)
    await wake_and_check(bench, model)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
