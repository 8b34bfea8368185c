"""Completion timeouts of Olivares-MTL: late responses, the race with the response register, the wait at s_req."""

import cocotb

from mtl_bench import Bench
from mtl_flit import (
    AMO_ADD,
    BAD_REQUEST,
    LINK_DOWN,
    OK,
    TIMEOUT,
    VC_REQ,
    CheckError,
    byte_mask_of_lines,
    lanes_of,
)
from mtl_model import IRQ_TIMEOUT, REG_COUNTER, REG_CTRL, REG_IRQ_STATUS

HOLD = 10 ** 6


async def make_bench(dut, variant, settings=None):
    bench = Bench(dut, variant=variant)
    if settings:
        bench.settings.update(settings)
    await bench.start()
    await bench.bring_up()
    return bench


def quiet(bench):
    for port in bench.ports:
        port.side.stall_probability = 0.0
        port.side.gap_probability = 0.0
        port.memory.error_rate = 0.0
        port.memory.long_rate = 0.0
        port.memory.ready_probability = 1.0
        port.memory.latency = (2, 6)
        port.agent.response_ready = 1.0
        port.agent.stall_rate = 0.0
        # a stall drawn during bring-up would otherwise run on
        port.agent.stall = 0


def hold(memory):
    memory.latency = (HOLD, HOLD)
    memory.long_rate = 0.0


def read_request(port, block, first=0, lines=1, ordered=0):
    request = port.agent.make("read", block=block, take_id=False)
    request.addr = block << 8 | first << 6
    request.lines = lines
    request.ordered = ordered
    return request


def write_request(port, block, first=0, lines=1, ordered=0):
    request = port.agent.make("write", block=block, take_id=False)
    request.addr = block << 8 | first << 6
    request.lines = lines
    request.mask = byte_mask_of_lines(lanes_of(first, lines))
    request.ordered = ordered
    return request


def atomic_request(port, block):
    request = port.agent.new_request(take_id=False)
    port.agent.make_atomic(request, block, operation=AMO_ADD, word=(block << 8 | 0x48, 8))
    request.ordered = 0
    return request


async def expect_status(bench, request, status, limit, what):
    await bench.wait_until(lambda: request.status is not None, limit, what)
    if request.status != status:
        raise CheckError("%s: %r ended with status %d, expected %d" % (what, request, request.status, status))


def check_timeout_age(request, tick, limit):
    """The TIMEOUT is loaded at the tick that makes it pending or the cycle after."""
    age = request.appeared - request.accepted
    if not (limit - 1) * tick < age <= limit * tick + 1:
        raise CheckError("%r: TIMEOUT on m_rsp %d cycles after acceptance, expected more than %d and at most %d"
                         % (request, age, (limit - 1) * tick, limit * tick + 1))


