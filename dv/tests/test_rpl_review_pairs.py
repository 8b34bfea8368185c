"""Receive VC switching under every pair of alternating consumers (design review finding R2)."""

import itertools

import cocotb

from rpl_directed import HeadWatch, SwitchWatch, make_bench, switch_bound
from rpl_traffic import CheckError

WINDOW = 150


@cocotb.test()
async def alternating_pairs(dut):
    """Readys of VC 0 and VC 1 each rising once every 2 or 3 cycles at every phase, at both ports, other VCs stalled."""
    bench = await make_bench(dut, variant=1)
    if bench.num_vc < 2:
        raise CheckError("build %s has one VC, nothing to switch between" % bench.build)
    heads = [HeadWatch(bench, port, bench.watch[port.name]) for port in bench.ports]
    for port in bench.ports:
        SwitchWatch(bench, port, [0, 1])
        port.sender.set_rate(1.0, vcs=[0, 1])
        for vc in range(2, bench.num_vc):
            port.receiver.set(vc, "stalled")
    bound = switch_bound(bench.num_vc)
    late = []
    worst = 0
    cases = 0
    for periods in ((2, 2), (2, 3), (3, 2), (3, 3)):
        for phases in itertools.product(range(periods[0]), range(periods[1])):
            for port in bench.ports:
                for vc in (0, 1):
                    port.receiver.set(vc, "alternating", phase=phases[vc], period=periods[vc])
            await bench.cycles(40)
            for watch in heads:
                watch.clear()
            await bench.cycles(WINDOW)
            for watch in heads:
                cases += 1
                waits = [watch.worst[0][0], watch.worst[1][0]]
                worst = max(worst, max(waits))
                if max(waits) > bound or min(len(watch.waits[0]), len(watch.waits[1])) < WINDOW // 8:
                    late.append("%s periods %s phases %s waits %s after %s transfers"
                                % (watch.port.name, periods, phases, waits, [len(watch.waits[vc]) for vc in (0, 1)]))
    print("MEASURE R2 every pair of alternating consumers: longest wait %d cycles (bound %d), %d of %d cases "
          "over the bound or short of transfers" % (worst, bound, len(late), cases))
    await bench.drain()
    bench.final_checks()
    if late:
        raise CheckError("a VC waited past %d cycles or hardly moved: %s" % (bound, "; ".join(late)))
