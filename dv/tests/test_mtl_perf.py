"""Throughput and latency targets of Olivares-MTL, measured on the pair with a replay layer that never stalls."""

import cocotb

from mtl_bench import Bench
from mtl_flit import BAD_REQUEST, OK, VC_REQ, CheckError

ONE_WAY_TARGET = 0.97
BOTH_WAYS_TARGET = 0.75
WINDOW = 800


async def fast_bench(dut, variant):
    """Plenty of credits, one-cycle link latency, no stalls anywhere, memories answering in 1 or 2 cycles."""
    bench = Bench(dut, variant=variant)
    bench.link.set_credits([64, 64])
    bench.link.latency = (1, 1)
    bench.link.return_delay = (1, 2)
    for port in bench.ports:
        port.side.stall_probability = 0.0
        port.side.gap_probability = 0.0
        port.memory.latency = (1, 2)
        port.memory.long_rate = 0.0
        port.memory.ready_probability = 1.0
        port.memory.idle_probability = 0.2
        port.memory.error_rate = 0.0
        port.agent.response_ready = 1.0
        port.agent.stall_rate = 0.0
    await bench.start()
    await bench.bring_up()
    return bench


def stream(bench, port, kind, blocks=64):
    """Keeps port's agent busy with whole-block requests to blocks that never conflict."""
    layout = port.layout
    state = {"next": 0}

    def maker(agent):
        block = layout.base + 0x10 + state["next"] % blocks
        state["next"] += 1
        request = bench.block_request(port, kind, block)
        request.id = agent.free_ids.popleft()
        return request

    port.agent.maker = maker
    port.agent.set_rate(1.0)


async def measure(bench, warm_up=150, window=WINDOW):
    """Share of data flits sent by each port, and the messages a cycle on the four streams, in a window."""
    await bench.cycles(warm_up)
    start = {port.name: (sum(port.flits.values()), sum(port.data_flits.values()), dict(port.streams))
             for port in bench.ports}
    await bench.cycles(window)
    shares = {}
    for port in bench.ports:
        flits = sum(port.flits.values()) - start[port.name][0]
        data = sum(port.data_flits.values()) - start[port.name][1]
        rates = {stream: (count - start[port.name][2][stream]) / window for stream, count in port.streams.items()}
        shares[port.name] = (data / flits if flits else 0.0, flits / window, rates)
        bench.log.info("MEASURE port %s sends %d flits in %d cycles, %d with data: %.1f %% data, %.2f flits a cycle; "
                       "messages a cycle: %s", port.name, flits, window, data, 100.0 * shares[port.name][0],
                       shares[port.name][1], " ".join("%s %.3f" % item for item in rates.items()))
    return shares


def check_streams(shares, streams):
    """Each named (port, stream) must carry a message in every cycle of the window but the two at its ends."""
    for name, stream in streams:
        rate = shares[name][2][stream]
        if rate < (WINDOW - 2) / WINDOW:
            raise CheckError("port %s: %s carries %.3f messages a cycle, target one a cycle" % (name, stream, rate))


async def finish(bench):
    for port in bench.ports:
        port.agent.maker = None
    await bench.drain()
    bench.final_checks()


@cocotb.test()
async def one_way_writes(dut):
    """A writes 256-byte blocks to B: A's flits must carry data in at least 97 % of cases."""
    bench = await fast_bench(dut, 1)
    stream(bench, bench.a, "write")
    shares = await measure(bench)
    await finish(bench)
    check_streams(shares, (("A", "s_req"), ("A", "m_rsp"), ("B", "m_mem_req"), ("B", "s_mem_rsp")))
    if shares["A"][0] < ONE_WAY_TARGET:
        raise CheckError("one-way writes: %.1f %% of A's flits carry data, target %.0f %%"
                         % (100 * shares["A"][0], 100 * ONE_WAY_TARGET))


