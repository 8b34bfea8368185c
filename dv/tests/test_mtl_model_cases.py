"""Cases of the completer issue-pipeline model on the pair: conflicts in the load cycle, stale answers after reset."""

import cocotb

from mtl_bench import Bench
from mtl_flit import AMO_ADD, OK, OP_READ, CheckError, byte_mask_of_lines, lanes_of

HOLD = 10 ** 6


async def make_bench(dut, variant):
    bench = Bench(dut, variant=variant)
    await bench.start()
    await bench.bring_up()
    return bench


def steady(bench):
    """A link and memories without random delays, so that a trial's timing depends only on its settings."""
    bench.link.latency = (1, 1)
    bench.link.return_delay = (1, 1)
    for port in bench.ports:
        port.side.stall_probability = 0.0
        port.side.gap_probability = 0.0
        port.memory.error_rate = 0.0
        port.memory.long_rate = 0.0
        port.memory.ready_probability = 1.0
        port.memory.idle_probability = 0.0
        port.memory.latency = (HOLD, HOLD)
        port.agent.response_ready = 1.0
        port.agent.stall_rate = 0.0
        # a stall drawn during bring-up would otherwise run on
        port.agent.stall = 0


def make(port, kind, block, first=0, lines=1, ordered=0):
    agent = port.agent
    if kind == "atomic":
        request = agent.new_request(take_id=False)
        agent.make_atomic(request, block, operation=AMO_ADD, word=(block << 8 | first << 6 | 8, 8))
    else:
        request = agent.make(kind, block=block, take_id=False)
        request.addr = block << 8 | first << 6
        request.lines = lines
        if kind == "write":
            request.mask = byte_mask_of_lines(lanes_of(first, lines))
    request.ordered = ordered
    return request


def conflicting(first, second):
    if first.ordered or second.ordered:
        return True
    if first.block != second.block or not first.lanes & second.lanes:
        return False
    return not (first.op == OP_READ and second.op == OP_READ)


async def run_pair(bench, first, second, gap, hold_first):
    """first accepted, second gap cycles later; first's memory answer comes hold_first cycles after it is taken."""
    a, b = bench.a, bench.b
    start = bench.cycle + 3
    bench.at(start, lambda: a.agent.send(first))
    bench.at(start + gap, lambda: a.agent.send(second))
    placed = []

    def place(cycle):
        for request, hold in ((first, hold_first), (second, 2)):
            if request.access is not None and request not in placed:
                request.access.due = request.access.taken + hold
                placed.append(request)

    bench.hooks.append(place)
    for request in (first, second):
        await bench.wait_until(lambda: request.status is not None, 200, "answer to %r" % request)
    bench.hooks.remove(place)
    for request in (first, second):
        if request.status != OK:
            raise CheckError("%r ended with status %d" % (request, request.status))
    if conflicting(first, second) and second.access.taken <= first.access.retired:
        raise CheckError("%r issued at cycle %d, before the response to %r was taken at %d"
                         % (second, second.access.taken, first, first.access.retired))
    return second.delivered


PAIRS = (
    ("write", 0, 1, 0, "write", 0, 1, 0),
    ("write", 0, 2, 0, "read", 1, 1, 0),
    ("read", 1, 3, 0, "write", 3, 1, 0),
    ("atomic", 2, 1, 0, "read", 2, 1, 0),
    ("read", 0, 4, 0, "read", 0, 4, 0),
    ("read", 0, 1, 1, "read", 3, 1, 0),
    ("write", 0, 1, 0, "read", 1, 2, 1),
    ("write", 0, 2, 0, "write", 2, 2, 0),
)


@cocotb.test()
async def conflict_with_the_issuing_request(dut):
    """The second request reaches the head around the cycle the first issues: a conflict must hold it back."""
    bench = await make_bench(dut, 1)
    steady(bench)
    a = bench.a
    blocks = a.layout.hot
    trials = met = 0
    for index, (kind1, first1, lines1, ordered1, kind2, first2, lines2, ordered2) in enumerate(PAIRS):
        for gap in range(1, 6):
            block = blocks[(index + gap) % 3]
            first = make(a, kind1, block, first1, lines1, ordered1)
            second = make(a, kind2, block, first2, lines2, ordered2)
            delivered = await run_pair(bench, first, second, gap, hold_first=6)
            trials += 1
            # the second leaves the receive register in the cycle after it transfers
            if delivered is not None and 0 <= first.access.taken - delivered <= 2:
                met += 1
    bench.log.info("%d pairs judged, %d with the second at the head as the first issued", trials, met)
    if not met:
        raise CheckError("no trial brought the second request to the head as the first issued")
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def entry_freed_in_the_load_cycle(dut):
    """The first request's response is taken around the cycle the second, conflicting, reaches the head.

    A conflict bit kept for the freed entry would hold the second request
    for ever, which the wait for its answer catches.
    """
    bench = await make_bench(dut, 2)
    steady(bench)
    a = bench.a
    blocks = a.layout.hot
    trials = met = 0
    for index, (kind1, first1, lines1, ordered1, kind2, first2, lines2, ordered2) in enumerate(PAIRS):
        if kind1 == kind2 == "read" and not ordered1 and not ordered2:
            continue
        for hold in range(2, 10):
            block = blocks[(index + hold) % 3]
            first = make(a, kind1, block, first1, lines1, ordered1)
            second = make(a, kind2, block, first2, lines2, ordered2)
            delivered = await run_pair(bench, first, second, 4, hold_first=hold)
            if delivered is not None and 0 <= first.access.retired - delivered <= 2:
                met += 1
            trials += 1
    bench.log.info("%d pairs judged, %d with the first's response taken as the second reached the head",
                   trials, met)
    if not met:
        raise CheckError("no trial took the first response as the second request reached the head")
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def stale_response_after_reset(dut):
    """B is reset with A's read at its memory on entry 0; the stale answer must not be taken for A's next read.

    After the release, A's next read would take entry 0 again. B's memory
    answers the old read while mem_idle is low, and only then goes idle.
    """
    bench = await make_bench(dut, 3)
    steady(bench)
    a, b = bench.a, bench.b
    block = a.layout.hot[1]
    old = make(a, "read", block, 0, 4)
    a.agent.send(old)
    await bench.wait_until(lambda: old.access is not None, 50, "the old read at B's memory")
    b.memory.never_idle = True
    await bench.reset_port(b, 6, 1)
    await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 300, "tl_up after the reset")

    new = make(a, "read", block, 2, 1)
    a.agent.send(new)
    await bench.wait_until(lambda: new.sent is not None, 50, "the new read sent")
    await bench.cycles(10)
    old.access.due = bench.cycle
    await bench.wait_until(lambda: old.access.retired is not None, 50, "the stale answer taken")
    await bench.cycles(10)
    if new.access is not None:
        raise CheckError("%r issued at cycle %d with mem_idle low since the reset" % (new, new.access.taken))
    b.memory.never_idle = False
    b.memory.idle_probability = 0.5
    b.memory.latency = (2, 4)
    await bench.wait_until(lambda: new.status is not None, 100, "answer to the new read")
    if new.status != OK or new.access.taken <= old.access.retired:
        raise CheckError("%r ended %d, issued at %s after the stale answer at %d"
                         % (new, new.status, new.access and new.access.taken, old.access.retired))
    bench.log.info("old read on entry %d, new read on entry %d", old.access.tag, new.access.tag)
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()
