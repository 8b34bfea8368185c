"""Receive VC switching with every pair of alternating consumers."""

import itertools

import cocotb

from rpl_directed import HeadWatch, make_bench, switch_bound
from rpl_traffic import CheckError

WINDOW = 500
MINIMUM = 20


async def switching_bench(dut, variant):
    bench = await make_bench(dut, variant=variant)
    if bench.num_vc < 2:
        raise CheckError("build %s has one VC, nothing to switch between" % bench.build)
    heads = [HeadWatch(bench, port, bench.watch[port.name]) for port in bench.ports]
    return bench, heads


@cocotb.test()
async def alternating_pairs(dut):
    """Readys of VC 0 and VC 1 rising always or once every 2 or 3 cycles, at every phase; both move within the bound."""
    bench, heads = await switching_bench(dut, variant=1)
    for port in bench.ports:
        port.sender.set_rate(0.8, vcs=[0, 1])
        for vc in range(2, bench.num_vc):
            port.receiver.set(vc, "stalled")
    stuck = []
    for periods in ((1, 2), (2, 1), (2, 2), (2, 3), (3, 2), (3, 3)):
        for phases in itertools.product(range(periods[0]), range(periods[1])):
            for port in bench.ports:
                for vc in (0, 1):
                    port.receiver.set(vc, "alternating", phase=phases[vc], period=periods[vc])
            before = [list(port.receiver.delivered_per_vc) for port in bench.ports]
            await bench.cycles(WINDOW)
            for port, counts in zip(bench.ports, before):
                moved = [port.receiver.delivered_per_vc[vc] - counts[vc] for vc in (0, 1)]
                bench.log.info("port %s: periods %s phases %s moved %s", port.name, periods, phases, moved)
                if min(moved) < MINIMUM:
                    stuck.append("%s periods %s phases %s moved %s" % (port.name, periods, phases, moved))
            bench.cover("alternating consumers, periods %s" % (periods,))
    await bench.drain()
    bench.final_checks()
    bound = switch_bound(bench.num_vc)
    worst = max((watch.worst[vc][0], vc, watch.port.name) for watch in heads for vc in (0, 1))
    print("MEASURE receive VC wait, readys rising once in every 1 to 3 cycles, build %s: %d cycles (bound %d), "
          "%d switches due" % (bench.build, worst[0], bound, sum(watch.contended for watch in heads)))
    if stuck:
        raise CheckError("a VC made no progress in %d cycles: %s" % (WINDOW, "; ".join(stuck)))
    if worst[0] > bound:
        raise CheckError("VC %d payload waited %d cycles at port %s, bound %d" % (worst[1], worst[0], worst[2], bound))


@cocotb.test()
async def stalled_neighbour(dut):
    """VC 0 stalled with payloads waiting, VC 1's ready rising once in every 2 or 3 cycles: VC 1 within the bound."""
    bench, heads = await switching_bench(dut, variant=2)
    for port in bench.ports:
        port.sender.set_rate(0.8, vcs=[0, 1])
        port.receiver.set_all("stalled")
    await bench.cycles(300)
    worst = (0, -1, "")
    for period in (2, 3):
        for port in bench.ports:
            port.receiver.set(1, "alternating", phase=bench.rng.randrange(period), period=period)
        for watch in heads:
            watch.clear()
        await bench.cycles(WINDOW)
        for port in bench.ports:
            port.receiver.set(1, "stalled")
        worst = max([worst] + [(watch.worst[1][0], watch.worst[1][1], watch.port.name) for watch in heads])
        if min(len(watch.waits[1]) for watch in heads) < MINIMUM:
            raise CheckError("VC 1 moved fewer than %d payloads beside the stalled VC 0" % MINIMUM)
        await bench.cycles(20)
    bench.cover("stalled VC beside a periodic one")
    await bench.drain()
    bench.final_checks()
    bound = switch_bound(bench.num_vc)
    print("MEASURE receive VC wait beside a stalled VC, build %s: %d cycles (bound %d)"
          % (bench.build, worst[0], bound))
    if worst[0] > bound:
        raise CheckError("VC 1 payload waited %d cycles up to cycle %d at port %s, bound %d" % (worst + (bound,)))
