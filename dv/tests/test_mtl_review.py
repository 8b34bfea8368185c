"""Rows M1 to M4 of the design review on the Olivares-MTL pair."""

import cocotb

from mtl_bench import Bench
from mtl_flit import AMO_ADD, LINK_DOWN, OK, OP_ATOMIC, VC_REQ, VC_RSP, CheckError
from mtl_model import ID_VALUE
from test_mtl_perf import ONE_WAY_TARGET, WINDOW, check_streams, fast_bench, finish, measure, stream


async def make_bench(dut, variant, credits=None):
    bench = Bench(dut, variant=variant)
    if credits:
        bench.link.set_credits(credits)
    await bench.start()
    await bench.bring_up()
    return bench


def ok_count(bench, name):
    return bench.model.port(name).statuses["OK"]


@cocotb.test()
async def m1_single_credits(dut):
    """One or two credits per VC, granted at random, with both ports reading and writing each other."""
    bench = await make_bench(dut, 1, credits=[1, 1])
    rng = bench.rng
    for port in bench.ports:
        port.agent.mix = {"read": 40, "write": 40, "masked": 10, "atomic": 10}
        port.agent.set_rate(1.0)
        port.agent.response_ready = 0.9
        port.side.stall_probability = 0.05
        port.memory.error_rate = 0.0
    bench.link.return_delay = (1, 12)
    for _ in range(12):
        bench.link.set_credits([rng.randint(1, 2), rng.randint(1, 2)])
        await bench.cycles(120)
    await bench.drain()
    bench.final_checks()
    for port in bench.ports:
        if ok_count(bench, port.name) < 30:
            raise CheckError("port %s: only %d requests ended OK with single credits"
                             % (port.name, ok_count(bench, port.name)))
    await bench.check_counters()


@cocotb.test()
async def m2_atomic_contention(dut):
    """ATOMIC ADD of 1 on two words from the peer and from another port of the die at each memory.

    Each word's old values must be its start value plus 0, 1, 2 and so on,
    each once, and the word must end at its start value plus the number of
    additions, so no addition was lost or seen twice.
    """
    bench = await make_bench(dut, 2)
    words = {}
    for port in bench.ports:
        line = port.layout.base << 8 | 1 << 6
        chosen = [(line, 8), (line + 16, 4)]
        words[port.name] = chosen
        port.peer.memory.side_words = chosen
        port.peer.memory.side_rate = 0.05
        port.peer.memory.error_rate = 0.0
        port.peer.memory.latency = (1, 10)

        def maker(agent, chosen=chosen):
            request = agent.new_request()
            word = agent.rng.choice(chosen)
            agent.make_atomic(request, word[0] >> 8, operation=AMO_ADD, word=word)
            lane = request.first
            request.data &= ~(((1 << 64) - 1) << (512 * lane))
            request.data |= 1 << (512 * lane)
            request.ordered = int(agent.rng.random() < 0.1)
            return request

        port.agent.maker = maker
        port.agent.set_rate(0.9)
    start = {}
    for port in bench.ports:
        for word in words[port.name]:
            start[(port.name, word)] = port.peer.memory.read_value(*word)
    await bench.cycles(1500)
    for port in bench.ports:
        port.agent.maker = None
    await bench.drain()
    bench.final_checks()
    problems = []
    for port in bench.ports:
        memory = port.peer.memory
        for word in words[port.name]:
            address, size = word
            top = (1 << (8 * size)) - 1
            olds = [request.arrived[0].old for request in bench.model.port(port.name).done
                    if request.op == OP_ATOMIC and request.addr == address and request.status == OK]
            olds += [old for where, width, old in memory.side_log if (where, width) == word]
            first = start[(port.name, word)]
            expected = sorted((first + step) & top for step in range(len(olds)))
            final = memory.read_value(address, size)
            bench.log.info("word 0x%x: %d additions, %d from the side", address, len(olds),
                           sum(1 for where, width, _ in memory.side_log if (where, width) == word))
            if sorted(olds) != expected:
                problems.append("word 0x%x: old values are not a serial order" % address)
            if final != (first + len(olds)) & top:
                problems.append("word 0x%x ends at 0x%x after %d additions from 0x%x" % (address, final, len(olds),
                                                                                       first))
            if len(olds) < 20:
                problems.append("word 0x%x: only %d additions" % (address, len(olds)))
    if problems:
        raise CheckError("; ".join(problems))


