"""Width changes and L0s under random traffic on every VC, with corrupted data words."""

import cocotb

from olv_const import WIDTH_NAME, WIDTH_X2, WIDTH_X4, WIDTH_X8
from rpl_traffic import CheckError
from stack_phy import BIT, BURST, WORD
from test_stack_traffic import check_moved, check_rpl_counters, make_bench


def widths_of(bench):
    return (WIDTH_X8, WIDTH_X4, WIDTH_X2) if bench.has_x2 else (WIDTH_X8, WIDTH_X4)


@cocotb.test()
async def width_changes(dut):
    """40 width changes in either or both directions, with data words corrupted now and then."""
    bench = await make_bench(dut, variant=10)
    widths = widths_of(bench)
    changes = 0
    while changes < 40:
        bench.start_traffic(0.3, 1.0)
        await bench.cycles(bench.rng.randint(10, 80))
        initiators = [bench.rng.choice(bench.ports)]
        if bench.rng.random() < 0.4:
            initiators = list(bench.ports)
            bench.record("changes in both directions at once")
        for port in initiators:
            old = bench.target(port)
            new = bench.rng.choice([width for width in widths if width != old])
            if bench.rng.random() < 0.3:
                port.tx_channel.corrupt_data([bench.rng.randrange(8)], bench.rng.choice((BIT, BURST, WORD)),
                                             skip=bench.rng.randint(0, 20))
            await bench.set_target(port, new)
            bench.log.info("change %d: port %s %s -> %s", changes, port.name, WIDTH_NAME[old], WIDTH_NAME[new])
            bench.record("%s %s to %s" % (port.name, WIDTH_NAME[old], WIDTH_NAME[new]))
            changes += 1
        await bench.wait_widths(bench.negotiation_bound(), "change %d" % changes)
    for channel in (bench.channel_ab, bench.channel_ba):
        channel.data_requests.clear()
    await bench.drain()
    bench.final_checks()
    check_moved(bench, 20)
    bench.check_corrupt_accounting()
    await check_rpl_counters(bench)
    for port in bench.ports:
        if port.fall_quiesced:
            raise CheckError("port %s: link fell in width changes: %s" % (port.name, port.fall_quiesced))


@cocotb.test()
async def l0s_entry_and_exit(dut):
    """Bursts with idle gaps, so each transmitter enters L0s and leaves it for the next flit, at every width."""
    bench = await make_bench(dut, variant=11, l0s=True)
    widths = widths_of(bench)
    for round_index in range(6):
        for port in bench.ports:
            await bench.set_target(port, widths[round_index % len(widths)] if round_index % 2 else
                                   bench.rng.choice(widths))
        await bench.wait_widths(bench.negotiation_bound(), "widths before L0s round %d" % round_index)
        for port in bench.ports:
            port.receiver.randomize()
            port.sender.set_rate(1.0, limit=port.sender.taken_total + bench.rng.randint(1, 30))
        if round_index % 3 == 2:
            bench.channel_ab.corrupt_data([0], WORD)
        await bench.wait_until(lambda: all(port.sender.taken_total >= port.sender.limit for port in bench.ports),
                               2000, "bursts of round %d taken" % round_index)
        before = [port.l0s_entries for port in bench.ports]
        await bench.drain()
        # the layers send their last ACK, then stay silent past L0S_IDLE
        await bench.cycles(bench.timeouts.l0s_idle + 200)
        entered = [port.l0s_entries - count for port, count in zip(bench.ports, before)]
        if not all(entered):
            raise CheckError("round %d: L0s entries (A, B) %s after an idle gap" % (round_index, entered))
        bench.record("L0s round at %s/%s" % (WIDTH_NAME[bench.target(bench.a)], WIDTH_NAME[bench.target(bench.b)]))
    bench.channel_ab.data_requests.clear()
    await bench.drain()
    bench.final_checks()
    bench.check_corrupt_accounting()
    await check_rpl_counters(bench)
    for port in bench.ports:
        if port.fall_quiesced:
            raise CheckError("port %s: link fell around L0s: %s" % (port.name, port.fall_quiesced))
