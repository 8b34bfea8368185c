"""Each VC's receive wait against the switching bound, with consumers that keep the ready rule."""

import cocotb

from rpl_directed import HeadWatch, make_bench, switch_bound
from rpl_traffic import CheckError

PHASE = 1200


async def run_phases(bench, watches, phases):
    for name, setup in phases:
        for port in bench.ports:
            setup(port)
        await bench.cycles(PHASE)
        reports = ["%s %s" % (watch.port.name, watch.report()) for watch in watches]
        bench.log.info("after %s: %s", name, "; ".join(reports))
        bench.cover("receive wait phase %s" % name)


def judge(bench, watches, what):
    bound = switch_bound(bench.num_vc)
    worst = max(max(wait for wait, _ in watch.worst) for watch in watches)
    for watch in watches:
        print("MEASURE receive wait, %s, build %s, port %s: %s, %d cycles with a switch due (bound %d)"
              % (what, bench.build, watch.port.name, watch.report(), watch.contended, bound))
    print("MEASURE receive wait, %s, build %s: longest %d cycles (bound %d)" % (what, bench.build, worst, bound))
    late = ["port %s VC %d waited %d cycles up to cycle %d" % (watch.port.name, vc, wait, cycle)
            for watch in watches for vc, (wait, cycle) in enumerate(watch.worst) if wait > bound]
    idle = ["port %s VC %d" % (watch.port.name, vc) for watch in watches for vc in range(bench.num_vc)
            if len(watch.waits[vc]) < 50]
    if idle:
        raise CheckError("bench: fewer than 50 transfers measured at %s" % ", ".join(idle))
    if bench.num_vc > 1 and min(watch.contended for watch in watches) == 0:
        raise CheckError("bench: no cycle with a switch due")
    if late:
        raise CheckError("waits past the bound of %d cycles: %s" % (bound, "; ".join(late)))


@cocotb.test()
async def random_stalls(dut):
    """Every VC loaded, each consumer low for random stretches of up to 60, 20 or 4 cycles, then ready to a transfer."""
    bench = await make_bench(dut, variant=1)
    watches = [HeadWatch(bench, port, bench.watch[port.name]) for port in bench.ports]
    for port in bench.ports:
        port.sender.set_rate(1.0)

    def stretch(limit):
        return lambda port: port.receiver.set_all("stretch", stretch=limit)

    def mixed(port):
        for vc in range(bench.num_vc):
            port.receiver.set(vc, "stretch", stretch=bench.rng.choice((0, 4, 60)))

    def per_cycle(port):
        port.receiver.set_all("random", probability=bench.rng.uniform(0.1, 0.6))

    await run_phases(bench, watches, [("stretch 60", stretch(60)), ("stretch 20", stretch(20)),
                                      ("stretch 4", stretch(4)), ("mixed stretches", mixed),
                                      ("random rise", per_cycle)])
    await bench.drain()
    bench.final_checks()
    judge(bench, watches, "random stalls")


@cocotb.test()
async def together(dut):
    """Every consumer raises its ready in the same cycles, every period from 1 to NUM_VC + 2 cycles, every VC loaded."""
    bench = await make_bench(dut, variant=2)
    watches = [HeadWatch(bench, port, bench.watch[port.name]) for port in bench.ports]
    for port in bench.ports:
        port.sender.set_rate(1.0)
    phases = []
    for period in range(1, bench.num_vc + 3):
        phases.append(("period %d" % period,
                       lambda port, period=period: port.receiver.set_all("alternating", phase=0, period=period)))
    phases.append(("one VC stalled", lambda port: stall_one(bench, port)))
    await run_phases(bench, watches, phases)
    await bench.drain()
    bench.final_checks()
    judge(bench, watches, "readys rising together")


def stall_one(bench, port):
    """VC 0 stalled for the phase, the others ready every other cycle; VC 0 is measured in the other phases."""
    port.receiver.set_all("alternating", phase=0, period=2)
    port.receiver.set(0, "stalled")