@cocotb.test()
async def m3_port_reset(dut):
    """Each port reset alone in mid-traffic, with requests at its memory answered after the reset."""
    bench = await make_bench(dut, 3)
    # mostly reads and no fences, so that many requests are at each memory at once
    for port in bench.ports:
        port.memory.latency = (10, 60)
        port.memory.error_rate = 0.0
        port.agent.ordered_rate = 0.0
        port.agent.mix = {"read": 85, "write": 5, "masked": 5, "atomic": 5}
    bench.start_traffic(0.6, 1.0)
    for port in (bench.a, bench.b):
        await bench.cycles(300)
        await bench.wait_until(lambda: len(port.memory.outstanding) >= 4, 500, "four requests at memory %s" % port.name)
        busy = len(port.memory.outstanding)
        first = port.agent.make("read", take_id=False)
        seen = await bench.reset_port(port, bench.rng.randint(1, 6), bench.rng.randint(0, 4), first_request=first)
        bench.log.info("port %s reset with %d requests at its memory", port.name, busy)
        if busy < 3:
            raise CheckError("port %s: only %d requests at its memory when it was reset" % (port.name, busy))
        if seen["pready"] != 1 or seen["prdata"] != ID_VALUE or seen["pslverr"]:
            raise CheckError("port %s: APB read of ID in the first cycle after reset saw %s" % (port.name, seen))
        await bench.wait_until(lambda: first.status is not None, 20, "answer to the first request after reset")
        if first.status != LINK_DOWN:
            raise CheckError("port %s: first request after reset ended %d" % (port.name, first.status))
        await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 300, "tl_up after the reset")
    await bench.cycles(400)
    await bench.drain()
    bench.final_checks()
    for port in bench.ports:
        orphans = bench.model.port(port.name).orphans_retired
        bench.log.info("port %s: %d orphaned memory responses taken and dropped", port.name, orphans)
        if not orphans:
            raise CheckError("port %s: no orphaned memory response came back" % port.name)
        if ok_count(bench, port.name) < 20:
            raise CheckError("port %s: only %d requests ended OK" % (port.name, ok_count(bench, port.name)))


@cocotb.test()
async def m4_header_flits_do_not_wait(dut):
    """A reads from B while B writes to A: A's READ and WRITE_DONE flits leave within 2 cycles.

    A message leaves in the cycle after it enters the packer, or one cycle
    later when the other VC's flit went in that cycle; it never waits for
    PACK_WAIT.
    """
    bench = await make_bench(dut, 4, credits=[32, 32])
    sent = {VC_REQ: set(), VC_RSP: set()}

    def listener(kind, cycle, vc, messages):
        if kind == "tx":
            sent[vc].add(cycle)

    bench.a.listeners.append(listener)
    # no fences and no slow answers, which would stop the peer's receive and so the credits
    for port in bench.ports:
        port.side.stall_probability = 0.0
        port.side.gap_probability = 0.0
        port.memory.error_rate = 0.0
        port.memory.ready_probability = 1.0
        port.memory.latency = (1, 8)
        port.memory.long_rate = 0.0
        port.agent.response_ready = 1.0
        port.agent.stall_rate = 0.0
        port.agent.ordered_rate = 0.0
    bench.a.agent.mix = {"read": 1}
    bench.b.agent.mix = {"write": 1}
    bench.a.agent.set_rate(0.3)
    bench.b.agent.set_rate(0.3)

    # A's VC 1 without credit for a while: its READs must not wait behind the WRITE_DONEs held there
    bench.a.side.blocked = 1 << VC_RSP
    await bench.cycles(150)
    bench.a.side.blocked = 0
    # the held WRITE_DONEs leave as full flits, which a part-filled flit may yield to
    unblocked = bench.cycle
    settled = unblocked + 100
    await bench.cycles(1200)
    await bench.drain()
    bench.final_checks()

    problems = []
    collisions = 0
    blocked_reads = 0
    for request in bench.model.port("A").done:
        if request.sent is None or unblocked <= request.accepted < settled:
            continue
        wait = request.sent - request.accepted
        if request.accepted < unblocked:
            blocked_reads += 1
        if wait == 2 and request.accepted + 1 in sent[VC_RSP]:
            collisions += 1
        elif wait != 1:
            problems.append("%r sent %d cycles after acceptance" % (request, wait))
    for request in bench.model.port("B").done:
        if request.access is None or request.completion is None or request.access.retired < settled:
            continue
        retired = request.access.retired
        wait = request.completion[1] - retired
        if wait == 2 and retired + 1 in sent[VC_REQ]:
            collisions += 1
        elif wait != 1:
            problems.append("WRITE_DONE for %r sent %d cycles after the memory response" % (request, wait))
    bench.log.info("%d READs judged while VC 1 had no credit; %d messages waited one cycle for the other VC",
                   blocked_reads, collisions)
    if problems:
        raise CheckError("; ".join(problems[:6]))
    if not collisions or not blocked_reads:
        raise CheckError("the case was not reached: %d collisions, %d READs with VC 1 blocked"
                         % (collisions, blocked_reads))


@cocotb.test()
async def m1_back_to_back_on_few_credits(dut):
    """One-way writes with three credits a VC coming back in three cycles: a write flit in every cycle.

    Three credits cover the loop (taken, delivered and consumed a cycle
    later, returned a cycle after that), so the replay layer can take a flit
    every cycle, and the packer must use tx_credit_two to keep up.
    """
    bench = await fast_bench(dut, 5)
    bench.link.set_credits([3, 3])
    bench.link.return_delay = (1, 1)
    stream(bench, bench.a, "write")
    shares = await measure(bench)
    await finish(bench)
    check_streams(shares, (("A", "s_req"), ("B", "m_mem_req")))
    share, per_cycle, _ = shares["A"]
    if per_cycle < (WINDOW - 2) / WINDOW or share < ONE_WAY_TARGET:
        raise CheckError("writes on three credits: %.2f flits a cycle, %.1f %% with data" % (per_cycle, 100 * share))
