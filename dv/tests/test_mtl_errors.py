"""Error cases of Olivares-MTL: link down, bad requests, aperture and memory errors, malformed and bad responses."""

import cocotb

from mtl_bench import Bench, read
from mtl_flit import (
    ADDRESS_ERROR,
    AMO_ADD,
    BAD_REQUEST,
    DATA_W,
    LINK_DOWN,
    LINK_RESET,
    MEMORY_ERROR,
    OK,
    OP_ATOMIC,
    OP_READ,
    OP_WRITE,
    T_ATOMIC,
    T_ATOMIC_DONE,
    T_READ,
    T_READ_DATA,
    T_WRITE,
    T_WRITE_DONE,
    T_WRITE_MASKED,
    TIMEOUT,
    VC_REQ,
    VC_RSP,
    CheckError,
    Message,
    byte_mask_of_lines,
    encode_payload,
    lanes_of,
)
from mtl_model import (
    IRQ_BAD_RESPONSE,
    IRQ_MALFORMED,
    REG_APERTURE_BASE_HI,
    REG_APERTURE_BASE_LO,
    REG_APERTURE_LIMIT_HI,
    REG_APERTURE_LIMIT_LO,
    REG_COUNTER,
    REG_CTRL,
    REG_IRQ_STATUS,
    REG_STATUS,
    RW_REGISTERS,
)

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


def request_of(port, op, block, first=0, lines=1, mask=None, amo_op=AMO_ADD, amo_size=1, offset=0):
    """A request with every field given; fields the operation ignores keep the agent's noise."""
    request = port.agent.new_request(take_id=False)
    request.op = op
    request.ordered = 0
    request.wanted = "directed"
    if op == OP_ATOMIC:
        word = (block << 8 | first << 6 | offset, 4 << amo_size)
        port.agent.make_atomic(request, block, operation=amo_op, word=word)
        request.amo_size = amo_size
        request.addr = block << 8 | first << 6 | offset
        return request
    request.addr = block << 8 | first << 6 | offset
    request.lines = lines
    if op == OP_WRITE:
        request.data = port.agent.rng.getrandbits(DATA_W)
        request.mask = byte_mask_of_lines(lanes_of(first, min(lines, 4 - first))) if mask is None else mask
    elif op == 3:
        request.mask = 0
    return request


async def expect_status(bench, request, status, limit, what):
    await bench.wait_until(lambda: request.status is not None, limit, what)
    if request.status != status:
        raise CheckError("%s: %r ended with status %d, expected %d" % (what, request, request.status, status))


def check_local_timing(request):
    """On an idle port a local answer is accepted when presented and on m_rsp in the next cycle."""
    if request.accepted != request.presented or request.appeared != request.accepted + 1:
        raise CheckError("%r presented at %d, accepted at %s, answered on m_rsp at %s"
                         % (request, request.presented, request.accepted, request.appeared))


class FlitCount:
    """Flits each port sends on each VC."""

    def __init__(self, bench):
        self.sent = {port.name: [0, 0] for port in bench.ports}
        for port in bench.ports:
            port.listeners.append(self.listener(port.name))

    def listener(self, name):
        def seen(kind, cycle, vc, messages):
            if kind == "tx":
                self.sent[name][vc] += 1
        return seen


async def local_answers(bench, port, requests, status, flits):
    before = list(flits.sent[port.name])
    for request in requests:
        port.agent.send(request)
        await expect_status(bench, request, status, 20, "local answer to %r" % request)
        check_local_timing(request)
    if flits.sent[port.name] != before:
        raise CheckError("port %s sent flits %s -> %s while answering locally" % (port.name, before,
                                                                                  flits.sent[port.name]))


