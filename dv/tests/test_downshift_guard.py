"""Guard period of the lanes that a downshift drops, 9 IDLE slots after the MARKER, read cycle by cycle at the pins."""

import cocotb

from olv_const import BT_MARKER, PS_P1, WIDTH_NAME, WIDTH_X2, WIDTH_X4, WIDTH_X8
from olv_flows import FULL, bring_up, make_pair, negotiation_bound, settle_and_compare
from olv_pins import MARKER_GUARD_SLOTS, TransmitProbe, change_width, check_guard, lanes_of

SHIFTS = {"x8_to_x4": (WIDTH_X8, WIDTH_X4), "x8_to_x2": (WIDTH_X8, WIDTH_X2), "x4_to_x2": (WIDTH_X4, WIDTH_X2)}


@cocotb.test()
@cocotb.parametrize(shift=list(SHIFTS), initiator=["A", "B"])
async def downshift_guard(dut, shift, initiator):
    old, new = SHIFTS[shift]
    bench, model = await make_pair(dut, variant=list(SHIFTS).index(shift) * 2 + (initiator == "B"))
    await bring_up(bench, model)
    port = bench.a if initiator == "A" else bench.b
    for each in bench.ports:
        each.source.set_rate(bench.rng.choice((0.5, 1.0)))
    if old != WIDTH_X8:
        await change_width(bench, model, port, old)
    # out of the guard of the change before
    await bench.cycles(bench.rng.randint(40, 80))

    probe = TransmitProbe(bench, port, BT_MARKER, MARKER_GUARD_SLOTS)
    await bench.set_target(port, new)
    model.width_change(port.name, new)
    await bench.wait_until(lambda: probe.done, negotiation_bound(bench, upshift=False),
                           "MARKER and guard at port %s" % port.name)
    check_guard(bench, probe, "downshift %s to %s" % (WIDTH_NAME[old], WIDTH_NAME[new]),
                lanes_of(old) & ~lanes_of(new), lanes_of(new), "width", new, PS_P1)

    await settle_and_compare(bench, model, negotiation_bound(bench), FULL, hold=0)
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
