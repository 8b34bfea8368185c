"""Receive VC switching with every pair of alternating consumers."""

import itertools

import cocotb

from rpl_bench import Bench
from rpl_traffic import CheckError

WINDOW = 500
MINIMUM = 20


@cocotb.test()
async def alternating_pairs(dut):
    """Consumers of VC 0 and VC 1 always ready or ready once every 2 or 3 cycles, at every phase; both must progress."""
    bench = Bench(dut, variant=1)
    bench.track_latency = True
    await bench.start()
    await bench.bring_up()
    for port in bench.ports:
        port.scoreboard.keep_delivered = True
    if bench.num_vc < 2:
        raise CheckError("build %s has one VC, nothing to switch between" % bench.build)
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
    bound = 10 * bench.num_vc
    worst = max(longest_wait(port) for port in bench.ports)
    print("MEASURE receive VC progress, consumers ready once in every 1 to 3 cycles, build %s: %d cycles (bound %d)"
          % (bench.build, worst[0], bound))
    if stuck:
        raise CheckError("a VC made no progress in %d cycles: %s" % (WINDOW, "; ".join(stuck)))
    if worst[0] > bound:
        raise CheckError("VC %d payload waited %d cycles at the head at port %s, bound %d"
                         % (worst[1], worst[0], worst[2], bound))


def longest_wait(port, vcs=(0, 1), since=0, until=None):
    """Longest time a payload waited at the head of its VC before it transferred.

    A payload is waiting from 2 cycles after its flit arrived, the receive
    latency, or from the cycle after its predecessor transferred. Only the
    waiting from since and the transfers up to until are counted.
    """
    delivered = port.scoreboard.last_delivered
    worst = (0, -1, port.name)
    for vc in vcs:
        arrivals = sorted((cycle, data) for (flit_vc, data), cycle in port.data_arrived.items() if flit_vc == vc)
        previous = None
        for arrived, data in arrivals:
            if data not in delivered:
                break
            done = delivered[data]
            start = arrived + 2 if previous is None else max(arrived + 2, previous + 1)
            if until is None or done <= until:
                worst = max(worst, (done - max(start, since), vc, port.name))
            previous = done
    return worst


@cocotb.test()
async def stalled_neighbour(dut):
    """VC 0 stalled with payloads waiting, VC 1 ready once in every 2 or 3 cycles: VC 1 within the bound."""
    bench = Bench(dut, variant=2)
    bench.track_latency = True
    await bench.start()
    await bench.bring_up()
    if bench.num_vc < 2:
        raise CheckError("build %s has one VC, nothing to switch between" % bench.build)
    for port in bench.ports:
        port.scoreboard.keep_delivered = True
        port.sender.set_rate(0.8, vcs=[0, 1])
        port.receiver.set_all("stalled")
    await bench.cycles(300)
    worst = (0, -1, "")
    for period in (2, 3):
        for port in bench.ports:
            port.receiver.set(1, "alternating", phase=bench.rng.randrange(period), period=period)
        since = bench.cycle + 1
        await bench.cycles(WINDOW)
        until = bench.cycle
        for port in bench.ports:
            port.receiver.set(1, "stalled")
        await bench.cycles(20)
        worst = max([worst] + [longest_wait(port, (1,), since, until) for port in bench.ports])
    bench.cover("stalled VC beside a periodic one")
    await bench.drain()
    bench.final_checks()
    bound = 10 * bench.num_vc
    print("MEASURE receive VC progress beside a stalled VC, build %s: %d cycles (bound %d)"
          % (bench.build, worst[0], bound))
    if worst[0] > bound:
        raise CheckError("VC 1 payload waited %d cycles at the head at port %s, bound %d" % (worst[0], worst[2], bound))
