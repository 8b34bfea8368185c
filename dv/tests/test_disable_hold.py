"""ENABLE cleared while the link layer holds a received flit."""

import cocotb

from olv_flows import bring_up, make_pair, negotiation_bound, settle_and_compare
from olv_link import CheckError
from test_disable import EnableClear
from test_soak import DROP_SETTLE, Soak


@cocotb.test()
async def held_flit_at_enable_clear(dut):
    """ENABLE cleared at port A while A's link layer holds a received flit, eight times.

    A holds m_rx_ready low for 12 cycles under full traffic from B, and the
    write's access phase falls in the 4th to 11th cycle of the hold. The
    held flit must stay on m_rx_data, unchanged, until m_rx_ready is high
    again, as for any hold.
    """
    bench, model = await make_pair(dut, variant=50)
    a, b = bench.a, bench.b
    await bring_up(bench, model)
    soak = Soak(bench, model)
    b.source.set_rate(1.0)
    a.source.set_rate(0.3)
    for index in range(8):
        await bench.cycles(bench.rng.randint(40, 120))
        for port in bench.ports:
            port.scoreboard.drops_allowed = True
        start = bench.cycle + 4
        bench.at(start, lambda: bench.hold_rx(a, 12))
        clear = EnableClear(bench, a, soak.partial["A"], "held flit %d" % index)
        clear.schedule(start + 3 + index)
        soak.enabled["A"] = True
        bench.at(start + 4 + index, lambda: soak.enabled.__setitem__("A", False))
        await soak.return_from_disable(clear, (a, start + 3 + index, 200), "held flit %d" % index)
        await soak.wait_quiet(bench.cycle, 2 * soak.train_bound() + soak.entry_slack(), "held flit %d" % index)
        model.train()
        await settle_and_compare(bench, model, negotiation_bound(bench), ("link", "tx_width", "rx_width"), hold=50)
        clear.close()
        clear.report_taken()
        if clear.failures:
            raise CheckError("; ".join(clear.failures))
        await bench.cycles(DROP_SETTLE)
        for port in bench.ports:
            port.scoreboard.drops_allowed = False
    await bench.drain()
    bench.final_checks()
    await bench.check_drop_counters()
