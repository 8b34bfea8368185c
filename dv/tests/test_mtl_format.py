"""Malformed flits of every kind, one at a time on an idle pair, each counted exactly in CNT_MALFORMED."""

import cocotb

from mtl_bench import Bench
from mtl_flit import VC_REQ, VC_RSP, CheckError, malformed_kinds, malformed_payload
from mtl_model import IRQ_MALFORMED, REG_COUNTER, REG_IRQ_STATUS


@cocotb.test()
async def each_malformed_kind(dut):
    """Every kind on both ports, several times; the count must step by the messages the kind holds."""
    bench = Bench(dut, variant=1)
    await bench.start()
    await bench.bring_up()
    rng = bench.rng
    problems = []
    for port in bench.ports:
        counted = 0
        for vc in (VC_REQ, VC_RSP):
            for kind in malformed_kinds(vc, bench.num_tags):
                for _ in range(3):
                    payload, messages, _ = malformed_payload(rng, vc, bench.num_tags, kind=kind)
                    bench.model.injected[payload] = messages
                    bench.link.inject(port.side, vc, payload, bench.cycle)
                    await bench.wait_until(lambda: payload not in bench.model.injected, 50, "delivery of a %s flit" % kind)
                    await bench.idle(4)
                    value = await bench.read(port, REG_COUNTER["MALFORMED"])
                    if value - counted != messages:
                        problems.append("port %s VC %d %s: CNT_MALFORMED stepped by %d, expected %d"
                                        % (port.name, vc, kind, value - counted, messages))
                    counted = value
        status = await bench.read(port, REG_IRQ_STATUS)
        if not status >> IRQ_MALFORMED & 1:
            problems.append("port %s: IRQ_STATUS.MALFORMED not set" % port.name)
    await bench.drain()
    bench.final_checks()
    if problems:
        raise CheckError("; ".join(sorted(set(problems))[:8]))