@cocotb.test()
async def link_down_and_enables(dut):
    """tl_up low and REQ_ENABLE clear give LINK_DOWN and send nothing; CPL_ENABLE clear gives ADDRESS_ERROR."""
    bench = await make_bench(dut, 1)
    quiet(bench)
    a, b = bench.a, bench.b
    flits = FlitCount(bench)
    hot = a.layout.hot

    def goods():
        return [request_of(a, OP_READ, hot[0], first=1, lines=2), request_of(a, OP_WRITE, hot[1], lines=4),
                request_of(a, OP_ATOMIC, hot[2], first=2, offset=8)]

    # the replay layer of A not up
    a.side.up = 0
    await bench.cycles(2)
    status = await bench.read(a, REG_STATUS)
    if status & 1:
        raise CheckError("STATUS.TL_UP set with tl_up low: 0x%x" % status)
    await local_answers(bench, a, goods(), LINK_DOWN, flits)
    await local_answers(bench, a, [request_of(a, 3, hot[0])], BAD_REQUEST, flits)
    a.side.up_at = bench.cycle + 1
    await bench.wait_until(lambda: a.side.up, 10, "tl_up at A")
    await bench.cycles(2)

    # requests disabled at A, its completer still serves B
    await bench.write(a, REG_CTRL, 2)
    await local_answers(bench, a, goods(), LINK_DOWN, flits)
    await local_answers(bench, a, [request_of(a, OP_READ, hot[0], lines=0)], BAD_REQUEST, flits)
    remote = request_of(b, OP_READ, b.layout.hot[0], lines=4)
    b.agent.send(remote)
    await expect_status(bench, remote, OK, 100, "B's read with A's requests disabled")

    # completer disabled at A: B's requests never reach A's memory
    await bench.write(a, REG_CTRL, 1)
    taken = a.memory.taken_total
    refused = [request_of(b, OP_READ, b.layout.hot[0]), request_of(b, OP_WRITE, b.layout.hot[1], lines=2),
               request_of(b, OP_ATOMIC, b.layout.hot[2], offset=16)]
    for request in refused:
        b.agent.send(request)
    for request in refused:
        await expect_status(bench, request, ADDRESS_ERROR, 100, "B's request with A's completer disabled")
    if a.memory.taken_total != taken:
        raise CheckError("A's memory took %d requests with its completer disabled" % (a.memory.taken_total - taken))
    own = request_of(a, OP_READ, hot[0], first=3)
    a.agent.send(own)
    await expect_status(bench, own, OK, 100, "A's read with its completer disabled")

    await bench.write(a, REG_CTRL, 3)
    for name, port, expected in (("LINK_DOWN", a, 6), ("BAD_REQUEST", a, 2), ("ADDRESS_ERROR", a, 3)):
        value = await bench.read(port, REG_COUNTER[name])
        if value != expected:
            raise CheckError("port %s: CNT_%s reads %d, expected %d" % (port.name, name, value, expected))
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def bad_requests(dut):
    """Every kind of bad request gets BAD_REQUEST and sends nothing; the near misses are good."""
    bench = await make_bench(dut, 2)
    quiet(bench)
    a = bench.a
    flits = FlitCount(bench)
    block = a.layout.hot[1]
    line_mask = byte_mask_of_lines

    bad = [
        request_of(a, 3, block),
        request_of(a, 3, block, lines=4),
        request_of(a, OP_READ, block, offset=1),
        request_of(a, OP_READ, block, offset=32),
        request_of(a, OP_WRITE, block, first=1, offset=4),
        request_of(a, OP_READ, block, lines=0),
        request_of(a, OP_WRITE, block, lines=0, mask=0),
        request_of(a, OP_READ, block, lines=5),
        request_of(a, OP_READ, block, lines=6),
        request_of(a, OP_WRITE, block, lines=7, mask=line_mask(0xF)),
        request_of(a, OP_READ, block, first=1, lines=4),
        request_of(a, OP_READ, block, first=3, lines=2),
        request_of(a, OP_WRITE, block, first=2, lines=3, mask=line_mask(0xC)),
        request_of(a, OP_WRITE, block, first=0, lines=1, mask=line_mask(0x1) | 1 << 64),
        request_of(a, OP_WRITE, block, first=0, lines=3, mask=line_mask(0x7) | 1 << 255),
        request_of(a, OP_WRITE, block, first=2, lines=1, mask=1 << 0),
    ]
    for operation in range(10, 16):
        bad.append(request_of(a, OP_ATOMIC, block, amo_op=operation, offset=8))
    for offset in (1, 2, 3):
        bad.append(request_of(a, OP_ATOMIC, block, amo_size=0, offset=offset))
    for offset in (1, 4, 6):
        bad.append(request_of(a, OP_ATOMIC, block, amo_size=1, offset=8 + offset))
    await local_answers(bench, a, bad, BAD_REQUEST, flits)

    # near misses: each of these is a good request
    good = [
        request_of(a, OP_READ, block, first=3, lines=1),
        request_of(a, OP_READ, block, first=0, lines=4),
        request_of(a, OP_WRITE, block, first=0, lines=4),
        request_of(a, OP_WRITE, block, first=1, lines=2, mask=line_mask(0x6) & ~(1 << 100)),
        request_of(a, OP_ATOMIC, block, amo_size=0, offset=4),
        request_of(a, OP_ATOMIC, block, amo_size=1, amo_op=9, offset=16),
    ]
    good[0].mask = (1 << 256) - 1
    good[4].lines = 0
    good[5].lines = 7
    good[5].mask = 1 << 3
    for request in good:
        a.agent.send(request)
    for request in good:
        await expect_status(bench, request, OK, 200, "near miss %r" % request)
    value = await bench.read(a, REG_COUNTER["BAD_REQUEST"])
    if value != len(bad):
        raise CheckError("CNT_BAD_REQUEST reads %d after %d bad requests" % (value, len(bad)))
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def aperture_errors(dut):
    """Blocks at and beyond both ends of B's aperture, in the low and high words, and B's completer disabled.

    An ADDRESS_ERROR is answered in its place in the order without waiting
    for an ordered request at memory or for a free entry.
    """
    bench = await make_bench(dut, 3)
    quiet(bench)
    a, b = bench.a, bench.b
    base, limit = a.layout.base, a.layout.limit
    far = 1 << 32 if limit >> 32 < 0x1FFFF else -(1 << 32)
    cases = [
        (base - 1, ADDRESS_ERROR), (base, OK), (limit, OK), (limit + 1, ADDRESS_ERROR),
        (base + far, ADDRESS_ERROR), (limit + far, ADDRESS_ERROR), (base + 0x800, OK),
    ]
    ops = (OP_READ, OP_WRITE, OP_ATOMIC)
    requests = []
    for index, (block, status) in enumerate(cases):
        for op in ops:
            request = request_of(a, op, block, first=index % 4, lines=1, offset=8 * (op == OP_ATOMIC))
            requests.append((request, status))
    taken = b.memory.taken_total
    for request, _ in requests:
        a.agent.send(request)
    for request, status in requests:
        await expect_status(bench, request, status, 300, "request to block 0x%x" % request.block)
    errors = sum(1 for _, status in requests if status == ADDRESS_ERROR)
    if b.memory.taken_total - taken != len(requests) - errors:
        raise CheckError("B's memory took %d requests, %d were inside the aperture"
                         % (b.memory.taken_total - taken, len(requests) - errors))

    # behind an ordered write held at memory, and behind a full table
    b.memory.latency = (HOLD, HOLD)
    fence = request_of(a, OP_WRITE, base, lines=4)
    fence.ordered = 1
    outside = request_of(a, OP_READ, limit + 1, first=2)
    a.agent.send(fence)
    a.agent.send(outside)
    await expect_status(bench, outside, ADDRESS_ERROR, 100, "ADDRESS_ERROR behind an ordered write at memory")
    if fence.access is None or fence.access.retired is not None:
        raise CheckError("the ordered write was not at memory when the ADDRESS_ERROR was answered")
    fill = [request_of(a, OP_READ, base + 1, first=index % 4) for index in range(bench.cpl_depth)]
    for request in fill:
        a.agent.send(request)
    fence.access.due = bench.cycle
    await bench.wait_until(lambda: len(b.memory.outstanding) == bench.cpl_depth, 8 * bench.cpl_depth + 100,
                           "a full completer table")
    outside = request_of(a, OP_WRITE, base - 1, first=1)
    a.agent.send(outside)
    await expect_status(bench, outside, ADDRESS_ERROR, 100, "ADDRESS_ERROR with every entry at memory")
    b.memory.latency = (2, 6)
    for access in list(b.memory.outstanding.values()):
        access.due = bench.cycle

    # completer disabled
    for request in fill:
        await expect_status(bench, request, OK, 400, "read filling the table")
    await bench.write(b, REG_CTRL, 1)
    refused = request_of(a, OP_READ, base, first=0)
    a.agent.send(refused)
    await expect_status(bench, refused, ADDRESS_ERROR, 100, "request with B's completer disabled")
    await bench.write(b, REG_CTRL, 3)
    value = await bench.read(b, REG_COUNTER["ADDRESS_ERROR"])
    if value != errors + 3:
        raise CheckError("B's CNT_ADDRESS_ERROR reads %d, expected %d" % (value, errors + 3))
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def memory_errors(dut):
    """Every operation answered with an error by B's memory ends MEMORY_ERROR and changes nothing."""
    bench = await make_bench(dut, 4)
    quiet(bench)
    a, b = bench.a, bench.b
    block = a.layout.hot[1]
    before = b.memory.snapshot(block)
    b.memory.error_rate = 1.0
    failing = [request_of(a, OP_READ, block, lines=4), request_of(a, OP_WRITE, block, lines=4),
               request_of(a, OP_WRITE, block, first=1, lines=2, mask=1 << 70 | 1 << 190),
               request_of(a, OP_ATOMIC, block, first=3, offset=24), request_of(a, OP_READ, block, first=2, lines=1)]
    for request in failing:
        a.agent.send(request)
    for request in failing:
        await expect_status(bench, request, MEMORY_ERROR, 200, "request failed by B's memory")
    b.memory.error_rate = 0.0
    if b.memory.snapshot(block) != before:
        raise CheckError("block 0x%x changed although every request to it failed" % block)
    check = request_of(a, OP_READ, block, lines=4)
    a.agent.send(check)
    await expect_status(bench, check, OK, 100, "read after the errors")
    value = await bench.read(b, REG_COUNTER["MEMORY_ERROR"])
    if value != len(failing):
        raise CheckError("B's CNT_MEMORY_ERROR reads %d after %d errors" % (value, len(failing)))
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