@cocotb.test()
async def late_response_later(dut):
    """A read, a write and an atomic each time out; their late responses are dropped and free the tag.

    While a tag is quarantined the next requests take the next tag; once
    the late response has come, the tag is the lowest free one again.
    """
    tick, limit = 32, 2
    bench = await make_bench(dut, 1, settings={"tick": tick, "ticks": limit})
    quiet(bench)
    a, b = bench.a, bench.b
    hot = a.layout.hot
    state = bench.model.port("A")

    makers = (lambda: read_request(a, hot[0], first=1, lines=2), lambda: write_request(a, hot[1], first=0, lines=4),
              lambda: atomic_request(a, hot[2]))
    for round_number, make in enumerate(makers):
        hold(b.memory)
        slow = make()
        a.agent.send(slow)
        await bench.wait_until(lambda: slow.access is not None, 50, "the slow request at B's memory")
        b.memory.latency = (2, 6)
        await expect_status(bench, slow, TIMEOUT, limit * tick + 50, "TIMEOUT of %r" % slow)
        check_timeout_age(slow, tick, limit)
        if slow.tag != 0:
            raise CheckError("%r took tag %d on an idle port, expected 0" % (slow, slow.tag))

        # tag 0 is quarantined: two requests in turn both take tag 1
        for step in range(2):
            other = read_request(a, hot[3], first=step)
            a.agent.send(other)
            await expect_status(bench, other, OK, 100, "request beside the quarantined tag")
            if other.tag != 1:
                raise CheckError("%r took tag %d while tag 0 was quarantined, expected 1" % (other, other.tag))

        late_before = state.counts["LATE_RESPONSE"]
        slow.access.due = bench.cycle
        await bench.wait_until(lambda: state.counts["LATE_RESPONSE"] == late_before + 1, 100,
                               "late response of %r" % slow)
        await bench.cycles(8)
        after = read_request(a, hot[3], first=3)
        a.agent.send(after)
        await expect_status(bench, after, OK, 100, "request after the late response")
        if after.tag != 0:
            raise CheckError("%r took tag %d after the late response freed tag 0" % (after, after.tag))

    for name, expected in (("TIMEOUT", 3), ("LATE_RESPONSE", 3)):
        value = await bench.read(a, REG_COUNTER[name])
        if value != expected:
            raise CheckError("CNT_%s reads %d, expected %d" % (name, value, expected))
    status = await bench.read(a, REG_IRQ_STATUS)
    if not status >> IRQ_TIMEOUT & 1:
        raise CheckError("IRQ_STATUS.TIMEOUT clear after three timeouts: 0x%x" % status)
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def timeout_meets_response(dut):
    """The link response of a read reaches the response register around the cycle its TIMEOUT does.

    The response path and the timeout are measured first, then each trial
    moves the memory's answer one cycle against the TIMEOUT. Whichever is
    loaded first is delivered, the other dropped, and in either case the
    tag is free again afterwards: the next request takes tag 0.
    """
    tick, limit = 16, 2
    bench = await make_bench(dut, 2, settings={"tick": tick, "ticks": limit})
    quiet(bench)
    bench.link.latency = (1, 1)
    bench.link.return_delay = (1, 1)
    a, b = bench.a, bench.b
    hot = a.layout.hot
    state = bench.model.port("A")
    hold(b.memory)

    # response path: memory answer to m_rsp
    probe = read_request(a, hot[0])
    a.agent.send(probe)
    await bench.wait_until(lambda: probe.access is not None, 50, "the probe at B's memory")
    due = bench.cycle + 2
    probe.access.due = due
    await expect_status(bench, probe, OK, 40, "response to the probe")
    path = probe.appeared - due

    # timeout: acceptance to m_rsp, at one phase of the tick
    start = bench.cycle + 5
    timed = read_request(a, hot[0])
    bench.at(start, lambda: a.agent.send(timed))
    await expect_status(bench, timed, TIMEOUT, limit * tick + 40, "TIMEOUT of the calibration read")
    check_timeout_age(timed, tick, limit)
    phase = timed.accepted % tick
    offset = timed.appeared - timed.accepted
    late = state.counts["LATE_RESPONSE"]
    timed.access.due = bench.cycle
    await bench.wait_until(lambda: state.counts["LATE_RESPONSE"] == late + 1, 50, "late response of the calibration")
    bench.log.info("response path %d cycles, TIMEOUT %d cycles after acceptance at tick phase %d", path, offset,
                   phase)

    outcomes = {}
    for shift in range(-5, 6):
        start = bench.cycle + 6
        start += (phase - start) % tick
        request = read_request(a, hot[1], first=(shift + 5) % 4)
        bench.at(start, lambda request=request: a.agent.send(request))
        due = start + offset - path + shift
        placed = []

        def place(cycle, request=request, due=due, placed=placed):
            if request.access is not None and not placed:
                if request.access.taken >= due:
                    bench.fail("trial read taken by memory at cycle %d, after its due cycle %d"
                               % (request.access.taken, due))
                request.access.due = due
                placed.append(cycle)

        bench.hooks.append(place)
        late = state.counts["LATE_RESPONSE"]
        await bench.wait_until(lambda: request.status is not None, limit * tick + 40, "answer of trial %d" % shift)
        if request.accepted != start:
            raise CheckError("trial read presented at cycle %d was accepted at cycle %d" % (start, request.accepted))
        if request.status == TIMEOUT:
            check_timeout_age(request, tick, limit)
            await bench.wait_until(lambda: state.counts["LATE_RESPONSE"] == late + 1, 60,
                                   "late response of trial %d" % shift)
        elif request.status != OK:
            raise CheckError("trial %d ended with status %d" % (shift, request.status))
        await bench.cycles(6)
        bench.hooks.remove(place)
        if request.tag != 0:
            raise CheckError("trial %d: %r took tag %d, expected 0 after the previous trial settled"
                             % (shift, request, request.tag))
        outcomes[shift] = "TIMEOUT" if request.status == TIMEOUT else "OK"
    bench.log.info("outcome by shift of the memory answer: %s", outcomes)
    if set(outcomes.values()) != {"OK", "TIMEOUT"}:
        raise CheckError("the trials did not cross the race: %s" % outcomes)

    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def wait_timeout_at_s_req(dut):
    """A write waits at s_req while the data field belongs to a VC 1 flit that s_tx_ready holds back.

    With no tag of A outstanding, the write must be answered TIMEOUT after
    the completion timeout and send nothing.
    """
    tick, limit = 32, 3
    bench = await make_bench(dut, 3, settings={"tick": tick, "ticks": limit})
    quiet(bench)
    a, b = bench.a, bench.b
    sent = []

    def listener(kind, cycle, vc, messages):
        if kind == "tx" and vc == VC_REQ:
            sent.append(cycle)

    a.listeners.append(listener)

    # B reads from A; A's READ_DATA takes the data field and cannot leave
    a.side.stall_probability = 1.0
    remote = read_request(b, b.layout.hot[0], lines=4)
    b.agent.send(remote)
    await bench.wait_until(lambda: remote.access is not None and remote.access.retired is not None, 60,
                           "B's read answered by A's memory")
    await bench.cycles(2)

    write = write_request(a, a.layout.hot[1], lines=2)
    a.agent.send(write)
    await expect_status(bench, write, TIMEOUT, limit * tick + 40, "TIMEOUT of the write waiting at s_req")
    waited = write.accepted - write.presented
    if not (limit - 1) * tick < waited <= limit * tick + 1:
        raise CheckError("the write waited %d cycles at s_req, expected more than %d and at most %d"
                         % (waited, (limit - 1) * tick, limit * tick + 1))
    if write.appeared != write.accepted + 1:
        raise CheckError("TIMEOUT of the write on m_rsp %d cycles after acceptance, expected 1"
                         % (write.appeared - write.accepted))
    if sent or write.tag is not None:
        raise CheckError("A sent request flits at cycles %s while its only request waited at s_req" % sent[:4])

    a.side.stall_probability = 0.0
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def local_answers_keep_their_status(dut):
    """Local answers wait behind a stalled m_rsp past the timeout and still end BAD_REQUEST or LINK_DOWN.

    Two answers fill the response register and the holding place; the
    third request waits at s_req longer than the timeout.
    """
    tick, limit = 16, 2
    bench = await make_bench(dut, 4, settings={"tick": tick, "ticks": limit})
    quiet(bench)
    a = bench.a
    agent = a.agent
    results = []

    for disabled in (False, True):
        if disabled:
            await bench.write(a, REG_CTRL, 2)
        agent.response_ready = 0.0
        first = agent.make("bad", take_id=False)
        second = agent.make("bad", take_id=False)
        third = agent.make("bad" if not disabled else "read", take_id=False)
        third.ordered = 0
        for request in (first, second, third):
            agent.send(request)
        await bench.wait_until(lambda: third.presented is not None, 40, "third request presented")
        await bench.cycles(limit * tick * 2)
        if third.accepted is not None:
            raise CheckError("%r accepted after %d cycles with the response register and holding place full"
                             % (third, third.accepted - third.presented))
        agent.response_ready = 1.0
        expected = LINK_DOWN if disabled else BAD_REQUEST
        for request in (first, second):
            await expect_status(bench, request, BAD_REQUEST, 40, "answer to %r" % request)
        await expect_status(bench, third, expected, 40, "answer to %r after a long wait" % third)
        results.append((third.wanted, third.accepted - third.presented))
    bench.log.info("third requests waited at s_req: %s", results)
    timeouts = await bench.read(a, REG_COUNTER["TIMEOUT"])
    if timeouts:
        raise CheckError("CNT_TIMEOUT reads %d after local answers only" % timeouts)
    await bench.write(a, REG_CTRL, 3)
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()