@cocotb.test()
async def one_way_reads(dut):
    """A reads 256-byte blocks from B: B's flits must carry data in at least 97 % of cases."""
    bench = await fast_bench(dut, 2)
    stream(bench, bench.a, "read")
    shares = await measure(bench)
    await finish(bench)
    check_streams(shares, (("A", "s_req"), ("A", "m_rsp"), ("B", "m_mem_req"), ("B", "s_mem_rsp")))
    if shares["B"][0] < ONE_WAY_TARGET:
        raise CheckError("one-way reads: %.1f %% of B's flits carry data, target %.0f %%"
                         % (100 * shares["B"][0], 100 * ONE_WAY_TARGET))


@cocotb.test()
async def both_ways_reads(dut):
    """Both ports read 256-byte blocks from each other: each direction at least 75 % data flits."""
    bench = await fast_bench(dut, 3)
    for port in bench.ports:
        stream(bench, port, "read")
    shares = await measure(bench)
    await finish(bench)
    for name, (share, _, _) in shares.items():
        if share < BOTH_WAYS_TARGET:
            raise CheckError("both ways reading: %.1f %% of %s's flits carry data, target %.0f %%"
                             % (100 * share, name, 100 * BOTH_WAYS_TARGET))


@cocotb.test()
async def both_ways_writes(dut):
    """Both ports write 256-byte blocks to each other: each direction at least 75 % data flits."""
    bench = await fast_bench(dut, 4)
    for port in bench.ports:
        stream(bench, port, "write")
    shares = await measure(bench)
    await finish(bench)
    for name, (share, _, _) in shares.items():
        if share < BOTH_WAYS_TARGET:
            raise CheckError("both ways writing: %.1f %% of %s's flits carry data, target %.0f %%"
                             % (100 * share, name, 100 * BOTH_WAYS_TARGET))


@cocotb.test()
async def latency_idle(dut):
    """One request at a time on an idle pair: every step of its path against the latency table."""
    bench = await fast_bench(dut, 5)
    for port in bench.ports:
        port.memory.answer_order = "oldest"
    arrivals = {}

    def watch(port):
        def listener(kind, cycle, vc, data):
            if kind == "rx" and vc == VC_REQ:
                arrivals.setdefault(port.name, []).append(cycle)
        return listener

    for port in bench.ports:
        port.listeners.append(watch(port))
    kinds = ("read", "write", "masked", "atomic")
    results = []
    for index in range(16):
        port = bench.ports[index % 2]
        peer = port.peer
        kind = kinds[index // 2 % 4]
        request = port.agent.make(kind, block=port.layout.base + index, take_id=False)
        request.ordered = 0
        arrivals[peer.name] = []
        port.agent.send(request)
        await bench.wait_until(lambda: request.done is not None, 200, "response to %r" % request)
        access = request.access
        steps = {
            "s_req to s_tx_valid": request.sent - request.accepted,
            "m_rx to m_mem_req_valid": access.presented - arrivals[peer.name][0],
            "s_mem_rsp to s_tx_valid": request.completion[1] - access.retired,
            "m_rx to m_rsp_valid": request.appeared - request.arrived[1],
        }
        results.append((request, steps))
        await bench.idle(4)
    local = port.agent.make("bad", take_id=False)
    port.agent.send(local)
    await bench.wait_until(lambda: local.done is not None, 50, "BAD_REQUEST response")
    await bench.drain()
    bench.final_checks()
    limits = {"s_req to s_tx_valid": 1, "m_rx to m_mem_req_valid": 2, "s_mem_rsp to s_tx_valid": 1,
              "m_rx to m_rsp_valid": 2}
    worst = dict.fromkeys(limits, 0)
    problems = []
    for request, steps in results:
        if request.status != OK:
            problems.append("%r ended %d" % (request, request.status))
        for step, value in steps.items():
            worst[step] = max(worst[step], value)
            if value > limits[step]:
                problems.append("%s %d cycles for %r" % (step, value, request))
    bench.log.info("worst latencies: %s", worst)
    if local.status != BAD_REQUEST or local.appeared != local.accepted + 1:
        problems.append("local answer on m_rsp %s cycles after acceptance, status %s"
                        % (local.appeared - local.accepted, local.status))
    if problems:
        raise CheckError("; ".join(problems[:6]))