def message(kind, tag=0, **fields):
    result = Message(kind, tag)
    for name, value in fields.items():
        setattr(result, name, value)
    return result


class Injector:
    """Flits sent to a port through the replay-layer model, with what its receive unit must count."""

    def __init__(self, bench):
        self.bench = bench
        self.malformed = {port.name: 0 for port in bench.ports}

    def send(self, port, vc, headers, malformed, bad_responses=0, mask=None):
        bench = self.bench
        payload = encode_payload(headers, data=bench.rng.getrandbits(DATA_W), mask=mask)
        bench.model.injected[payload] = malformed
        bench.link.inject(port.side, vc, payload, bench.cycle)
        self.malformed[port.name] += malformed
        state = bench.model.port(port.name)
        for _ in range(bad_responses):
            state.count("BAD_RESPONSE", IRQ_BAD_RESPONSE)


@cocotb.test()
async def malformed_messages(dut):
    """Each kind of malformed message is dropped and counted exactly; a request dropped so times out."""
    tick, limit = 32, 2
    bench = await make_bench(dut, 5, settings={"tick": tick, "ticks": limit})
    quiet(bench)
    a, b = bench.a, bench.b
    injector = Injector(bench)
    tags = bench.num_tags
    free_tag = tags - 1
    unknown = [kind | 3 << 4 for kind in (5, 6, 7, 11, 12, 13, 14, 15)]
    taken = a.memory.taken_total

    # requests toward A's completer
    requests = [
        ([unknown[0]], 1),
        ([unknown[1], unknown[2]], 2),
        ([message(T_READ_DATA, 1, first=0, count=1)], 1),
        # the EMPTY slot 0 and each message after it count one each
        ([0, unknown[3], message(T_READ, 2, block=5)], 3),
        ([unknown[4], message(T_WRITE_MASKED, 4, block=9, first=0, count=4)], 2),
        ([message(T_READ, 5, block=3, first=2, count=3)], 1),
        ([message(T_WRITE, 6, block=3, first=3, count=2)], 1),
        ([message(T_ATOMIC, 7, addr=0x1240, amo_op=10, amo_size=1)], 1),
        ([message(T_ATOMIC, 8, addr=0x1244, amo_op=0, amo_size=1)], 1),
        ([message(T_ATOMIC, 9, addr=0x1242, amo_op=1, amo_size=0)], 1),
        ([unknown[5], unknown[6], unknown[7], unknown[0]], 4),
    ]
    for headers, count in requests:
        injector.send(a, VC_REQ, headers, count)

    # responses toward A's requester, no tag of A outstanding
    responses = [
        ([message(T_WRITE_DONE, tags)], 1, 0),
        ([message(T_WRITE_DONE, free_tag, status=status) for status in (1, 2, 3, 4)], 4, 0),
        ([message(T_ATOMIC_DONE, free_tag, status=7)], 1, 0),
        ([message(T_READ_DATA, free_tag, first=2, count=3)], 1, 0),
        ([message(T_READ, free_tag)], 1, 0),
        ([message(T_WRITE_MASKED, free_tag, first=0, count=4)], 1, 0),
        ([message(T_WRITE_DONE, free_tag), 0, message(T_WRITE_DONE, free_tag)], 1, 1),
        ([message(T_READ_DATA, free_tag, first=0, count=2), message(T_READ_DATA, free_tag, first=1, count=1)], 1, 1),
        ([message(T_READ_DATA, tags, first=0, count=2), message(T_READ_DATA, free_tag, first=0, count=1)], 1, 1),
        ([message(T_WRITE_DONE, free_tag, status=2)] * 4, 4, 0),
    ]
    for headers, count, bad in responses:
        mask = None
        if headers[0].type == T_WRITE_MASKED:
            # the slots under the mask look like messages and must not be read
            mask = unknown[1] << 0 | unknown[2] << 104 | (unknown[3] & 0xFFFF) << 208
        injector.send(a, VC_RSP, headers, count, bad_responses=bad, mask=mask)
    await bench.wait_until(lambda: not bench.link.owed(), 300, "every injected flit taken by A")
    await bench.cycles(10)

    # counts that differ are reported at the end, after the dropped request is judged
    problems = []
    for name, expected in (("MALFORMED", injector.malformed["A"]), ("BAD_RESPONSE", 3)):
        value = await bench.read(a, REG_COUNTER[name])
        if value != expected:
            problems.append("A's CNT_%s reads %d, expected %d" % (name, value, expected))
            bench.model.port("A").exact.discard(name)
    status = await bench.read(a, REG_IRQ_STATUS)
    if status & (1 << IRQ_MALFORMED | 1 << IRQ_BAD_RESPONSE) != 1 << IRQ_MALFORMED | 1 << IRQ_BAD_RESPONSE:
        raise CheckError("A's IRQ_STATUS 0x%x after malformed messages and bad responses" % status)
    if a.memory.taken_total != taken:
        raise CheckError("A's memory took %d requests from malformed flits" % (a.memory.taken_total - taken))

    # a read of A made malformed on its way: B drops it, A times out
    original = bench.link.taken
    armed = []

    def taken_with_corruption(side, vc, payload, cycle):
        if armed and side is a.side and vc == VC_REQ:
            armed.clear()
            # line count 4 from line 2 runs past the block
            payload |= 3 << 67
            bench.model.injected[payload] = 1
            injector.malformed["B"] += 1
        original(side, vc, payload, cycle)

    def mark_lost(kind, cycle, vc, messages):
        if kind == "tx" and vc == VC_REQ:
            for sent in messages:
                request = bench.model.port("A").tags.get(sent.tag)
                if request is dropped:
                    request.lost = True

    bench.link.taken = taken_with_corruption
    a.listeners.append(mark_lost)
    dropped = request_of(a, OP_READ, a.layout.hot[0], first=2, lines=1)
    armed.append(True)
    a.agent.send(dropped)
    await expect_status(bench, dropped, TIMEOUT, limit * tick + 100, "the read dropped as malformed")
    bench.link.taken = original
    # differs from the dropped read, which the model would otherwise match first
    after = request_of(a, OP_READ, a.layout.hot[0], first=3, lines=1)
    a.agent.send(after)
    await expect_status(bench, after, OK, 100, "a read after the dropped one")
    value = await bench.read(b, REG_COUNTER["MALFORMED"])
    if value != injector.malformed["B"]:
        problems.append("B's CNT_MALFORMED reads %d, expected %d" % (value, injector.malformed["B"]))

    # the dropped read's tag stays quarantined until a flush frees it
    if after.tag == dropped.tag:
        problems.append("tag %d of the timed-out read was taken again with no late response" % dropped.tag)
    bench.flush(first=a.side, gap=2, down=5)
    await bench.wait_until(lambda: not a.side.up, 10, "tl_up low at A")
    await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 100, "tl_up after the flush")
    freed = request_of(a, OP_READ, a.layout.hot[1], first=1, lines=1)
    a.agent.send(freed)
    await expect_status(bench, freed, OK, 100, "a read after the flush")
    if freed.tag != dropped.tag:
        problems.append("first read after the flush took tag %d, the freed tag %d is lower" % (freed.tag, dropped.tag))
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()
    if problems:
        raise CheckError("; ".join(problems))


