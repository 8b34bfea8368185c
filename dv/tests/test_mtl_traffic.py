"""Random requests both ways between two Olivares-MTL ports, clean and with flushes, timeouts and malformed flits."""

import cocotb

from mtl_bench import Bench
from mtl_flit import VC_REQ, VC_RSP, CheckError, malformed_payload


async def make_bench(dut, variant=0, settings=None):
    bench = Bench(dut, variant=variant)
    if settings:
        bench.settings.update(settings)
    await bench.start()
    await bench.bring_up()
    return bench


def shuffle_conditions(bench):
    """New random rates, latencies, credits and stalls for the next phase."""
    rng = bench.rng
    bench.start_traffic(0.3, 1.0)
    bench.link.latency = rng.choice(((1, 2), (1, 6), (4, 20)))
    bench.link.return_delay = rng.choice(((1, 3), (1, 12)))
    for port in bench.ports:
        port.side.stall_probability = rng.choice((0.0, 0.1, 0.4))
        port.side.gap_probability = rng.choice((0.0, 0.1, 0.3))
        memory = port.memory
        memory.latency = rng.choice(((1, 4), (1, 16), (8, 40)))
        memory.ready_probability = rng.choice((1.0, 0.8, 0.4))
        memory.error_rate = rng.choice((0.0, 0.03))
        agent = port.agent
        agent.response_ready = rng.choice((1.0, 0.8, 0.4))
        agent.stall_rate = rng.choice((0.0, 0.01))


def inject_malformed(bench, count):
    """Mixes flits that the receive unit must drop into random directions and VCs."""
    rng = bench.rng
    kinds = []
    for _ in range(count):
        side = rng.choice(bench.link.sides)
        vc = rng.choice((VC_REQ, VC_RSP))
        payload, messages, kind = malformed_payload(rng, vc, bench.num_tags)
        bench.model.injected[payload] = messages
        bench.link.inject(side, vc, payload, bench.cycle)
        kinds.append(kind)
    bench.log.info("cycle %d: malformed flits injected: %s", bench.cycle, " ".join(kinds))


def check_moved(bench, minimum):
    for port in bench.ports:
        state = bench.model.port(port.name)
        if state.statuses["OK"] < minimum:
            raise CheckError("port %s: only %d requests ended OK" % (port.name, state.statuses["OK"]))


@cocotb.test()
async def random_clean(dut):
    """Random traffic both ways with memory errors, bad requests and requests outside the aperture."""
    bench = await make_bench(dut, variant=1)
    for port in bench.ports:
        port.memory.side_rate = 0.02
    for _ in range(3):
        shuffle_conditions(bench)
        inject_malformed(bench, bench.rng.randint(2, 6))
        await bench.cycles(600)
    await bench.drain()
    bench.final_checks()
    check_moved(bench, 40)
    await bench.check_counters()
    for port in bench.ports:
        await bench.check_status(port)


@cocotb.test()
async def random_small_credits(dut):
    """Both ports reading and writing each other while the replay layer grants one or two credits at random."""
    bench = await make_bench(dut, variant=2)
    for _ in range(3):
        shuffle_conditions(bench)
        bench.link.set_credits([bench.rng.randint(1, 2), bench.rng.randint(1, 2)])
        bench.link.return_delay = (1, 10)
        await bench.cycles(600)
    await bench.drain()
    bench.final_checks()
    check_moved(bench, 20)
    await bench.check_counters()


@cocotb.test()
async def random_flush_and_malformed(dut):
    """Flush episodes in mid-traffic, and malformed flits mixed into both directions."""
    bench = await make_bench(dut, variant=3)
    rng = bench.rng
    for episode in range(4):
        shuffle_conditions(bench)
        inject_malformed(bench, rng.randint(2, 6))
        await bench.cycles(rng.randint(200, 500))
        first = rng.choice(bench.link.sides)
        bench.link.flush(first, bench.cycle, rng.randint(0, 6), rng.randint(2, 30))
        await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 300, "tl_up after the flush")
    await bench.cycles(300)
    await bench.drain()
    bench.final_checks()
    check_moved(bench, 20)
    await bench.check_counters()


@cocotb.test()
async def random_timeouts(dut):
    """A short completion timeout against slow memories: timeouts, late responses and quarantined tags."""
    bench = await make_bench(dut, variant=4, settings={"tick": 16, "ticks": 3})
    for phase in range(3):
        shuffle_conditions(bench)
        for port in bench.ports:
            port.memory.latency = (1, 20)
            port.memory.long_latency = (40, 90)
            port.memory.long_rate = 0.15
        await bench.cycles(600)
    await bench.drain(limit=6000)
    bench.final_checks()
    await bench.check_counters()
    for port in bench.ports:
        state = bench.model.port(port.name)
        bench.log.info("port %s: %d timeouts, %d late responses", port.name, state.counts["TIMEOUT"],
                       state.counts["LATE_RESPONSE"])
    if not any(bench.model.port(port.name).counts["TIMEOUT"] for port in bench.ports):
        raise CheckError("no request timed out")


@cocotb.test()
async def random_mixed(dut):
    """Flushes, a short timeout, slow memories, malformed flits and small credits in one run."""
    bench = await make_bench(dut, variant=5, settings={"tick": 32, "ticks": 3})
    rng = bench.rng
    for episode in range(4):
        shuffle_conditions(bench)
        bench.link.set_credits([rng.randint(1, 4), rng.randint(1, 4)])
        for port in bench.ports:
            port.memory.long_latency = (40, 90)
            port.memory.long_rate = 0.1
        inject_malformed(bench, rng.randint(1, 4))
        await bench.cycles(rng.randint(200, 500))
        bench.flush()
        await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 300, "tl_up after the flush")
    await bench.cycles(200)
    await bench.drain(limit=6000)
    bench.final_checks()
    check_moved(bench, 10)
    await bench.check_counters()
    # every tag FREE again, including one whose TIMEOUT was taken in the cycle of a flush
    for port in bench.ports:
        await bench.check_status(port)
