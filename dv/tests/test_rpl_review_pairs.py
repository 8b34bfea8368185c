"""Receive VC switching under every pair of alternating consumers (design review finding R2)."""

import itertools

import cocotb

from rpl_directed import SwitchWatch, make_bench
from rpl_traffic import CheckError

# A VC whose consumer is ready once in every 2 or 3 cycles, with payloads
# waiting at its head, must transfer within this many cycles whatever the
# other VC's consumer does: eight of its own slowest ready periods.
PAIR_BOUND = 24
WINDOW = 150


@cocotb.test()
async def alternating_pairs(dut):
    """VC 0 and VC 1 each ready once every 2 or 3 cycles at every phase, at both ports, other VCs stalled."""
    bench = await make_bench(dut, variant=1)
    if bench.num_vc < 2:
        raise CheckError("build %s has one VC, nothing to switch between" % bench.build)
    watches = [SwitchWatch(bench, port, [0, 1]) for port in bench.ports]
    for port in bench.ports:
        port.sender.set_rate(1.0, vcs=[0, 1])
        for vc in range(2, bench.num_vc):
            port.receiver.set(vc, "stalled")
    starved = []
    worst = 0
    for periods in ((2, 2), (2, 3), (3, 2), (3, 3)):
        for phases in itertools.product(range(periods[0]), range(periods[1])):
            for port in bench.ports:
                for vc in (0, 1):
                    port.receiver.set(vc, "alternating", phase=phases[vc], period=periods[vc])
            await bench.cycles(40)
            for watch in watches:
                watch.clear()
            await bench.cycles(WINDOW)
            for port, watch in zip(bench.ports, watches):
                gaps = [watch.gaps[0], watch.gaps[1]]
                worst = max(worst, min(max(gaps), WINDOW))
                if max(gaps) > PAIR_BOUND:
                    starved.append("%s periods %s phases %s waits %s" % (port.name, periods, phases, gaps))
    print("MEASURE R2 every pair of alternating consumers: longest wait %s cycles (bound %d), %d of %d cases "
          "over the bound" % (worst if worst < WINDOW else ">= %d" % WINDOW, PAIR_BOUND, len(starved), 2 * 25))
    await bench.drain()
    bench.final_checks()
    if starved:
        raise CheckError("a VC waited past %d cycles: %s" % (PAIR_BOUND, "; ".join(starved)))