@cocotb.test()
async def bad_responses(dut):
    """Responses for a free tag, of the wrong type, and for a tag whose LINK_RESET is pending are dropped."""
    bench = await make_bench(dut, 6)
    quiet(bench)
    a, b = bench.a, bench.b
    injector = Injector(bench)

    # a free tag
    injector.send(a, VC_RSP, [message(T_WRITE_DONE, bench.num_tags - 1)], 0, bad_responses=1)
    injector.send(a, VC_RSP, [message(T_ATOMIC_DONE, 3, old=0x1234)], 0, bad_responses=1)

    # the wrong type for an outstanding read, which stays outstanding
    b.memory.latency = (HOLD, HOLD)
    held = request_of(a, OP_READ, a.layout.hot[0], lines=4)
    a.agent.send(held)
    await bench.wait_until(lambda: held.access is not None, 60, "the read held at B's memory")
    injector.send(a, VC_RSP, [message(T_WRITE_DONE, held.tag)], 0, bad_responses=1)
    injector.send(a, VC_RSP, [message(T_ATOMIC_DONE, held.tag, old=5)], 0, bad_responses=1)
    await bench.wait_until(lambda: not bench.link.owed(), 100, "the wrong responses taken by A")
    await bench.cycles(10)
    if held.status is not None:
        raise CheckError("%r answered %d by a response of the wrong type" % (held, held.status))
    b.memory.latency = (2, 6)
    held.access.due = bench.cycle
    await expect_status(bench, held, OK, 100, "the read after the wrong responses")

    # a pending LINK_RESET: m_rsp stalled across a flush
    b.memory.latency = (HOLD, HOLD)
    pending = request_of(a, OP_WRITE, a.layout.hot[1], lines=2)
    a.agent.send(pending)
    await bench.wait_until(lambda: pending.access is not None, 60, "the write held at B's memory")
    a.agent.response_ready = 0.0
    bench.flush(first=a.side, gap=1, down=5)
    await bench.wait_until(lambda: not a.side.up and not b.side.up, 10, "tl_up low at both ports")
    await bench.wait_until(lambda: all(side.up for side in bench.link.sides), 100, "tl_up after the flush")
    injector.send(a, VC_RSP, [message(T_WRITE_DONE, pending.tag)], 0, bad_responses=1)
    await bench.wait_until(lambda: not bench.link.owed(), 100, "the response for the pending LINK_RESET")
    await bench.cycles(5)
    if pending.done is not None or pending.status not in (None, LINK_RESET):
        raise CheckError("%r taken with status %s while m_rsp was stalled" % (pending, pending.status))
    a.agent.response_ready = 1.0
    await expect_status(bench, pending, LINK_RESET, 100, "the write outstanding at the flush")
    b.memory.latency = (2, 6)
    pending.access.due = bench.cycle

    value = await bench.read(a, REG_COUNTER["BAD_RESPONSE"])
    if value != 5:
        raise CheckError("A's CNT_BAD_RESPONSE reads %d, expected 5" % value)
    status = await bench.read(a, REG_IRQ_STATUS)
    if not status >> IRQ_BAD_RESPONSE & 1:
        raise CheckError("A's IRQ_STATUS.BAD_RESPONSE clear: 0x%x" % status)
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()


@cocotb.test()
async def enables_and_irq_clear(dut):
    """After reset the read-write registers hold their reset values and a completer with CPL_ENABLE still 0
    answers ADDRESS_ERROR inside its aperture; IRQ_STATUS bits clear only where a one is written."""
    bench = Bench(dut, variant=7)
    await bench.start()
    quiet(bench)
    a, b = bench.a, bench.b

    # reset values, read before any write
    for address, (reset, _) in sorted(RW_REGISTERS.items()):
        value = await bench.read(a, address)
        if value != reset:
            raise CheckError("port A: register 0x%03x reads 0x%x after reset, expected 0x%x" % (address, value, reset))

    # A's aperture set for B's agents, A's CTRL left at its reset value
    await bench.program(b)
    for address, value in ((REG_APERTURE_BASE_LO, b.layout.base & 0xFFFFFFFF),
                           (REG_APERTURE_BASE_HI, b.layout.base >> 32),
                           (REG_APERTURE_LIMIT_LO, b.layout.limit & 0xFFFFFFFF),
                           (REG_APERTURE_LIMIT_HI, b.layout.limit >> 32)):
        await bench.write(a, address, value)
    await bench.wait_until(lambda: all(port.side.up for port in bench.ports), 200, "tl_up at both ports")
    taken = a.memory.taken_total
    refused = [request_of(b, OP_READ, b.layout.hot[0], lines=2), request_of(b, OP_WRITE, b.layout.hot[1]),
               request_of(b, OP_ATOMIC, b.layout.hot[2], offset=8)]
    for request in refused:
        b.agent.send(request)
    for request in refused:
        await expect_status(bench, request, ADDRESS_ERROR, 100, "B's request before A's completer is enabled")
    if a.memory.taken_total != taken:
        raise CheckError("A's memory took %d requests before its completer was enabled"
                         % (a.memory.taken_total - taken))
    await bench.program(a)
    served = request_of(b, OP_READ, b.layout.hot[0], lines=2)
    b.agent.send(served)
    await expect_status(bench, served, OK, 100, "B's read once A's completer is enabled")

    # a bad response and a malformed message set two bits of A's IRQ_STATUS
    injector = Injector(bench)
    injector.send(a, VC_RSP, [message(T_WRITE_DONE, bench.num_tags - 1)], 0, bad_responses=1)
    injector.send(a, VC_REQ, [5 | 3 << 4], 1)
    await bench.wait_until(lambda: not bench.link.owed(), 100, "the injected flits taken by A")
    await bench.cycles(10)

    async def check_irq(expected, what):
        status = await bench.read(a, REG_IRQ_STATUS)
        if status != expected:
            raise CheckError("A's IRQ_STATUS reads 0x%x %s, expected 0x%x" % (status, what, expected))
        if read(a.h["irq"]) != int(expected != 0):
            raise CheckError("A's irq %d with IRQ_STATUS 0x%x and every bit enabled" % (read(a.h["irq"]), status))

    await check_irq(1 << IRQ_MALFORMED | 1 << IRQ_BAD_RESPONSE, "after the injected flits")
    for written, expected in ((1 << IRQ_MALFORMED, 1 << IRQ_BAD_RESPONSE), (0, 1 << IRQ_BAD_RESPONSE), (0xF, 0)):
        await bench.write(a, REG_IRQ_STATUS, written)
        await check_irq(expected, "after writing 0x%x" % written)
    await bench.drain()
    bench.final_checks()
    await bench.check_counters()
